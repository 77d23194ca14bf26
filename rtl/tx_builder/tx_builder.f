rtl/tx_builder/vtr_tx_header.v
rtl/tx_builder/vtr_tx_sum.v
rtl/tx_builder/vtr_tx_reader.v
rtl/tx_builder/vtr_tx_update.v
rtl/tx_builder/vtr_tx_segment.v
rtl/tx_builder/vtr_tx_stage.v
rtl/tx_builder/vtr_tx_csum.v
rtl/tx_builder/vtr_tx_send.v
rtl/tx_builder/vtr_tx_stop.v
rtl/tx_builder/vtr_tx_ack.v
rtl/tx_builder/vtr_tx_builder.v

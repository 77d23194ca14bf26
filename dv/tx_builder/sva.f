dv/tx_builder/vtr_tx_builder_chk.sv
dv/tx_builder/vtr_tx_stage_chk.sv
dv/tx_builder/vtr_tx_segment_chk.sv
dv/tx_builder/vtr_tx_stop_chk.sv
dv/tx_builder/vtr_tx_update_chk.sv
dv/tx_builder/vtr_tx_ack_chk.sv
dv/tx_builder/vtr_tx_builder_bind.sv

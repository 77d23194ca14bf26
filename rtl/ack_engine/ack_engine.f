rtl/ack_engine/vtr_ack_rnr.v
rtl/ack_engine/vtr_ack_arm.v
rtl/ack_engine/vtr_ack_pend.v
rtl/ack_engine/vtr_ack_queue.v
rtl/ack_engine/vtr_ack_rx.v
rtl/ack_engine/vtr_ack_rsack.v
rtl/ack_engine/vtr_ack_tx.v
rtl/ack_engine/vtr_ack_engine.v

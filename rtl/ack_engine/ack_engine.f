rtl/ack_engine/vtr_ack_queue.v
rtl/ack_engine/vtr_ack_rx.v
rtl/ack_engine/vtr_ack_tx.v
rtl/ack_engine/vtr_ack_engine.v

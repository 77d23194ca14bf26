+define+ACK_TB_PEND_DEPTH=4
-f dv/ack_engine/vtr_ack_engine_tb.f

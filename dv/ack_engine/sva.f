dv/ack_engine/vtr_ack_engine_chk.sv
dv/ack_engine/vtr_ack_arm_chk.sv
dv/ack_engine/vtr_ack_engine_bind.sv

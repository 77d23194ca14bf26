-f dv/top/env.f
dv/top/vtr_top_wait_long_message_tb.sv

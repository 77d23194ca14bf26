-f dv/top/env.f
dv/top/vtr_top_read_then_write_tb.sv

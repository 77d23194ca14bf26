-f dv/top/env.f
dv/top/vtr_top_read_reorder_tb.sv

-f dv/top/env.f
dv/top/vtr_top_read_slots_tb.sv

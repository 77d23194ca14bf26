-f dv/top/env.f
dv/top/vtr_top_registers_tb.sv

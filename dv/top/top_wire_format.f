-f dv/top/env.f
dv/top/vtr_top_wire_format_tb.sv

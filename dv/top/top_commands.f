-f dv/top/env.f
dv/top/vtr_top_commands_tb.sv

-f dv/top/env.f
dv/top/vtr_top_throughput_tb.sv

-f dv/top/env.f
dv/top/vtr_top_destroy_reads_tb.sv

-f dv/top/env.f
dv/top/vtr_top_rx_small_tb.sv

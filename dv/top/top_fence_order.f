-f dv/top/env.f
dv/top/vtr_top_fence_order_tb.sv

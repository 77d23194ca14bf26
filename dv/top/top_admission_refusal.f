-f dv/top/env.f
dv/top/vtr_top_admission_refusal_tb.sv

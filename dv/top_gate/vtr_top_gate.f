dv/top_gate/vtr_top_gate.sv
-f dv/lib/macros/macros.f

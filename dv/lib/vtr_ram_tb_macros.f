+define+VTR_MACROS
-f rtl/lib/lib.f
-f dv/lib/macros/macros.f
-f dv/lib/sva.f
dv/lib/vtr_ram_tb_lanes.sv
dv/lib/vtr_ram_tb.sv

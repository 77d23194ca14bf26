+define+VTR_MACROS
-f rtl/lib/lib.f
-f dv/lib/macros/macros.f
-f dv/lib/sva.f
dv/lib/vtr_fifo_tb_lane.sv
dv/lib/vtr_fifo_tb.sv

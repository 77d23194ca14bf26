-f rtl/lib/lib.f
-f dv/lib/sva.f
dv/lib/vtr_crc32_512_tb.sv

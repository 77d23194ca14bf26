+incdir+rtl
+incdir+dv/tests/cases
-f rtl/lib/lib.f
-f rtl/rx_parser/rx_parser.f
-f dv/lib/sva.f
-f dv/rx_parser/sva.f
dv/rx_parser/vtr_rx_parser_tb.sv

dv/top/vtr_top_coverage.vlt
-MAKEFLAGS OPT_FAST=-O1
-MAKEFLAGS OPT_SLOW=-O0
-f dv/top/vtr_top_tb.f

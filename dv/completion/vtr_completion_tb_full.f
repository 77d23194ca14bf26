+define+VTR_CPL_TB_FULL
-f dv/completion/vtr_completion_tb.f

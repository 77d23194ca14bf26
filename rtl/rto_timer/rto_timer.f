rtl/rto_timer/vtr_rto_timer.v

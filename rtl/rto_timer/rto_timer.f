rtl/rto_timer/vtr_rto_pop.v
rtl/rto_timer/vtr_rto_timer.v

+incdir+rtl
rtl/pacer/vtr_pacer_seed.v
rtl/pacer/vtr_pacer_recip.v
rtl/pacer/vtr_pacer_wheel.v
rtl/pacer/vtr_pacer_departure.v
rtl/pacer/vtr_pacer.v

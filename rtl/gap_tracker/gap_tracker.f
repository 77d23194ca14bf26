+incdir+rtl
rtl/lib/vtr_fifo.v
rtl/lib/vtr_ram_1p.v
rtl/lib/vtr_ram_1r1w.v
rtl/gap_tracker/vtr_gap_update.v
rtl/gap_tracker/vtr_gap_tracker.v

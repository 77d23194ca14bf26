+incdir+rtl
+incdir+rtl/placement
rtl/lib/vtr_fifo.v
rtl/lib/vtr_ram_1p.v
rtl/lib/vtr_ram_1r1w.v
rtl/placement/vtr_plc_region.v
rtl/placement/vtr_plc_xlat_lru.v
rtl/placement/vtr_plc_walk.v
rtl/placement/vtr_plc_xlat.v
rtl/placement/vtr_plc_xpipe.v
rtl/placement/vtr_plc_ahead.v
rtl/placement/vtr_plc_hint.v
rtl/placement/vtr_plc_admit_front.v
rtl/placement/vtr_plc_decide.v
rtl/placement/vtr_plc_admit.v
rtl/placement/vtr_plc_txck.v
rtl/placement/vtr_plc_write.v
rtl/placement/vtr_plc_fence.v
rtl/placement/vtr_placement.v

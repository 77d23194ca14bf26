rtl/lib/vtr_fifo.v
rtl/lib/vtr_skid.v
rtl/lib/vtr_rr_arb.v
rtl/lib/vtr_ram_1p.v
rtl/lib/vtr_ram_1r1w.v
rtl/lib/vtr_crc32_512.v
rtl/lib/vtr_stream_merge.v

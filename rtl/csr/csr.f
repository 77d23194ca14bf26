rtl/csr/vtr_csr_counter.v
rtl/csr/vtr_csr_stats.v
rtl/csr/vtr_csr_seq.v
rtl/csr/vtr_csr.v

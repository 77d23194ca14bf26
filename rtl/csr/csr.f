+incdir+rtl/csr
rtl/csr/vtr_csr_counter.v
rtl/csr/vtr_csr_stats.v
rtl/csr/vtr_csr_refs.v
rtl/csr/vtr_csr_payload.v
rtl/csr/vtr_csr_conn_seq.v
rtl/csr/vtr_csr_table_seq.v
rtl/csr/vtr_csr_seq.v
rtl/csr/vtr_csr.v

dv/csr/vtr_csr_chk.sv
dv/csr/vtr_csr_seq_chk.sv
dv/csr/vtr_csr_bind.sv

dv/lib/vtr_handshake_chk.sv
dv/lib/vtr_fifo_chk.sv
dv/lib/vtr_skid_chk.sv
dv/lib/vtr_rr_arb_chk.sv
dv/lib/vtr_ram_1p_chk.sv
dv/lib/vtr_ram_1r1w_chk.sv
dv/lib/vtr_crc32_512_chk.sv
dv/lib/vtr_lib_bind.sv

[tasks]
bmc: default
forward: default
reach

[options]
# Bounded proofs at 4 clients (2 active), 2 connections, 2 lines and 2 response
# entries: bmc to depth 10, forward to depth 13. reach expects a witness.
bmc: mode bmc
bmc: depth 10
forward: mode bmc
forward: depth 13
reach: mode bmc
reach: expect fail
reach: depth 13

[engines]
abc bmc3

[script]
bmc: read_slang --top vtr_ctx_store_formal vtr_ram_1p.v vtr_ram_1r1w.v vtr_fifo.v vtr_rr_arb.v vtr_ctx_tags.v vtr_ctx_config.v vtr_ctx_store.v vtr_ctx_store_formal.sv
forward: read_slang -D FORWARD --top vtr_ctx_store_formal vtr_ram_1p.v vtr_ram_1r1w.v vtr_fifo.v vtr_rr_arb.v vtr_ctx_tags.v vtr_ctx_config.v vtr_ctx_store.v vtr_ctx_store_formal.sv
reach: read_slang -D FORWARD -D REACH --top vtr_ctx_store_formal vtr_ram_1p.v vtr_ram_1r1w.v vtr_fifo.v vtr_rr_arb.v vtr_ctx_tags.v vtr_ctx_config.v vtr_ctx_store.v vtr_ctx_store_formal.sv
prep -top vtr_ctx_store_formal
setundef -undriven -zero
setundef -anyseq
flatten
techmap

[files]
../../../rtl/vtr_defs.vh
../../../rtl/lib/vtr_ram_1p.v
../../../rtl/lib/vtr_ram_1r1w.v
../../../rtl/lib/vtr_fifo.v
../../../rtl/lib/vtr_rr_arb.v
../../../rtl/ctx_store/vtr_ctx_tags.v
../../../rtl/ctx_store/vtr_ctx_config.v
../../../rtl/ctx_store/vtr_ctx_store.v
vtr_ctx_store_formal.sv

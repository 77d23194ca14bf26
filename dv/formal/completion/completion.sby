[tasks]
bmc: default
reach

[options]
# Bounded proof at 2 CQs of 16 entries and 2 vectors: bmc to depth 26. reach
# expects a witness.
bmc: mode bmc
bmc: depth 26
reach: mode bmc
reach: expect fail
reach: depth 26

[engines]
bmc: abc bmc3
reach: abc bmc3

[script]
bmc: read_slang --top vtr_completion_formal vtr_fifo.v vtr_skid.v vtr_rr_arb.v vtr_ram_1r1w.v vtr_cpl_writer.v vtr_completion.v vtr_completion_formal.sv
reach: read_slang -D REACH --top vtr_completion_formal vtr_fifo.v vtr_skid.v vtr_rr_arb.v vtr_ram_1r1w.v vtr_cpl_writer.v vtr_completion.v vtr_completion_formal.sv
prep -top vtr_completion_formal
setundef -undriven -zero
setundef -anyseq
flatten
techmap

[files]
../../../rtl/vtr_defs.vh
../../../rtl/lib/vtr_fifo.v
../../../rtl/lib/vtr_skid.v
../../../rtl/lib/vtr_rr_arb.v
../../../rtl/lib/vtr_ram_1r1w.v
../../../rtl/completion/vtr_cpl_writer.v
../../../rtl/completion/vtr_completion.v
vtr_completion_formal.sv

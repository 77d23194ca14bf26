[tasks]
bmc: default
prove
reach

[options]
bmc: mode bmc
bmc: depth 64
prove: mode prove
reach: mode cover
reach: depth 70

[engines]
bmc: abc bmc3
reach: smtbmc boolector
prove: abc pdr

[script]
read_slang --top vtr_rto_timer_formal vtr_ram_1r1w.v vtr_fifo.v vtr_rto_pop.v vtr_rto_timer.v vtr_rto_timer_formal.sv
prep -top vtr_rto_timer_formal
setundef -anyseq

[files]
../../../rtl/vtr_defs.vh
../../../rtl/lib/vtr_ram_1r1w.v
../../../rtl/lib/vtr_fifo.v
../../../rtl/rto_timer/vtr_rto_pop.v
../../../rtl/rto_timer/vtr_rto_timer.v
vtr_rto_timer_formal.sv

[tasks]
bmc
--
reach

[options]
bmc: mode bmc
bmc: depth 34
reach: mode cover
reach: depth 34

[engines]
bmc: abc bmc3
reach: smtbmc boolector

[script]
read_slang --top vtr_gap_tracker_formal vtr_ram_1p.v vtr_ram_1r1w.v vtr_fifo.v vtr_gap_update.v vtr_gap_tracker.v vtr_gap_tracker_formal.sv
prep -top vtr_gap_tracker_formal
bmc: flatten
bmc: techmap
setundef -anyseq

[files]
../../../rtl/vtr_defs.vh
../../../rtl/lib/vtr_ram_1p.v
../../../rtl/lib/vtr_ram_1r1w.v
../../../rtl/lib/vtr_fifo.v
../../../rtl/gap_tracker/vtr_gap_update.v
../../../rtl/gap_tracker/vtr_gap_tracker.v
vtr_gap_tracker_formal.sv

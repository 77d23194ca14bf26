[tasks]
bmc: default
reach

[options]
# Bounded proof at 8 read tags: bmc to depth 17. reach expects a witness.
bmc: mode bmc
bmc: depth 17
reach: mode bmc
reach: expect fail
reach: depth 17

[engines]
bmc: abc bmc3
reach: abc bmc3

[script]
bmc: read_slang --top vtr_host_port_formal vtr_fifo.v vtr_skid.v vtr_rr_arb.v vtr_ram_1p.v vtr_ram_1r1w.v vtr_host_port.v vtr_host_port_formal.sv
reach: read_slang -D REACH --top vtr_host_port_formal vtr_fifo.v vtr_skid.v vtr_rr_arb.v vtr_ram_1p.v vtr_ram_1r1w.v vtr_host_port.v vtr_host_port_formal.sv
prep -top vtr_host_port_formal
setundef -undriven -zero
setundef -anyseq
flatten
techmap

[files]
../../../rtl/vtr_defs.vh
../../../rtl/lib/vtr_fifo.v
../../../rtl/lib/vtr_skid.v
../../../rtl/lib/vtr_rr_arb.v
../../../rtl/lib/vtr_ram_1p.v
../../../rtl/lib/vtr_ram_1r1w.v
../../../rtl/host_port/vtr_host_port.v
vtr_host_port_formal.sv

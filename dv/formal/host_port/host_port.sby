[tasks]
bmc: default
reach

[options]
bmc: mode bmc
bmc: depth 20
reach: mode cover
reach: depth 20

[engines]
bmc: abc bmc3
reach: smtbmc yices

[script]
read_slang --top vtr_host_port_formal vtr_fifo.v vtr_skid.v vtr_rr_arb.v vtr_ram_1p.v vtr_ram_1r1w.v vtr_host_port.v vtr_host_port_formal.sv
prep -top vtr_host_port_formal
setundef -undriven -zero
setundef -anyseq
bmc: flatten
bmc: techmap

[files]
../../../rtl/vtr_defs.vh
../../../rtl/lib/vtr_fifo.v
../../../rtl/lib/vtr_skid.v
../../../rtl/lib/vtr_rr_arb.v
../../../rtl/lib/vtr_ram_1p.v
../../../rtl/lib/vtr_ram_1r1w.v
../../../rtl/host_port/vtr_host_port.v
vtr_host_port_formal.sv

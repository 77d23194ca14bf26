dv/host_port/vtr_host_port_chk.sv
dv/host_port/vtr_host_port_bind.sv
dv/host_port/vtr_host_port_props.sv
dv/host_port/vtr_host_port_props_bind.sv

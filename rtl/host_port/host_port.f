rtl/host_port/vtr_host_port.v

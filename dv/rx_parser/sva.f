dv/rx_parser/vtr_rx_parser_chk.sv
dv/rx_parser/vtr_rx_hash_chk.sv
dv/rx_parser/vtr_rx_ingress_chk.sv
dv/rx_parser/vtr_rx_parser_bind.sv

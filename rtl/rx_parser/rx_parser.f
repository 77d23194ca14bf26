+incdir+rtl
rtl/rx_parser/vtr_rx_csum.v
rtl/rx_parser/vtr_rx_ingress.v
rtl/rx_parser/vtr_rx_hash.v
rtl/rx_parser/vtr_rx_parser.v

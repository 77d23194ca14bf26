# PORT CLOCK
# laypnr sets the source latency of every virtual clock to the arrival of the
# real clock at the registers, and keeps it in the written SDC, so that each
# later step follows the tree as it is repaired and routed.
align_virtual_clocks -follow

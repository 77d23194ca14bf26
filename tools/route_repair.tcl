# ROUTED REPAIR
# Hold is repaired before detailed routing on estimated wires. On short paths
# these carry more capacitance than the extracted routes, and the clock tree
# extracts with other skews, so a path repaired to the 20 ps margin can end
# below zero at BC. laypnr therefore repairs once more on extracted parasitics
# and routes the nets it changed again.
repair_routed_timing \
  -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

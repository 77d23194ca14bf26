rtl/cc/vtr_cc.v

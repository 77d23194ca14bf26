syn/harness/vtr_macro_harness.v

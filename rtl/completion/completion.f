rtl/completion/vtr_cpl_writer.v
rtl/completion/vtr_completion.v

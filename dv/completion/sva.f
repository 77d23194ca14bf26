dv/completion/vtr_completion_chk.sv
dv/completion/vtr_completion_bind.sv

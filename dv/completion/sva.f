dv/completion/vtr_completion_chk.sv
dv/completion/vtr_completion_bind.sv
dv/completion/vtr_completion_props.sv
dv/completion/vtr_completion_props_bind.sv

dv/ctx_store/vtr_ctx_tags_chk.sv
dv/ctx_store/vtr_ctx_store_chk.sv
dv/ctx_store/vtr_ctx_store_bind.sv
dv/ctx_store/vtr_ctx_store_props.sv
dv/ctx_store/vtr_ctx_store_props_bind.sv

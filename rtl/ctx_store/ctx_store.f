rtl/ctx_store/vtr_ctx_tags.v
rtl/ctx_store/vtr_ctx_config.v
rtl/ctx_store/vtr_ctx_store.v

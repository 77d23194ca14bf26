// Checker binds for the context store.
bind vtr_ctx_store vtr_ctx_store_chk #(
    .CONN_COUNT  (CONN_COUNT),
    .CLIENT_COUNT(CLIENT_COUNT),
    .RESP_DEPTH  (RESP_DEPTH),
    .CONN_W      (CONN_W)
) u_vtr_ctx_store_chk (
    .clk                (clk),
    .rst                (rst),
    .init_done          (init_done),
    .s_req_valid        (s_req_valid),
    .s_req_ready        (s_req_ready),
    .s_req_op           (s_req_op),
    .s_req_rec          (s_req_rec),
    .s_req_conn         (s_req_conn),
    .s_req_gen          (s_req_gen),
    .s_req_data         (s_req_data),
    .s_write_valid      (s_write_valid),
    .s_write_ready      (s_write_ready),
    .s_write_op         (s_write_op),
    .s_write_rec        (s_write_rec),
    .s_write_conn       (s_write_conn),
    .s_write_data       (s_write_data),
    .m_rsp_valid        (m_rsp_valid),
    .m_rsp_ready        (m_rsp_ready),
    .m_rsp_data         (m_rsp_data),
    .m_rsp_mismatch     (m_rsp_mismatch),
    .rsp_push           (rsp_push),
    .record_push        (record_push),
    .config_push        (config_push),
    .config_grant       (config_grant),
    .config_write_pending(l_valid_reg && l_cfg_write),
    .grant_parked       (grant_parked),
    .l_park             (l_park),
    .l_alloc            (l_alloc),
    .l_evict            (l_evict),
    .r_undo             (r_undo),
    .r_cache_forward_reg(r_cache_forward_reg),
    .r_sram_forward_reg (r_sram_forward_reg)
);

bind vtr_ctx_tags vtr_ctx_tags_chk #(
    .LINE_COUNT(LINE_COUNT),
    .TAG_W     (TAG_W),
    .LINE_W    (LINE_W)
) u_vtr_ctx_tags_chk (
    .clk         (clk),
    .rst         (rst),
    .lookup_tag  (lookup_tag),
    .hit         (hit),
    .hit_line    (hit_line),
    .hit_locked  (hit_locked),
    .victim_found(victim_found),
    .victim_line (victim_line),
    .alloc       (alloc),
    .lock_take   (lock_take),
    .unlock      (unlock),
    .undo        (undo),
    .undo_line   (undo_line),
    .valid_reg   (valid_reg),
    .lock_reg    (lock_reg),
    .dirty_reg   (dirty_reg)
);

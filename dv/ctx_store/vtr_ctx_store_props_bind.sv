// Port property binds for the context store.
bind vtr_ctx_store vtr_ctx_store_props #(
    .CONN_COUNT  (CONN_COUNT),
    .CLIENT_COUNT(CLIENT_COUNT),
    .RESP_DEPTH  (RESP_DEPTH),
    .CONN_W      (CONN_W)
) u_vtr_ctx_store_props (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_op      (s_req_op),
    .s_req_rec     (s_req_rec),
    .s_req_conn    (s_req_conn),
    .s_req_data    (s_req_data),
    .s_write_valid (s_write_valid),
    .s_write_ready (s_write_ready),
    .s_write_rec   (s_write_rec),
    .s_write_op    (s_write_op),
    .s_write_conn  (s_write_conn),
    .s_write_data  (s_write_data),
    .m_rsp_valid   (m_rsp_valid),
    .m_rsp_ready   (m_rsp_ready),
    .m_rsp_data    (m_rsp_data),
    .m_rsp_mismatch(m_rsp_mismatch)
);

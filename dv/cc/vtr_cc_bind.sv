// Checker bind for congestion control.
bind vtr_cc vtr_cc_chk #(
    .CONN_W(CONN_W),
    .RATE_W(RATE_W)
) u_vtr_cc_chk (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .s_rate_valid  (s_rate_valid),
    .s_rate_ready  (s_rate_ready),
    .s_ecn_valid   (s_ecn_valid),
    .s_ecn_ready   (s_ecn_ready),
    .m_cap_valid   (m_cap_valid),
    .m_cap_ready   (m_cap_ready),
    .m_cap_conn    (m_cap_conn),
    .m_cap_rate    (m_cap_rate),
    .issue         (issue),
    .issue_conn    (issue_conn),
    .p1_valid_reg  (p1_valid_reg),
    .p1_conn_reg   (p1_conn_reg),
    .p2_valid_reg  (p2_valid_reg),
    .p2_conn_reg   (p2_conn_reg),
    .p3_valid_reg  (p3_valid_reg),
    .p3_conn_reg   (p3_conn_reg),
    .p4_valid_reg  (p4_valid_reg),
    .p4_conn_reg   (p4_conn_reg),
    .cap_push      (cap_push),
    .cap_fifo_ready(u_cap_fifo.s_ready)
);

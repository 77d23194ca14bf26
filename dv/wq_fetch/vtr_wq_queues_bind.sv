// Checker binds for the doorbell capture and the wake-up queue.
bind vtr_wq_doorbell vtr_wq_doorbell_chk #(
    .CONN_W(CONN_W),
    .ROW_W (ROW_W)
) u_vtr_wq_doorbell_chk (
    .clk           (clk),
    .rst           (rst),
    .s_db_valid    (s_db_valid),
    .s_db_ready    (s_db_ready),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_conn        (m_conn),
    .drop_valid    (drop_valid),
    .drop_out_hit  (drop_out_hit),
    .drop_row      (drop_row),
    .hold_valid_reg(hold_valid_reg),
    .hold_retire   (hold_retire),
    .hold_row_reg  (hold_row_reg),
    .push          (push),
    .queue_space   (queue_space)
);

bind vtr_wq_wake vtr_wq_wake_chk #(
    .CONN_W(CONN_W)
) u_vtr_wq_wake_chk (
    .clk        (clk),
    .rst        (rst),
    .s_ready    (s_ready),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_conn     (m_conn),
    .m_cause    (m_cause),
    .push       (push),
    .queue_space(queue_space)
);

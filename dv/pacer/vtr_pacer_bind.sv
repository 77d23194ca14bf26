// Checker binds for the pacer.
bind vtr_pacer vtr_pacer_chk #(
    .CONN_COUNT(CONN_COUNT),
    .WAKE_PORTS(WAKE_PORTS),
    .CONN_W    (CONN_W)
) u_vtr_pacer_chk (
    .clk              (clk),
    .rst              (rst),
    .init_done        (init_done),
    .s_rate_valid     (s_rate_valid),
    .s_rate_ready     (s_rate_ready),
    .s_clear_valid    (s_clear_valid),
    .s_clear_ready    (s_clear_ready),
    .s_cap_valid      (s_cap_valid),
    .s_cap_ready      (s_cap_ready),
    .s_wake_valid     (s_wake_valid),
    .s_wake_ready     (s_wake_ready),
    .s_report_valid   (s_report_valid),
    .s_report_ready   (s_report_ready),
    .m_release_valid  (m_release_valid),
    .m_release_ready  (m_release_ready),
    .m_release_conn   (m_release_conn),
    .stat_valid       (stat_valid),
    .late7_reg        (late7_reg),
    .sweep_done_reg   (sweep_done_reg),
    .issue_valid      (issue_valid),
    .issue_op         (issue_op),
    .issue_conn       (issue_conn),
    .sch_we           (sch_we),
    .sch_waddr        (sch_waddr),
    .cfg_we           (cfg_we),
    .cfg_waddr        (cfg_waddr),
    .insert_push      (insert_push),
    .insert_fifo_ready(insert_ready_unused),
    .enable_reg       (enable_reg),
    .offered_reg      (offered_reg),
    .now_reg          (now_reg),
    .due_ready        (due_ready)
);

bind vtr_pacer_wheel vtr_pacer_wheel_chk #(
    .CONN_W(CONN_W)
) u_vtr_pacer_wheel_chk (
    .clk               (clk),
    .rst               (rst),
    .s_insert_valid    (s_insert_valid),
    .s_insert_ready    (s_insert_ready),
    .insert_distance   (insert_distance),
    .insert_direct     (insert_direct),
    .queue_push        (queue_push),
    .queue_in_ready    (queue_in_ready),
    .m_due_valid       (m_due_valid),
    .m_due_ready       (m_due_ready),
    .x_valid_reg       (x_valid_reg),
    .x_op_reg          (x_op_reg),
    .cursor_reg        (cursor_reg),
    .cursor_next       (cursor_next),
    .cascade_active_reg(cascade_active_reg),
    .pass_boundary     (pass_boundary),
    .fine_re           (fine_re),
    .issue_valid       (issue_valid),
    .issue_op          (issue_op),
    .fine_chain        (fine_chain),
    .x_chain_reg       (x_chain_reg),
    .x_more_reg        (x_more_reg),
    .link_next_valid   (link_next_valid),
    .x_slot_reg        (x_slot_reg)
);

bind vtr_pacer_recip vtr_pacer_recip_chk u_vtr_pacer_recip_chk (
    .clk        (clk),
    .rst        (rst),
    .valid_reg  (valid_reg),
    .short14_reg(short14_reg),
    .norm14_reg (norm14_reg)
);

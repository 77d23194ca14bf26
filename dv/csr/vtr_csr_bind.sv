// Checker bind for the register block.
bind vtr_csr vtr_csr_chk #(
    .CONN_W(CONN_W)
) u_vtr_csr_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .ctx_payload({m_ctx_req_op, m_ctx_req_rec, m_ctx_req_conn, m_ctx_req_gen, m_ctx_req_data}),
    .s_ctx_rsp_valid(s_ctx_rsp_valid),
    .s_ctx_rsp_ready(s_ctx_rsp_ready),
    .m_hash_cmd_valid(m_hash_cmd_valid),
    .m_hash_cmd_ready(m_hash_cmd_ready),
    .hash_payload({m_hash_cmd_op, m_hash_cmd_index, m_hash_cmd_gen, m_hash_cmd_data}),
    .s_hash_cmd_done_valid(s_hash_cmd_done_valid),
    .m_gap_cmd_valid(m_gap_cmd_valid),
    .m_gap_cmd_ready(m_gap_cmd_ready),
    .m_timer_setup_valid(m_timer_setup_valid),
    .m_timer_setup_ready(m_timer_setup_ready),
    .m_pacer_clear_valid(m_pacer_clear_valid),
    .m_pacer_clear_ready(m_pacer_clear_ready),
    .m_pacer_rate_valid(m_pacer_rate_valid),
    .m_pacer_rate_ready(m_pacer_rate_ready),
    .m_cc_rate_valid(m_cc_rate_valid),
    .m_cc_rate_ready(m_cc_rate_ready),
    .m_wq_query_valid(m_wq_query_valid),
    .m_wq_query_ready(m_wq_query_ready),
    .m_wq_query_conn(m_wq_query_conn),
    .s_wq_query_valid(s_wq_query_valid),
    .s_wq_query_ready(s_wq_query_ready),
    .generic_valid({
      m_ack_cmd_valid, m_completion_cmd_valid, m_wq_cmd_valid, m_placement_cmd_valid
    }),
    .generic_ready({
      m_ack_cmd_ready, m_completion_cmd_ready, m_wq_cmd_ready, m_placement_cmd_ready
    }),
    .generic_done({
      s_ack_cmd_done_valid,
      s_completion_cmd_done_valid,
      s_wq_cmd_done_valid,
      s_placement_cmd_done_valid
    }),
    .m_wq_db_valid(m_wq_db_valid),
    .m_wq_db_ready(m_wq_db_ready),
    .m_cq_db_valid(m_cq_db_valid),
    .m_cq_db_ready(m_cq_db_ready),
    .cmd_busy(cmd_busy),
    .step_reg(u_seq.conn_step)
);

bind vtr_csr_seq vtr_csr_seq_chk u_vtr_csr_seq_chk (
    .clk(clk),
    .rst(rst),
    .s_start_valid(s_start_valid),
    .pending(pending_reg),
    .busy(busy_reg),
    .start_conn(start_conn),
    .start_table(start_table),
    .start_report(take_report),
    .refuse(refuse),
    .conn_idle(conn_step == 6'd0),
    .table_idle(table_idle),
    .conn_done(conn_done),
    .table_done(table_done),
    .conn_placement_valid(conn_placement_valid),
    .table_placement_valid(table_placement_valid)
);

// Register port and command port rules of the register block.
module vtr_csr_chk #(
    parameter CONN_W = 12
) (
    input logic                clk,
    input logic                rst,
    input logic                init_done,
    // Register port
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [        31:0] s_axil_rdata,
    // Command ports
    input logic                m_ctx_req_valid,
    input logic                m_ctx_req_ready,
    input logic [523+CONN_W:0] ctx_payload,
    input logic                s_ctx_rsp_valid,
    input logic                s_ctx_rsp_ready,
    input logic                m_hash_cmd_valid,
    input logic                m_hash_cmd_ready,
    input logic [        45:0] hash_payload,
    input logic                s_hash_cmd_done_valid,
    input logic                m_gap_cmd_valid,
    input logic                m_gap_cmd_ready,
    input logic                m_timer_setup_valid,
    input logic                m_timer_setup_ready,
    input logic                m_pacer_clear_valid,
    input logic                m_pacer_clear_ready,
    input logic                m_pacer_rate_valid,
    input logic                m_pacer_rate_ready,
    input logic                m_cc_rate_valid,
    input logic                m_cc_rate_ready,
    input logic                m_wq_query_valid,
    input logic                m_wq_query_ready,
    input logic [  CONN_W-1:0] m_wq_query_conn,
    input logic                s_wq_query_valid,
    input logic                s_wq_query_ready,
    input logic [         3:0] generic_valid,          // placement, wq, completion, ACK engine
    input logic [         3:0] generic_ready,
    input logic [         3:0] generic_done,
    input logic                m_wq_db_valid,
    input logic                m_wq_db_ready,
    input logic                m_cq_db_valid,
    input logic                m_cq_db_ready,
    input logic                cmd_busy,
    input logic [         5:0] step_reg
);

  // ==========================================================================
  // REGISTER PORT
  // ==========================================================================

  logic write_open;  // a write has been accepted and not yet answered
  logic aw_seen;
  logic w_seen;
  logic read_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_seen    <= 1'b0;
      w_seen     <= 1'b0;
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_seen <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_seen <= 1'b1;
      if (s_axil_bvalid && s_axil_bready) begin
        aw_seen <= 1'b0;
        w_seen  <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) read_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;
    end
  end

  a_b_after_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> aw_seen && w_seen)
  else $error("%m: B response without a write");

  a_one_aw :
  assert property (@(posedge clk) disable iff (rst) aw_seen |-> !s_axil_awready)
  else $error("%m: second AW accepted before the B response");

  a_one_w :
  assert property (@(posedge clk) disable iff (rst) w_seen |-> !s_axil_wready)
  else $error("%m: second W accepted before the B response");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> read_open)
  else $error("%m: R response without a read");

  a_one_ar :
  assert property (@(posedge clk) disable iff (rst) read_open |-> !s_axil_arready)
  else $error("%m: second AR accepted before the R response");

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid |-> (s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10))
  else $error("%m: B response neither OKAY nor SLVERR");

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
      !s_axil_arready && !s_axil_rvalid)
  else $error("%m: register port active in reset");

  vtr_handshake_chk #(
      .WIDTH(2)
  ) u_b (
      .clk  (clk),
      .rst  (rst),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data (s_axil_bresp)
  );

  vtr_handshake_chk #(
      .WIDTH(32)
  ) u_r (
      .clk  (clk),
      .rst  (rst),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data (s_axil_rdata)
  );

  // ==========================================================================
  // COMMAND PORTS
  // ==========================================================================

  vtr_handshake_chk #(
      .WIDTH(524 + CONN_W)
  ) u_ctx (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_req_valid),
      .ready(m_ctx_req_ready),
      .data (ctx_payload)
  );

  vtr_handshake_chk #(
      .WIDTH(46)
  ) u_hash (
      .clk  (clk),
      .rst  (rst),
      .valid(m_hash_cmd_valid),
      .ready(m_hash_cmd_ready),
      .data (hash_payload)
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_wq_query (
      .clk  (clk),
      .rst  (rst),
      .valid(m_wq_query_valid),
      .ready(m_wq_query_ready),
      .data (m_wq_query_conn)
  );

  logic [3:0] generic_open;
  logic       hash_open;
  logic       wq_query_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      wq_query_open <= 1'b0;
    end else if (m_wq_query_valid && m_wq_query_ready) begin
      wq_query_open <= 1'b1;
    end else if (s_wq_query_valid && s_wq_query_ready) begin
      wq_query_open <= 1'b0;
    end
  end

  a_wq_query_answer :
  assert property (@(posedge clk) disable iff (rst) s_wq_query_ready |-> wq_query_open)
  else $error("%m: work-queue query answer taken with no query open");

  a_wq_query_one :
  assert property (@(posedge clk) disable iff (rst) wq_query_open |-> !m_wq_query_valid)
  else $error("%m: second work-queue query before the answer");

  always_ff @(posedge clk) begin
    if (rst) begin
      generic_open <= 4'd0;
      hash_open    <= 1'b0;
    end else begin
      generic_open <= (generic_open | (generic_valid & generic_ready)) & ~generic_done;
      if (m_hash_cmd_valid && m_hash_cmd_ready) hash_open <= 1'b1;
      else if (s_hash_cmd_done_valid) hash_open <= 1'b0;
    end
  end

  a_generic_one :
  assert property (@(posedge clk) disable iff (rst) (generic_valid & generic_open) == 4'd0)
  else $error("%m: second operation on a unit port before its done");

  a_hash_one :
  assert property (@(posedge clk) disable iff (rst) hash_open |-> !m_hash_cmd_valid)
  else $error("%m: second hash operation before its done");

  a_no_commands_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |->
      !m_ctx_req_valid && !m_hash_cmd_valid && !m_gap_cmd_valid && !m_timer_setup_valid &&
      !m_pacer_clear_valid && !m_pacer_rate_valid && !m_cc_rate_valid &&
      (generic_valid == 4'd0) && !m_wq_db_valid && !m_cq_db_valid && !m_wq_query_valid)
  else $error("%m: unit operation during initialization");

  a_one_unit_at_a_time :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {
        m_ctx_req_valid || s_ctx_rsp_ready,
        m_hash_cmd_valid,
        m_gap_cmd_valid,
        m_timer_setup_valid,
        m_pacer_clear_valid,
        m_pacer_rate_valid,
        m_cc_rate_valid,
        m_wq_query_valid || s_wq_query_ready,
        generic_valid
      }
  ))
  else $error("%m: two unit operations driven at once");

  a_fixed_ports_hold :
  assert property (@(posedge clk) disable iff (rst) !rst &&
      ((m_gap_cmd_valid && !m_gap_cmd_ready) || (m_timer_setup_valid && !m_timer_setup_ready) ||
       (m_pacer_clear_valid && !m_pacer_clear_ready) ||
       (m_pacer_rate_valid && !m_pacer_rate_ready) || (m_cc_rate_valid && !m_cc_rate_ready))
      |=> $stable(
      step_reg
  ))
  else $error("%m: command step left before its handshake");

  a_doorbell_hold_wq :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_wq_db_valid && !m_wq_db_ready |=> m_wq_db_valid)
  else $error("%m: send or receive doorbell dropped before ready");

  a_doorbell_hold_cq :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_cq_db_valid && !m_cq_db_ready |=> m_cq_db_valid)
  else $error("%m: CQ doorbell dropped before ready");

  a_busy_while_stepping :
  assert property (@(posedge clk) disable iff (rst)
      (generic_valid != 4'd0) || m_gap_cmd_valid || m_pacer_rate_valid |-> cmd_busy)
  else $error("%m: command operation while the mailbox is not busy");

endmodule

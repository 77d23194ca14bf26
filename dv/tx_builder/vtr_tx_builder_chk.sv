// Port rules of the packet builder.
`include "vtr_defs.vh"

module vtr_tx_builder_chk #(
    parameter CONN_W = 12
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      init_done,
    input logic                      s_release_valid,
    input logic                      s_release_ready,
    input logic                      m_report_valid,
    input logic                      m_report_ready,
    input logic [        CONN_W-1:0] m_report_conn,
    input logic [              15:0] m_report_bytes,
    input logic                      m_report_more,
    input logic                      m_ctx_req_valid,
    input logic                      m_ctx_req_ready,
    input logic [ `VTR_CTX_OP_W-1:0] m_ctx_req_op,
    input logic [`VTR_CTX_REC_W-1:0] m_ctx_req_rec,
    input logic [        CONN_W-1:0] m_ctx_req_conn,
    input logic                      m_ctx_write_valid,
    input logic                      m_ctx_write_ready,
    input logic [ `VTR_CTX_OP_W-1:0] m_ctx_write_op,
    input logic [        CONN_W-1:0] m_ctx_write_conn,
    input logic                      s_ctx_rsp_valid,
    input logic                      s_ctx_rsp_ready,
    input logic                      s_ctx_rsp_mismatch,
    input logic                      m_actx_req_valid,
    input logic                      m_actx_req_ready,
    input logic [ `VTR_CTX_OP_W-1:0] m_actx_req_op,
    input logic [`VTR_CTX_REC_W-1:0] m_actx_req_rec,
    input logic [        CONN_W-1:0] m_actx_req_conn,
    input logic                      s_actx_rsp_valid,
    input logic                      s_actx_rsp_ready,
    input logic                      s_actx_rsp_mismatch,
    input logic                      m_sdesc_valid,
    input logic                      m_sdesc_ready,
    input logic [        CONN_W-1:0] m_sdesc_conn,
    input logic [`VTR_MSG_SEQ_W-1:0] m_sdesc_seq,
    input logic                      m_txck_valid,
    input logic                      m_txck_ready,
    input logic [   `VTR_ADDR_W-1:0] m_txck_vaddr,
    input logic                      m_pay_ar_valid,
    input logic                      m_pay_ar_ready,
    input logic [              63:0] m_pay_ar_addr,
    input logic [               8:0] m_pay_ar_bytes,
    input logic [               7:0] m_pay_ar_cookie,
    input logic                      m_arm_valid,
    input logic                      m_arm_ready,
    input logic [        CONN_W-1:0] m_arm_conn,
    input logic                      m_fault_valid,
    input logic                      m_fault_ready,
    input logic [        CONN_W-1:0] m_fault_conn,
    input logic                      s_ackreq_valid,
    input logic                      s_ackreq_ready,
    input logic                      s_pay_r_valid,
    input logic                      s_pay_r_ready,
    input logic                      m_axis_tx_tvalid,
    input logic                      m_axis_tx_tready,
    input logic [             511:0] m_axis_tx_tdata,
    input logic [              63:0] m_axis_tx_tkeep,
    input logic                      m_axis_tx_tlast
);

  // HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(CONN_W + 17)
  ) u_report (
      .clk  (clk),
      .rst  (rst),
      .valid(m_report_valid),
      .ready(m_report_ready),
      .data ({m_report_conn, m_report_bytes, m_report_more})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + 4)
  ) u_ctx (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_req_valid),
      .ready(m_ctx_req_ready),
      .data ({m_ctx_req_op, m_ctx_req_rec, m_ctx_req_conn})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + 2)
  ) u_ctx_write (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_write_valid),
      .ready(m_ctx_write_ready),
      .data ({m_ctx_write_op, m_ctx_write_conn})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + 4)
  ) u_actx (
      .clk  (clk),
      .rst  (rst),
      .valid(m_actx_req_valid),
      .ready(m_actx_req_ready),
      .data ({m_actx_req_op, m_actx_req_rec, m_actx_req_conn})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + `VTR_MSG_SEQ_W)
  ) u_sdesc (
      .clk  (clk),
      .rst  (rst),
      .valid(m_sdesc_valid),
      .ready(m_sdesc_ready),
      .data ({m_sdesc_conn, m_sdesc_seq})
  );

  vtr_handshake_chk #(
      .WIDTH(`VTR_ADDR_W)
  ) u_txck (
      .clk  (clk),
      .rst  (rst),
      .valid(m_txck_valid),
      .ready(m_txck_ready),
      .data (m_txck_vaddr)
  );

  vtr_handshake_chk #(
      .WIDTH(64 + 9 + 8)
  ) u_ar (
      .clk  (clk),
      .rst  (rst),
      .valid(m_pay_ar_valid),
      .ready(m_pay_ar_ready),
      .data ({m_pay_ar_addr, m_pay_ar_bytes, m_pay_ar_cookie})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_arm (
      .clk  (clk),
      .rst  (rst),
      .valid(m_arm_valid),
      .ready(m_arm_ready),
      .data (m_arm_conn)
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_fault (
      .clk  (clk),
      .rst  (rst),
      .valid(m_fault_valid),
      .ready(m_fault_ready),
      .data (m_fault_conn)
  );

  vtr_handshake_chk #(
      .WIDTH(512 + 64 + 1)
  ) u_stream (
      .clk  (clk),
      .rst  (rst),
      .valid(m_axis_tx_tvalid),
      .ready(m_axis_tx_tready),
      .data ({m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast})
  );

  // PAYLOAD READS
  a_read_size :
  assert property (@(posedge clk) disable iff (rst)
      m_pay_ar_valid |-> m_pay_ar_bytes != 9'd0 && m_pay_ar_bytes <= 9'd256)
  else $error("%m: payload read of %0d bytes", m_pay_ar_bytes);

  a_read_in_page :
  assert property (@(posedge clk) disable iff (rst)
      m_pay_ar_valid |-> ((m_pay_ar_addr + m_pay_ar_bytes - 1) >> 12) == (m_pay_ar_addr >> 12))
  else $error("%m: payload read crosses 4 KiB");

  // NOTHING BEFORE INITIALIZATION
  a_no_release_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_release_ready)
  else $error("%m: release accepted before initialization");

  a_no_ackreq_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_ackreq_ready)
  else $error("%m: ACK request accepted before initialization");

  a_no_read_data_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !m_pay_ar_valid)
  else $error("%m: payload read before initialization");

  // TRANSMIT STREAM
  logic in_frame_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
    end else if (m_axis_tx_tvalid && m_axis_tx_tready) begin
      in_frame_reg <= !m_axis_tx_tlast;
    end
  end

  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (rst) in_frame_reg |-> m_axis_tx_tvalid)
  else $error("%m: tvalid dropped inside a frame");

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tx_tvalid && !m_axis_tx_tlast |-> m_axis_tx_tkeep == {64{1'b1}})
  else $error("%m: partial tkeep before the last beat");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tx_tvalid && m_axis_tx_tlast |->
      m_axis_tx_tkeep[0] && ((m_axis_tx_tkeep & (m_axis_tx_tkeep + 64'd1)) == 64'd0))
  else $error("%m: last tkeep not contiguous from byte 0");

  // LOCK HOLD TIME
  // Responses come back in request order, so the bench keeps the operations
  // in flight per client. The data client may hold several requester locks,
  // each of another connection, and returns them in the order it took them.
  logic [`VTR_CTX_OP_W-1:0] data_ops[$];
  logic [`VTR_CTX_OP_W-1:0] ack_ops[$];
  int data_lock_age[$];
  logic [CONN_W-1:0] data_lock_conn[$];
  logic [CONN_W-1:0] data_ask_conn[$];
  logic ack_holding;
  int data_held;
  int ack_held;
  int data_locks;
  logic data_double_lock;
  logic data_bad_return;

  always_ff @(posedge clk) begin
    if (rst) begin
      data_ops.delete();
      ack_ops.delete();
      data_lock_age.delete();
      data_lock_conn.delete();
      data_ask_conn.delete();
      ack_holding <= 1'b0;
      data_held <= 0;
      ack_held <= 0;
      data_locks <= 0;
      data_double_lock <= 1'b0;
      data_bad_return <= 1'b0;
    end else begin
      logic [`VTR_CTX_OP_W-1:0] op;
      int oldest;
      for (int i = 0; i < data_lock_age.size(); i++) data_lock_age[i]++;
      if (s_ctx_rsp_valid && s_ctx_rsp_ready && data_ops.size() != 0) begin
        op = data_ops.pop_front();
        if (op == `VTR_CTX_OP_LOCK) begin
          if (!s_ctx_rsp_mismatch) begin
            data_lock_age.push_back(0);
            data_lock_conn.push_back(data_ask_conn[0]);
          end
          void'(data_ask_conn.pop_front());
        end
      end
      if (m_ctx_req_valid && m_ctx_req_ready &&
          (m_ctx_req_op == `VTR_CTX_OP_SNAPSHOT || m_ctx_req_op == `VTR_CTX_OP_LOCK)) begin
        data_ops.push_back(m_ctx_req_op);
        if (m_ctx_req_op == `VTR_CTX_OP_LOCK) begin
          data_double_lock <= 1'b0;
          foreach (data_lock_conn[i]) if (data_lock_conn[i] == m_ctx_req_conn) data_double_lock <= 1'b1;
          foreach (data_ask_conn[i]) if (data_ask_conn[i] == m_ctx_req_conn) data_double_lock <= 1'b1;
          data_ask_conn.push_back(m_ctx_req_conn);
        end
      end
      if (m_ctx_write_valid && m_ctx_write_ready &&
          (m_ctx_write_op == `VTR_CTX_OP_WRITEBACK || m_ctx_write_op == `VTR_CTX_OP_RELEASE)) begin
        if (data_lock_conn.size() != 0 && data_lock_conn[0] == m_ctx_write_conn) begin
          void'(data_lock_age.pop_front());
          void'(data_lock_conn.pop_front());
          data_bad_return <= 1'b0;
        end else begin
          data_bad_return <= 1'b1;
        end
      end
      oldest = 0;
      foreach (data_lock_age[i]) if (data_lock_age[i] > oldest) oldest = data_lock_age[i];
      data_held <= oldest;
      data_locks <= data_lock_age.size();

      if (m_actx_req_valid && m_actx_req_ready &&
          (m_actx_req_op == `VTR_CTX_OP_SNAPSHOT || m_actx_req_op == `VTR_CTX_OP_LOCK)) begin
        ack_ops.push_back(m_actx_req_op);
      end
      if (s_actx_rsp_valid && s_actx_rsp_ready && ack_ops.size() != 0) begin
        if (ack_ops.pop_front() == `VTR_CTX_OP_LOCK && !s_actx_rsp_mismatch) ack_holding <= 1'b1;
      end
      if (m_actx_req_valid && m_actx_req_ready &&
          (m_actx_req_op == `VTR_CTX_OP_WRITEBACK || m_actx_req_op == `VTR_CTX_OP_RELEASE)) begin
        ack_holding <= 1'b0;
      end
      ack_held <= ack_holding ? ack_held + 1 : 0;
    end
  end

  a_data_lock_time :
  assert property (@(posedge clk) disable iff (rst) data_held <= `VTR_CTX_LOCK_CYCLES)
  else $error("%m: requester lock held past the limit");

  a_ack_lock_time :
  assert property (@(posedge clk) disable iff (rst) ack_held <= `VTR_CTX_LOCK_CYCLES)
  else $error("%m: responder lock held past the limit");

  // A lock is never asked for a record this client holds or has asked for
  a_no_double_lock :
  assert property (@(posedge clk) disable iff (rst) !data_double_lock)
  else $error("%m: second lock of one requester record");

  a_lock_count :
  assert property (@(posedge clk) disable iff (rst) data_locks <= 4)
  else $error("%m: more requester locks held than the update pipeline has credits");

  // The writeback or release ends the oldest lock held
  a_return_in_order :
  assert property (@(posedge clk) disable iff (rst) !data_bad_return)
  else $error("%m: writeback of a requester record not held, or out of order");

  c_locks_overlap :
  cover property (@(posedge clk) disable iff (rst) data_locks >= 2);

  wire unused_ok = &{1'b0, s_pay_r_valid, s_pay_r_ready, s_release_valid, s_ackreq_valid};

endmodule

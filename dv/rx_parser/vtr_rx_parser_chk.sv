// Bound checker for the receive parser: handshakes, frame records and buffer space.
module vtr_rx_parser_chk #(
    parameter int FRAME_SLOTS   = 64,
    parameter int INGRESS_BEATS = 512,
    parameter int ADDR_W        = 9
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    input logic         s_axis_rx_tvalid,
    input logic         s_axis_rx_tready,
    input logic         s_axis_rx_tlast,

    input logic         s_cmd_valid,
    input logic         s_cmd_ready,
    input logic         m_cmd_done_valid,

    input logic         m_ctx_req_valid,
    input logic         m_ctx_req_ready,
    input logic [ 23:0] m_ctx_req_payload,
    input logic         s_ctx_rsp_valid,
    input logic         s_ctx_rsp_ready,

    input logic         m_xlat_hint_valid,
    input logic         m_xlat_hint_ready,
    input logic [128:0] m_xlat_hint_payload,

    input logic         m_pkt_valid,
    input logic         m_pkt_ready,
    input logic [384:0] m_pkt_payload,
    input logic [  6:0] m_pkt_frame_beats,

    input logic         m_ack_in_valid,
    input logic         m_ack_in_ready,
    input logic [171:0] m_ack_in_payload,

    input logic         s_ingress_free_valid,
    input logic [  6:0] s_ingress_free_beats,

    input logic         m_drop_valid,
    input logic [  4:0] m_drop_cause,

    // Internal state
    input logic                          hdr_valid,
    input logic                          hchk_valid,
    input logic                          end_valid,
    input logic                          result_valid,
    input logic                          fld_s_ready,
    input logic                          lkp_s_ready,
    input logic                          end_s_ready,
    input logic                          rel_s_ready,
    input logic                          decide,
    input logic                          fld_valid,
    input logic                          buf_we,
    input logic [       ADDR_W:0]        beats_held_reg,
    input logic [$clog2(FRAME_SLOTS+1)-1:0] frames_held_reg
);

  // HANDSHAKES
  vtr_handshake_chk #(.WIDTH(24)) u_ctx_req (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_req_valid),
      .ready(m_ctx_req_ready),
      .data (m_ctx_req_payload)
  );

  vtr_handshake_chk #(.WIDTH(129)) u_hint (
      .clk  (clk),
      .rst  (rst),
      .valid(m_xlat_hint_valid),
      .ready(m_xlat_hint_ready),
      .data (m_xlat_hint_payload)
  );

  vtr_handshake_chk #(.WIDTH(384)) u_pkt (
      .clk  (clk),
      .rst  (rst),
      .valid(m_pkt_valid),
      .ready(m_pkt_ready),
      .data (m_pkt_payload)
  );

  vtr_handshake_chk #(.WIDTH(172)) u_ack (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ack_in_valid),
      .ready(m_ack_in_ready),
      .data (m_ack_in_payload)
  );

  // RESET AND INITIALIZATION
  a_ready_in_reset :
  assert property (@(posedge clk) (rst || !init_done) |-> !s_axis_rx_tready && !s_cmd_ready)
  else $error("%m: a port is ready in reset or before the sweep ends");

  a_quiet_before_init :
  assert property (@(posedge clk) (rst || !init_done) |->
                   !m_pkt_valid && !m_ack_in_valid && !m_xlat_hint_valid && !m_ctx_req_valid &&
                   !m_drop_valid && !m_cmd_done_valid)
  else $error("%m: an output is valid in reset or before the sweep ends");

  // FRAME RECORDS
  // A push never finds its FIFO full, because the frame slot limit bounds
  // every one of them.
  a_field_room :
  assert property (@(posedge clk) disable iff (rst) hdr_valid |-> fld_s_ready)
  else $error("%m: field record pushed into a full FIFO");

  a_lookup_room :
  assert property (@(posedge clk) disable iff (rst) hchk_valid |-> lkp_s_ready)
  else $error("%m: lookup record pushed into a full FIFO");

  a_end_room :
  assert property (@(posedge clk) disable iff (rst) end_valid |-> end_s_ready)
  else $error("%m: end record pushed into a full FIFO");

  a_release_room :
  assert property (@(posedge clk) disable iff (rst) decide |-> rel_s_ready)
  else $error("%m: release record pushed into a full FIFO");

  a_result_aligned :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> hchk_valid)
  else $error("%m: hash result out of step with the header verdict");

  a_field_ready :
  assert property (@(posedge clk) disable iff (rst) decide |-> fld_valid)
  else $error("%m: decision without its field record");

  // BUFFER SPACE
  a_beats_bound :
  assert property (@(posedge clk) disable iff (rst) beats_held_reg <= INGRESS_BEATS)
  else $error("%m: more beats held than the buffer has");

  a_frames_bound :
  assert property (@(posedge clk) disable iff (rst) frames_held_reg <= FRAME_SLOTS)
  else $error("%m: more frames held than slots");

  // FREES
  // Placement frees the packets it was given, in order, each with its own
  // beat count.
  int unsigned handed_beats[$];

  always @(posedge clk) begin
    if (rst) begin
      handed_beats.delete();
    end else begin
      if (m_pkt_valid && m_pkt_ready) begin
        handed_beats.push_back(m_pkt_frame_beats);
      end
      if (s_ingress_free_valid) begin
        a_free_known :
        assert (handed_beats.size() > 0)
        else $error("%m: free with no packet outstanding");
        if (handed_beats.size() > 0) begin
          a_free_beats :
          assert (handed_beats[0] == s_ingress_free_beats)
          else $error("%m: free of %0d beats, packet had %0d", s_ingress_free_beats,
                      handed_beats[0]);
          void'(handed_beats.pop_front());
        end
      end
    end
  end

  // SNAPSHOTS
  int unsigned snapshots_outstanding;

  always @(posedge clk) begin
    if (rst) begin
      snapshots_outstanding <= 0;
    end else begin
      snapshots_outstanding <= snapshots_outstanding + (m_ctx_req_valid && m_ctx_req_ready) -
          (s_ctx_rsp_valid && s_ctx_rsp_ready);
    end
  end

  // Only configuration and requester snapshots are asked for.
  a_snapshot_only :
  assert property (@(posedge clk) disable iff (rst) m_ctx_req_valid |->
                   (m_ctx_req_payload[23:22] == 2'd0) && (m_ctx_req_payload[21:20] <= 2'd1))
  else $error("%m: context request is not a configuration or requester snapshot");

  a_response_expected :
  assert property (@(posedge clk) disable iff (rst) s_ctx_rsp_ready |-> s_ctx_rsp_valid &&
                   (snapshots_outstanding > 0))
  else $error("%m: snapshot response taken that was not asked for");

  // DROPS
  a_drop_cause :
  assert property (@(posedge clk) disable iff (rst) m_drop_valid |->
                   (m_drop_cause <= 5'd15) || (m_drop_cause == 5'd20))
  else $error("%m: drop cause %0d is not the parser's", m_drop_cause);

  // COVERAGE
  c_buffer_full :
  cover property (@(posedge clk) disable iff (rst)
                  init_done && s_axis_rx_tvalid && !s_axis_rx_tready);
  c_overflow :
  cover property (@(posedge clk) disable iff (rst) m_drop_valid && m_drop_cause == 5'd20);

endmodule

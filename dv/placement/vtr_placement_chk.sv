// Bound checker for placement: handshakes, the gap decision rule and reset behaviour.
module vtr_placement_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_pkt_valid,
    input logic s_pkt_ready,
    input logic s_verdict_valid,
    input logic s_verdict_ready,
    input logic m_decide_valid,
    input logic m_decide_ready,
    input logic m_decide_commit,
    input logic [1:0] s_verdict_code,
    input logic m_placed_valid,
    input logic m_placed_ready,
    input logic [23:0] m_placed_psn,
    input logic m_nak_valid,
    input logic m_nak_ready,
    input logic [23:0] m_nak_psn,
    input logic m_place_aw_valid,
    input logic m_place_aw_ready,
    input logic [63:0] m_place_aw_addr,
    input logic [7:0] m_place_aw_len,
    input logic s_place_b_valid,
    input logic s_place_b_ready,
    input logic m_walk_ar_valid,
    input logic m_walk_ar_ready,
    input logic [63:0] m_walk_ar_addr,
    input logic m_txck_valid,
    input logic m_txck_ready,
    input logic m_txck_ok,
    input logic pend_free,
    input logic pend_reserve,
    input logic m_rdesc_valid,
    input logic m_rdesc_ready,
    input logic s_rdesc_valid,
    input logic s_rdesc_ready,
    input logic m_lookup_valid,
    input logic m_lookup_ready
);

  // RECEIVE DESCRIPTOR LOOKUPS
  // Admission sends a lookup only while its answer has a place, so every
  // answer is taken in the cycle it is offered.
  int rdesc_open;

  always_ff @(posedge clk) begin
    if (rst) rdesc_open <= 0;
    else
      rdesc_open <= rdesc_open + ((m_rdesc_valid && m_rdesc_ready) ? 1 : 0) -
          ((s_rdesc_valid && s_rdesc_ready) ? 1 : 0);
  end

  a_rdesc_answer_taken :
  assert property (@(posedge clk) disable iff (rst) !rst && s_rdesc_valid |-> s_rdesc_ready)
  else $error("receive descriptor answer refused");

  a_rdesc_open :
  assert property (@(posedge clk) disable iff (rst) !rst |-> rdesc_open >= 0 && rdesc_open <= 4)
  else $error("receive descriptor lookups open out of range");

  a_lookup_hold :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_lookup_valid && !m_lookup_ready |=> m_lookup_valid)
  else $error("gap lookup withdrawn before it was taken");

  // DECISION RULE
  a_decide_with_verdict :
  assert property (@(posedge clk) disable iff (rst) m_decide_valid |-> s_verdict_valid && s_verdict_ready)
  else $error("decision without its verdict handshake");

  a_verdict_with_decide :
  assert property (@(posedge clk) disable iff (rst) s_verdict_valid && s_verdict_ready |-> m_decide_valid)
  else $error("verdict taken without a decision");

  a_decide_ready :
  assert property (@(posedge clk) disable iff (rst) m_decide_valid |-> m_decide_ready)
  else $error("decision offered while the gap tracker cannot take it");

  a_commit_accept_only :
  assert property (@(posedge clk) disable iff (rst) m_decide_valid && m_decide_commit |-> s_verdict_code == 2'd0)
  else $error("commit of a verdict other than accept");

  // The B channel is shared with CQE writes, so a placement response never waits
  a_place_b_taken :
  assert property (@(posedge clk) disable iff (rst) init_done && s_place_b_valid |-> s_place_b_ready)
  else $error("placement B response not taken at once");

  // NOTHING BEFORE INITIALIZATION
  a_no_packet_before_init :
  assert property (@(posedge clk) !init_done |-> !s_pkt_ready)
  else $error("packet accepted before initialization");

  // OUTPUT STREAMS HOLD
  a_placed_hold :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_placed_valid && !m_placed_ready |=> m_placed_valid && $stable(
      m_placed_psn
  ))
  else $error("placed event changed while waiting");

  a_nak_hold :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_nak_valid && !m_nak_ready |=> m_nak_valid && $stable(
      m_nak_psn
  ))
  else $error("NAK changed while waiting");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_place_aw_valid && !m_place_aw_ready |=> m_place_aw_valid && $stable(
      m_place_aw_addr
  ))
  else $error("write address changed while waiting");

  a_walk_hold :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_walk_ar_valid && !m_walk_ar_ready |=> m_walk_ar_valid && $stable(
      m_walk_ar_addr
  ))
  else $error("walk address changed while waiting");

  a_txck_hold :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_txck_valid && !m_txck_ready |=> m_txck_valid && $stable(
      m_txck_ok
  ))
  else $error("transmit answer changed while waiting");

  // PENDING ENTRIES
  a_reserve_when_free :
  assert property (@(posedge clk) disable iff (rst) !rst && pend_reserve |-> pend_free)
  else $error("pending entry reserved while none is free");

  a_reserve_on_commit :
  assert property (@(posedge clk) disable iff (rst)
      !rst && pend_reserve |-> m_decide_valid && m_decide_commit)
  else $error("pending entry reserved without a commit");

  // BURSTS
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst)
      m_place_aw_valid |-> ({52'd0, m_place_aw_addr[11:0]} + ({56'd0, m_place_aw_len} + 64'd1) * 64) <= 64'd4096)
  else $error("placement burst crosses 4 KiB");

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (rst) m_place_aw_valid |-> m_place_aw_addr[5:0] == 6'd0)
  else $error("placement burst not 64-byte aligned");

endmodule

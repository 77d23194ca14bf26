// Admission decision of placement, taken with the gap verdict at S5.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_decide #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter ADDR_W = 9,  // ingress beat address
    parameter CONN_W = $clog2(CONN_COUNT),  // derived
    parameter JOB_W = 1 + 13 + 6 + 58 + 58 + 7 + 7 + ADDR_W + 6 + 7 + 7,
    parameter FENCE_W = CONN_W + `VTR_GEN_W + 24 + 8 + 8 + 32 + 32 + 1 + 10 + 24 + 64 + 1 + 2
) (
    input wire clk,
    input wire rst,

    // TRANSLATED PACKETS
    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [       CONN_W-1:0] s_conn,
    input  wire [   `VTR_GEN_W-1:0] s_gen,
    input  wire [   `VTR_OPC_W-1:0] s_opcode,
    input  wire [              7:0] s_flags,
    input  wire [   `VTR_PSN_W-1:0] s_psn,
    input  wire [`VTR_MSG_ID_W-1:0] s_msg_id,
    input  wire [   `VTR_LEN_W-1:0] s_msg_len,
    input  wire [   `VTR_KEY_W-1:0] s_key,
    input  wire [  `VTR_ADDR_W-1:0] s_vaddr,
    input  wire                     s_ecn,
    input  wire [   `VTR_KEY_W-1:0] s_sink_key,
    input  wire [  `VTR_ADDR_W-1:0] s_sink_vaddr,
    input  wire [`VTR_REGION_W-1:0] s_region,
    input  wire                     s_write,          // has host writes
    input  wire                     s_resolve_ok,
    input  wire                     s_resolve_error,
    input  wire                     s_invalid,
    input  wire                     s_rnr,
    input  wire                     s_access,
    input  wire                     s_split,          // the write needs two bursts
    input  wire [        JOB_W-1:0] s_job,

    // GAP VERDICT
    input  wire                      s_verdict_valid,
    output wire                      s_verdict_ready,
    input  wire [`VTR_VERDICT_W-1:0] s_verdict_code,
    input  wire [    `VTR_PSN_W-1:0] s_verdict_expected,
    input  wire [ `VTR_BITMAP_W-1:0] s_verdict_bitmap,
    input  wire                      s_verdict_gap_opened,
    input  wire                      s_verdict_gap_closed,
    input  wire                      s_verdict_stale,
    input  wire                      s_verdict_barred,
    output wire                      m_decide_valid,
    input  wire                      m_decide_ready,
    output wire                      m_decide_commit,
    output wire                      m_decide_mark,

    // RESPONDER SLOT
    output wire                     m_rslot_valid,
    input  wire                     m_rslot_ready,
    output wire [       CONN_W-1:0] m_rslot_conn,
    output wire [   `VTR_GEN_W-1:0] m_rslot_gen,
    output wire                     m_rslot_expected,
    output wire [   `VTR_PSN_W-1:0] m_rslot_psn,
    output wire [`VTR_MSG_ID_W-1:0] m_rslot_msg_id,
    output wire [   `VTR_KEY_W-1:0] m_rslot_key,
    output wire [  `VTR_ADDR_W-1:0] m_rslot_vaddr,
    output wire [   `VTR_LEN_W-1:0] m_rslot_len,
    output wire [   `VTR_KEY_W-1:0] m_rslot_sink_key,
    output wire [  `VTR_ADDR_W-1:0] m_rslot_sink_vaddr,
    input  wire                     s_rslot_valid,
    output wire                     s_rslot_ready,
    input  wire                     s_rslot_granted,
    input  wire [              9:0] s_rslot_slot,

    // REFUSALS AND DROPS
    output wire                   m_nak_valid,
    input  wire                   m_nak_ready,
    output wire [     CONN_W-1:0] m_nak_conn,
    output wire [ `VTR_GEN_W-1:0] m_nak_gen,
    output wire [ `VTR_PSN_W-1:0] m_nak_psn,
    output wire [ `VTR_SYN_W-1:0] m_nak_syndrome,
    output wire                   m_dup_valid,
    input  wire                   m_dup_ready,
    output wire [     CONN_W-1:0] m_dup_conn,
    output wire [ `VTR_GEN_W-1:0] m_dup_gen,
    output wire                   m_drop_valid,
    output wire [`VTR_DROP_W-1:0] m_drop_cause,

    // ACK ENGINE PENDING ENTRIES
    input  wire pend_free,
    output wire pend_reserve,

    // WRITE JOBS AND FENCE ENTRIES
    output wire               m_job_valid,
    input  wire               m_job_ready,
    output wire [  JOB_W-1:0] m_job_data,
    output wire               m_fence_valid,
    input  wire               m_fence_ready,
    output wire [FENCE_W-1:0] m_fence_data,

    // DEREGISTER
    input  wire                     dereg_active,
    input  wire [`VTR_REGION_W-1:0] dereg_region,
    output wire                     dereg_hit      // holds a packet of the region
);

  reg                      s5_valid_reg;
  reg  [       CONN_W-1:0] s5_conn_reg;
  reg  [   `VTR_GEN_W-1:0] s5_gen_reg;
  reg  [   `VTR_OPC_W-1:0] s5_opcode_reg;
  reg  [              7:0] s5_flags_reg;
  reg  [   `VTR_PSN_W-1:0] s5_psn_reg;
  reg  [`VTR_MSG_ID_W-1:0] s5_msg_id_reg;
  reg  [   `VTR_LEN_W-1:0] s5_msg_len_reg;
  reg  [   `VTR_KEY_W-1:0] s5_key_reg;
  reg  [  `VTR_ADDR_W-1:0] s5_vaddr_reg;
  reg                      s5_ecn_reg;
  reg  [   `VTR_KEY_W-1:0] s5_sink_key_reg;
  reg  [  `VTR_ADDR_W-1:0] s5_sink_vaddr_reg;
  reg  [`VTR_REGION_W-1:0] s5_region_reg;
  reg                      s5_write_reg;
  reg                      s5_host_error_reg;  // a walk for the access failed on the host
  reg  [              1:0] s5_bursts_reg;
  reg  [   `VTR_SYN_W-1:0] s5_syndrome_reg;  // OK when admissible
  reg  [  `VTR_DROP_W-1:0] s5_cause_reg;
  reg  [        JOB_W-1:0] s5_job_reg;
  reg                      s5_slot_sent_reg;
  reg                      s5_slot_got_reg;
  reg                      s5_slot_granted_reg;
  reg  [              9:0] s5_slot_reg;

  wire                     s5_take;
  wire                     s_fire;
  wire                     s5_read_req;
  wire                     verdict_accept;
  wire                     verdict_duplicate;
  wire                     s5_refused;
  wire                     s5_dereg_hit;
  wire                     slot_wait;
  wire                     s5_above;
  wire                     s5_pend_kind;
  wire                     pend_short;
  wire                     commit;
  wire                     need_nak;
  wire                     resources;
  wire                     decide_fire;
  wire [   `VTR_SYN_W-1:0] nak_syndrome;
  wire [   `VTR_PSN_W-1:0] expected_distance;

  assign s5_take = !s5_valid_reg || decide_fire;
  assign s_ready = s5_take;
  assign s_fire = s_valid && s5_take;
  assign s5_read_req = (s5_opcode_reg == `VTR_OPC_READ_REQ);
  assign verdict_accept = (s_verdict_code == `VTR_VERDICT_ACCEPT);
  assign verdict_duplicate = (s_verdict_code == `VTR_VERDICT_DUPLICATE);
  assign s5_refused = (s5_syndrome_reg != `VTR_SYN_OK);
  // A packet whose walk failed on the host is refused too, because it would
  // otherwise take a fence entry that the deregister's drain does not count.
  assign s5_dereg_hit = dereg_active && (s5_region_reg == dereg_region) && (s5_write_reg ||
      s5_host_error_reg || (s5_read_req && (s5_msg_len_reg != 0) && !s5_slot_sent_reg));

  // The PSN is the expected one exactly when the commit moves the expected
  // PSN past it, which shows as the new expected PSN lying above the PSN.
  assign expected_distance = s5_psn_reg - s_verdict_expected;
  assign s5_above = !expected_distance[`VTR_PSN_W-1];

  // PENDING ENTRY
  // A SEND or READ_RESPONSE last packet or a READ_REQUEST admitted above the
  // expected PSN holds an ACK engine entry until the placed PSN reaches it.
  // Without a free entry it is dropped as no-range. A READ_REQUEST is judged
  // before its slot request, so a granted slot is never thrown away, and only
  // this reservation lowers pend_free, so it stays high until the decision.
  assign s5_pend_kind = s5_read_req || (s5_flags_reg[`VTR_FLAG_LAST] &&
      ((s5_opcode_reg == `VTR_OPC_SEND) || (s5_opcode_reg == `VTR_OPC_READ_RESP)));
  assign pend_short = verdict_accept && !s_verdict_barred && !s5_refused && !s5_dereg_hit &&
      s5_pend_kind && s5_above && !pend_free && !s5_slot_sent_reg;

  // A deregister refuses a READ_REQUEST only until its slot is asked for, so
  // a granted slot is never thrown away.
  assign m_rslot_valid = !rst && s5_valid_reg && s_verdict_valid && verdict_accept &&
      !s_verdict_barred && !s5_refused && s5_read_req && !s5_slot_sent_reg && !pend_short &&
      !s5_dereg_hit;
  assign m_rslot_conn = s5_conn_reg;
  assign m_rslot_gen = s5_gen_reg;
  assign m_rslot_expected = expected_distance[`VTR_PSN_W-1];
  assign m_rslot_psn = s5_psn_reg;
  assign m_rslot_msg_id = s5_msg_id_reg;
  assign m_rslot_key = s5_key_reg;
  assign m_rslot_vaddr = s5_vaddr_reg;
  assign m_rslot_len = s5_msg_len_reg;
  assign m_rslot_sink_key = s5_sink_key_reg;
  assign m_rslot_sink_vaddr = s5_sink_vaddr_reg;
  assign s_rslot_ready = !rst && s5_valid_reg && s5_slot_sent_reg && !s5_slot_got_reg;

  assign slot_wait = verdict_accept && !s_verdict_barred && !s5_refused && s5_read_req &&
      !s5_slot_got_reg && !pend_short && !s5_dereg_hit;
  assign commit = verdict_accept && !s_verdict_barred && !s5_refused && !s5_dereg_hit &&
      !pend_short && (!s5_read_req || s5_slot_granted_reg);
  assign nak_syndrome = s5_refused ? s5_syndrome_reg :
      (s5_dereg_hit ? `VTR_SYN_ACCESS : `VTR_SYN_RNR);
  assign need_nak = verdict_accept && !s_verdict_barred && !commit && !pend_short;
  assign pend_reserve = decide_fire && commit && s5_pend_kind && s5_above && pend_free;

  reg                   nak_valid_reg;
  reg [     CONN_W-1:0] nak_conn_reg;
  reg [ `VTR_GEN_W-1:0] nak_gen_reg;
  reg [ `VTR_PSN_W-1:0] nak_psn_reg;
  reg [ `VTR_SYN_W-1:0] nak_syndrome_reg;
  reg                   dup_valid_reg;
  reg [     CONN_W-1:0] dup_conn_reg;
  reg [ `VTR_GEN_W-1:0] dup_gen_reg;
  reg                   drop_valid_reg;
  reg [`VTR_DROP_W-1:0] drop_cause_reg;

  assign resources = m_job_ready && (!commit || m_fence_ready) &&
      (!need_nak || !nak_valid_reg || m_nak_ready) &&
      (!verdict_duplicate || !dup_valid_reg || m_dup_ready);
  assign decide_fire = !rst && s5_valid_reg && s_verdict_valid && !slot_wait && resources;
  assign s_verdict_ready = decide_fire;
  assign m_decide_valid = decide_fire;
  assign m_decide_commit = commit;

  // An access refusal marks its PSN, and the gap tracker bars every later
  // packet above it, which is dropped here with no NAK.
  assign m_decide_mark = need_nak && (nak_syndrome == `VTR_SYN_ACCESS);

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else if (s5_take) begin
      s5_valid_reg <= s_fire;
    end
    if (s_fire) begin
      s5_conn_reg <= s_conn;
      s5_gen_reg <= s_gen;
      s5_opcode_reg <= s_opcode;
      s5_flags_reg <= s_flags;
      s5_psn_reg <= s_psn;
      s5_msg_id_reg <= s_msg_id;
      s5_msg_len_reg <= s_msg_len;
      s5_key_reg <= s_key;
      s5_vaddr_reg <= s_vaddr;
      s5_ecn_reg <= s_ecn;
      s5_sink_key_reg <= s_sink_key;
      s5_sink_vaddr_reg <= s_sink_vaddr;
      s5_region_reg <= s_region;
      s5_write_reg <= s_write && s_resolve_ok;
      s5_host_error_reg <= s_write && !s_resolve_ok && s_resolve_error;
      s5_bursts_reg <= (s_write && s_resolve_ok) ? (s_split ? 2'd2 : 2'd1) : 2'd0;
      s5_job_reg <= s_job | {(s_write && s_resolve_ok), {(JOB_W - 1) {1'b0}}};
      s5_slot_sent_reg <= 1'b0;
      s5_slot_got_reg <= 1'b0;
      // The lowest-numbered drop cause wins
      s5_syndrome_reg <= `VTR_SYN_OK;
      s5_cause_reg <= `VTR_DROP_ACCESS;
      if (s_rnr) begin
        s5_syndrome_reg <= `VTR_SYN_RNR;
        s5_cause_reg    <= `VTR_DROP_RNR;
      end else if (s_access || (s_write && !s_resolve_ok && !s_resolve_error)) begin
        s5_syndrome_reg <= `VTR_SYN_ACCESS;
      end else if (s_invalid) begin
        s5_syndrome_reg <= `VTR_SYN_INVALID;
        s5_cause_reg    <= `VTR_DROP_INVALID;
      end
    end else begin
      if (m_rslot_valid && m_rslot_ready) begin
        s5_slot_sent_reg <= 1'b1;
      end
      if (s_rslot_valid && s_rslot_ready) begin
        s5_slot_got_reg     <= 1'b1;
        s5_slot_granted_reg <= s_rslot_granted;
        s5_slot_reg         <= s_rslot_slot;
      end
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      nak_valid_reg  <= 1'b0;
      dup_valid_reg  <= 1'b0;
      drop_valid_reg <= 1'b0;
    end else begin
      if (m_nak_ready) begin
        nak_valid_reg <= 1'b0;
      end
      if (m_dup_ready) begin
        dup_valid_reg <= 1'b0;
      end
      drop_valid_reg <= decide_fire && !commit;
      if (decide_fire && need_nak) begin
        nak_valid_reg <= 1'b1;
      end
      if (decide_fire && verdict_duplicate) begin
        dup_valid_reg <= 1'b1;
      end
    end
    if (decide_fire && need_nak) begin
      nak_conn_reg     <= s5_conn_reg;
      nak_gen_reg      <= s5_gen_reg;
      nak_psn_reg      <= s5_psn_reg;
      nak_syndrome_reg <= nak_syndrome;
    end
    if (decide_fire && verdict_duplicate) begin
      dup_conn_reg <= s5_conn_reg;
      dup_gen_reg  <= s5_gen_reg;
    end
    // A stale generation comes with a WINDOW code, so it is told apart first
    if (s_verdict_stale) begin
      drop_cause_reg <= `VTR_DROP_NOT_READY;
    end else begin
      case (s_verdict_code)
        `VTR_VERDICT_DUPLICATE: drop_cause_reg <= `VTR_DROP_DUPLICATE;
        `VTR_VERDICT_WINDOW:    drop_cause_reg <= `VTR_DROP_WINDOW;
        `VTR_VERDICT_NO_RANGE:  drop_cause_reg <= `VTR_DROP_NO_RANGE;
        default: begin
          if (s_verdict_barred) begin
            drop_cause_reg <= `VTR_DROP_ACCESS;
          end else begin
            drop_cause_reg <= s5_refused ? s5_cause_reg :
                (s5_dereg_hit ? `VTR_DROP_ACCESS :
                 (pend_short ? `VTR_DROP_NO_RANGE : `VTR_DROP_RNR));
          end
        end
      endcase
    end
  end

  assign m_nak_valid = nak_valid_reg;
  assign m_nak_conn = nak_conn_reg;
  assign m_nak_gen = nak_gen_reg;
  assign m_nak_psn = nak_psn_reg;
  assign m_nak_syndrome = nak_syndrome_reg;
  assign m_dup_valid = dup_valid_reg;
  assign m_dup_conn = dup_conn_reg;
  assign m_dup_gen = dup_gen_reg;
  assign m_drop_valid = drop_valid_reg;
  assign m_drop_cause = drop_cause_reg;

  // Every packet sends a job, so the ingress buffer is freed in order; only
  // a committed packet with a translated access writes.
  assign m_job_valid = decide_fire;
  assign m_job_data = commit ? s5_job_reg : {1'b0, s5_job_reg[JOB_W-2:0]};
  assign m_fence_valid = decide_fire && commit;
  assign m_fence_data = {
    s5_conn_reg,
    s5_gen_reg,
    s5_psn_reg,
    s5_opcode_reg,
    s5_flags_reg,
    s5_msg_id_reg,
    s5_msg_len_reg,
    s5_ecn_reg,
    s5_slot_reg,
    s_verdict_expected,
    s_verdict_bitmap,
    (s_verdict_gap_opened || s_verdict_gap_closed),
    (commit ? (s5_host_error_reg ? `VTR_PLC_BURSTS_ERROR : s5_bursts_reg) : 2'd0)
  };

  assign dereg_hit = s5_valid_reg && (s5_region_reg == dereg_region);

  wire unused_decide_ready;
  assign unused_decide_ready = m_decide_ready;

endmodule

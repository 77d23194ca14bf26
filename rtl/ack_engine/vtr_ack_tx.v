// Sender side of the ACK engine: requester record update on ACKs, expiries and reads.
`include "vtr_defs.vh"

module vtr_ack_tx #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter TICK_W     = 21,                 // width of the timer's tick count
    parameter RNR_DEPTH  = 16,                 // connections waiting after an RNR NAK
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire enable, // initialization finished

    input wire [`VTR_RTO_W-1:0] cfg_rnr_delay,  // ticks
    input wire [    TICK_W-1:0] tick_now,

    // connection command in progress
    input  wire              hold,       // start no event but completed reads
    input  wire [CONN_W-1:0] hold_conn,
    input  wire              kill,       // end every RNR wait of hold_conn
    output wire              quiet,      // no event in progress

    // ACK frames from the receive parser
    input  wire                     s_ack_in_valid,
    output wire                     s_ack_in_ready,
    input  wire [       CONN_W-1:0] s_ack_in_conn,
    input  wire [   `VTR_GEN_W-1:0] s_ack_in_gen,
    input  wire [   `VTR_PSN_W-1:0] s_ack_in_psn,
    input  wire [   `VTR_SYN_W-1:0] s_ack_in_syndrome,
    input  wire [              7:0] s_ack_in_flags,
    input  wire [   `VTR_PSN_W-1:0] s_ack_in_nak_psn,
    input  wire [   `VTR_PSN_W-1:0] s_ack_in_sack_base,
    input  wire [`VTR_BITMAP_W-1:0] s_ack_in_sack_map,

    // timer expiries
    input  wire              s_expiry_valid,
    output wire              s_expiry_ready,
    input  wire [CONN_W-1:0] s_expiry_conn,
    input  wire              s_expiry_retry_exceeded,

    // completed reads from the receiver side
    input  wire                  s_rdone_valid,
    output wire                  s_rdone_ready,
    input  wire [    CONN_W-1:0] s_rdone_conn,
    input  wire [`VTR_GEN_W-1:0] s_rdone_gen,

    // timer restarts for applied read responses
    input  wire              s_restart_valid,
    output wire              s_restart_ready,
    input  wire [CONN_W-1:0] s_restart_conn,

    // requester record client of the context store
    output wire                      m_ctx_req_valid,
    input  wire                      m_ctx_req_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_req_rec,
    output wire [        CONN_W-1:0] m_ctx_req_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_req_gen,
    output wire [             511:0] m_ctx_req_data,
    input  wire                      s_ctx_rsp_valid,
    output wire                      s_ctx_rsp_ready,
    input  wire [             511:0] s_ctx_rsp_data,
    input  wire                      s_ctx_rsp_mismatch,

    // wake-ups to the pacer
    output wire                   m_wake_valid,
    input  wire                   m_wake_ready,
    output wire [     CONN_W-1:0] m_wake_conn,
    output wire [`VTR_WAKE_W-1:0] m_wake_cause,

    // ECN echoes to congestion control
    output wire              m_ecn_valid,
    input  wire              m_ecn_ready,
    output wire [CONN_W-1:0] m_ecn_conn,

    // timer restart and cancel
    output wire              m_arm_valid,
    input  wire              m_arm_ready,
    output wire [CONN_W-1:0] m_arm_conn,
    output wire              m_arm_cancel,
    output wire              m_arm_reset_backoff,

    // messages retired in transmit sequence order
    output wire                      m_sdesc_retire_valid,
    input  wire                      m_sdesc_retire_ready,
    output wire [        CONN_W-1:0] m_sdesc_retire_conn,
    output wire [    `VTR_GEN_W-1:0] m_sdesc_retire_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_seq,    // first message retired
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_count,

    // connection errors with the message that takes the cause
    output wire                      m_fault_valid,
    input  wire                      m_fault_ready,
    output wire [        CONN_W-1:0] m_fault_conn,
    output wire [    `VTR_GEN_W-1:0] m_fault_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fault_seq,
    output wire [     `VTR_ST_W-1:0] m_fault_status,

    // the same errors, reported to the register block
    output wire                  m_error_valid,
    input  wire                  m_error_ready,
    output wire [    CONN_W-1:0] m_error_conn,
    output wire [`VTR_GEN_W-1:0] m_error_gen,
    output wire [ `VTR_ST_W-1:0] m_error_status,

    // statistics pulses
    output wire       ack_stale,            // ACK outside [una, next] dropped
    output reg        stat_nak_rnr,         // NAK frames taken, by syndrome
    output reg        stat_nak_access,
    output reg        stat_nak_invalid,
    output reg        stat_ecn_echo,        // ACK frames taken with ECN_ECHO
    output reg        stat_timeout,         // expiries taken
    output reg        stat_retry_exceeded,  // connections moved to error by the retry limit
    output reg  [6:0] stat_holes_marked     // PSNs newly marked for retransmission
);

  localparam PSN_W = `VTR_PSN_W;
  localparam MAP_W = `VTR_BITMAP_W;
  localparam SEQ_W = `VTR_MSG_SEQ_W;
  localparam GEN_W = `VTR_GEN_W;
  localparam [PSN_W-1:0] MAP_SIZE = 64;

  localparam [1:0] E_ACK = 2'd0;
  localparam [1:0] E_EXPIRY = 2'd1;
  localparam [1:0] E_RDONE = 2'd2;
  localparam [1:0] E_RNR_END = 2'd3;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CFG = 3'd1;
  localparam [2:0] S_CFG_WAIT = 3'd2;
  localparam [2:0] S_LOCK = 3'd3;
  localparam [2:0] S_WAIT = 3'd4;
  localparam [2:0] S_CALC = 3'd5;
  localparam [2:0] S_FINAL = 3'd6;
  localparam [2:0] S_WRITE = 3'd7;

  // OUTPUT QUEUES
  wire wake_space;
  wire ecn_space;
  wire arm_space;
  wire retire_space;
  wire fault_space;
  wire error_space;
  wire rnr_space;
  wire all_space;

  assign all_space = wake_space && ecn_space && arm_space && retire_space && fault_space &&
      error_space && rnr_space;

  // RNR WAITS
  // The delay is one global value, so waits end in the order they start and
  // one ring ordered by deadline serves every connection. A command clears
  // the waits of its connection in place, and the head skips cleared slots.
  localparam RNR_W = CONN_W + GEN_W + TICK_W;
  localparam RNR_AW = $clog2(RNR_DEPTH);
  localparam [RNR_AW:0] RNR_FULL = RNR_DEPTH[RNR_AW:0];
  wire rnr_push;
  wire [RNR_W-1:0] rnr_push_data;
  wire rnr_head_valid;
  wire rnr_pop;
  wire rnr_skip;
  wire [RNR_W-1:0] rnr_head_data;
  wire [CONN_W-1:0] rnr_head_conn;
  wire [GEN_W-1:0] rnr_head_gen;
  wire [TICK_W-1:0] rnr_head_deadline;
  wire [TICK_W-1:0] rnr_lateness;
  wire rnr_due;

  reg [RNR_W-1:0] rnr_data_reg[0:RNR_DEPTH-1];
  reg [RNR_DEPTH-1:0] rnr_valid_reg;
  reg [RNR_AW-1:0] rnr_head_reg;
  reg [RNR_AW-1:0] rnr_tail_reg;
  reg [RNR_AW:0] rnr_used_reg;  // slots from head to tail, cleared ones included
  wire [RNR_DEPTH-1:0] rnr_kill;

  genvar rnr_index;
  generate
    for (rnr_index = 0; rnr_index < RNR_DEPTH; rnr_index = rnr_index + 1) begin : g_rnr_kill
      assign rnr_kill[rnr_index] = kill && rnr_data_reg[rnr_index][RNR_W-1-:CONN_W] == hold_conn;
    end
  endgenerate

  assign rnr_space = rnr_used_reg != RNR_FULL;
  assign rnr_head_data = rnr_data_reg[rnr_head_reg];
  assign rnr_head_valid = (rnr_used_reg != {(RNR_AW + 1) {1'b0}}) && rnr_valid_reg[rnr_head_reg];
  assign rnr_skip = (rnr_used_reg != {(RNR_AW + 1) {1'b0}}) && !rnr_valid_reg[rnr_head_reg];

  always @(posedge clk) begin
    if (rnr_push) begin
      rnr_data_reg[rnr_tail_reg] <= rnr_push_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rnr_valid_reg <= {RNR_DEPTH{1'b0}};
      rnr_head_reg  <= {RNR_AW{1'b0}};
      rnr_tail_reg  <= {RNR_AW{1'b0}};
      rnr_used_reg  <= {(RNR_AW + 1) {1'b0}};
    end else begin
      rnr_valid_reg <= rnr_valid_reg & ~rnr_kill;
      if (rnr_pop) begin
        rnr_valid_reg[rnr_head_reg] <= 1'b0;
      end
      if (rnr_push) begin
        rnr_valid_reg[rnr_tail_reg] <= 1'b1;
        rnr_tail_reg <= rnr_tail_reg + 1'b1;
      end
      if (rnr_pop || rnr_skip) begin
        rnr_head_reg <= rnr_head_reg + 1'b1;
      end
      rnr_used_reg <= rnr_used_reg + {{RNR_AW{1'b0}}, rnr_push} -
          {{RNR_AW{1'b0}}, rnr_pop || rnr_skip};
    end
  end

  assign {rnr_head_conn, rnr_head_gen, rnr_head_deadline} = rnr_head_data;
  assign rnr_lateness = tick_now - rnr_head_deadline;
  assign rnr_due = rnr_head_valid && !rnr_lateness[TICK_W-1];

  // EVENT SELECTION
  reg  [           2:0] state_reg;
  reg  [           1:0] kind_reg;
  reg  [    CONN_W-1:0] conn_reg;
  reg  [     GEN_W-1:0] gen_reg;
  reg  [     PSN_W-1:0] psn_reg;  // cumulative PSN
  reg  [`VTR_SYN_W-1:0] syndrome_reg;
  reg                   ecn_echo_reg;
  reg  [     PSN_W-1:0] nak_psn_reg;
  reg                   sack_ok_reg;
  reg  [     MAP_W-1:0] sack_reg;
  reg                   exceeded_reg;

  wire                  idle;
  wire                  take_rdone;
  wire                  take_rnr;
  wire                  take_expiry;
  wire                  take_ack;

  // Read response restarts go first and only between events, so a restart
  // never lands behind the cancel of the completed read it belongs to, and
  // an event always finds its output queues with room.
  assign s_restart_ready = (state_reg == S_IDLE) && enable && arm_space;
  // Completed reads are still taken under a command, so the receive side's
  // drain, which waits for them, can empty.
  assign idle = (state_reg == S_IDLE) && enable && all_space && !s_restart_valid;
  assign take_rdone = idle && s_rdone_valid;
  assign take_rnr = idle && !hold && !s_rdone_valid && rnr_due;
  assign take_expiry = idle && !hold && !s_rdone_valid && !rnr_due && s_expiry_valid;
  assign take_ack = idle && !hold && !s_rdone_valid && !rnr_due && !s_expiry_valid &&
      s_ack_in_valid;
  assign quiet = state_reg == S_IDLE;
  assign s_rdone_ready = take_rdone;
  assign rnr_pop = take_rnr;
  assign s_expiry_ready = take_expiry;
  assign s_ack_in_ready = take_ack;

  always @(posedge clk) begin
    if (take_rdone) begin
      kind_reg <= E_RDONE;
      conn_reg <= s_rdone_conn;
      gen_reg  <= s_rdone_gen;
    end else if (take_rnr) begin
      kind_reg <= E_RNR_END;
      conn_reg <= rnr_head_conn;
      gen_reg  <= rnr_head_gen;
    end else if (take_expiry) begin
      kind_reg     <= E_EXPIRY;
      conn_reg     <= s_expiry_conn;
      exceeded_reg <= s_expiry_retry_exceeded;
    end else if (take_ack) begin
      kind_reg     <= E_ACK;
      conn_reg     <= s_ack_in_conn;
      gen_reg      <= s_ack_in_gen;
      psn_reg      <= s_ack_in_psn;
      syndrome_reg <= s_ack_in_syndrome;
      ecn_echo_reg <= s_ack_in_flags[`VTR_FLAG_ECN_ECHO];
      nak_psn_reg  <= s_ack_in_nak_psn;
      // The SACK block is based at the cumulative PSN; any other base is ignored.
      sack_ok_reg  <= s_ack_in_sack_base == s_ack_in_psn;
      sack_reg     <= s_ack_in_sack_map & ~{{(MAP_W - 1) {1'b0}}, 1'b1};
    end
    if (state_reg == S_CFG_WAIT && s_ctx_rsp_valid) begin
      gen_reg <= s_ctx_rsp_data[`VTR_CFG_GEN];
    end
  end

  // STAGE 1, AT THE LOCK RESPONSE
  wire    [`VTR_REQ_W-1:0] rec_in;
  wire    [     PSN_W-1:0] una_in;
  wire    [     PSN_W-1:0] out_full;
  wire    [     PSN_W-1:0] adv_full;
  wire    [     PSN_W-1:0] high_full;
  wire    [     PSN_W-1:0] nak_full;
  wire    [     PSN_W-1:0] rnr_full;
  wire                     adv_ok;
  wire    [           6:0] out_in;
  wire    [           6:0] adv_in;
  wire    [           6:0] out_new_in;
  wire    [     MAP_W-1:0] live_new_in;
  wire    [     MAP_W-1:0] sack_live;
  reg     [           6:0] sack_top;
  wire                     old_high_ok;
  wire    [           6:0] old_high_rel;
  wire    [           6:0] high_rel;
  wire                     have_high;
  wire                     rsp_take;
  integer                  bit_index;

  assign rec_in = s_ctx_rsp_data[`VTR_REQ_W-1:0];
  assign una_in = rec_in[`VTR_REQ_UNA_PSN];
  assign out_full = rec_in[`VTR_REQ_NEXT_PSN] - una_in;
  assign adv_full = psn_reg - una_in;
  assign adv_ok = (kind_reg == E_ACK) && (adv_full <= out_full);
  assign out_in = out_full[6:0];
  assign adv_in = adv_ok ? adv_full[6:0] : 7'd0;
  assign out_new_in = out_in - adv_in;
  assign live_new_in = out_new_in[6] ? {MAP_W{1'b1}} : ~({MAP_W{1'b1}} << out_new_in[5:0]);
  assign sack_live = (adv_ok && sack_ok_reg) ? (sack_reg & live_new_in) : {MAP_W{1'b0}};

  always @* begin
    sack_top = 7'd0;
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin
      if (sack_live[bit_index]) begin
        sack_top = bit_index[6:0];
      end
    end
  end

  // The stored highest SACK counts only while it is still inside [una, next).
  assign high_full = rec_in[`VTR_REQ_HIGH_SACK] - psn_reg;
  assign old_high_ok = adv_ok && (high_full < {{(PSN_W - 7) {1'b0}}, out_new_in});
  assign old_high_rel = high_full[6:0];
  assign have_high = (|sack_live) || old_high_ok;
  assign high_rel = (!old_high_ok || ((|sack_live) && sack_top > old_high_rel)) ?
      sack_top : old_high_rel;
  assign nak_full = nak_psn_reg - una_in;
  assign rnr_full = nak_psn_reg - psn_reg;
  assign rsp_take = (state_reg == S_WAIT) && s_ctx_rsp_valid;

  reg [`VTR_REQ_W-1:0] rec_reg;
  reg                  adv_ok_reg;
  reg [           6:0] out_reg;
  reg [           6:0] adv_reg;
  reg [           6:0] out_new_reg;
  reg [     MAP_W-1:0] live_new_reg;
  reg [     MAP_W-1:0] sack_live_reg;
  reg [     MAP_W-1:0] allow_reg;  // positions at least three below the highest SACK
  reg [     MAP_W-1:0] pass_mask_reg;  // start bits at positions 1 to adv
  reg [     MAP_W-1:0] nak_mask_reg;  // start bits at positions 1 to the refused PSN
  reg [     MAP_W-1:0] rnr_mask_reg;  // positions from the refused PSN up, after the advance
  reg                  have_high_reg;
  reg [           6:0] high_rel_reg;
  reg                  mismatch_reg;

  always @(posedge clk) begin
    if (rsp_take) begin
      rec_reg <= rec_in;
      mismatch_reg <= s_ctx_rsp_mismatch;
      adv_ok_reg <= adv_ok;
      out_reg <= out_in;
      adv_reg <= adv_in;
      out_new_reg <= out_new_in;
      live_new_reg <= live_new_in;
      sack_live_reg <= sack_live;
      have_high_reg <= have_high;
      high_rel_reg <= high_rel;
      allow_reg <= (have_high && high_rel >= 7'd3) ?
          ~({MAP_W{1'b1}} << (high_rel - 7'd2)) : {MAP_W{1'b0}};
      pass_mask_reg <= ~({MAP_W{1'b1}} << adv_in) & ~{{(MAP_W - 1) {1'b0}}, 1'b1} |
          (adv_in[6] ? {MAP_W{1'b0}} : ({{(MAP_W - 1) {1'b0}}, 1'b1} << adv_in[5:0])) &
          ~{{(MAP_W - 1) {1'b0}}, 1'b1};
      nak_mask_reg <= (nak_full < out_full) ?
          ((~({MAP_W{1'b1}} << nak_full[5:0]) | ({{(MAP_W - 1) {1'b0}}, 1'b1} << nak_full[5:0])) &
           ~{{(MAP_W - 1) {1'b0}}, 1'b1}) : {MAP_W{1'b0}};
      rnr_mask_reg <= (rnr_full[PSN_W-1] || rnr_full == {PSN_W{1'b0}}) ? {MAP_W{1'b1}} :
          (rnr_full < MAP_SIZE) ? ({MAP_W{1'b1}} << rnr_full[5:0]) : {MAP_W{1'b0}};
    end
  end

  // STAGE 2
  wire [MAP_W-1:0] start_pass;
  wire [MAP_W-1:0] start_nak;
  reg  [      6:0] pass_count;
  reg  [      6:0] nak_count;

  assign start_pass = rec_reg[`VTR_REQ_MSG_START] & pass_mask_reg;
  assign start_nak  = rec_reg[`VTR_REQ_MSG_START] & nak_mask_reg;

  always @* begin
    pass_count = 7'd0;
    nak_count  = 7'd0;
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin
      pass_count = pass_count + {6'd0, start_pass[bit_index]};
      nak_count  = nak_count + {6'd0, start_nak[bit_index]};
    end
  end

  wire [MAP_W-1:0] holes_shift;
  wire [MAP_W-1:0] rtx_shift;
  wire [MAP_W-1:0] eligible;
  wire [MAP_W-1:0] rnr_marks;
  wire [SEQ_W-1:0] una_seq_next;
  wire [SEQ_W-1:0] retire_seq;
  wire [SEQ_W-1:0] read_done_next;
  wire             reads_out;
  wire [SEQ_W-1:0] retire_limit;
  wire             is_ack;
  wire             is_rnr_nak;
  wire             is_fatal_nak;
  wire             live;
  wire             frozen;
  wire             expiry_act;
  wire             any_out;

  assign is_ack = (kind_reg == E_ACK) && adv_ok_reg;
  assign holes_shift = rec_reg[`VTR_REQ_HOLES] >> adv_reg;
  assign rtx_shift = rec_reg[`VTR_REQ_RETRANSMITTED] >> adv_reg;
  assign eligible = ~sack_live_reg & ~rtx_shift & live_new_reg & allow_reg;
  assign rnr_marks = rnr_mask_reg & live_new_reg & ~sack_live_reg;
  assign una_seq_next = (out_new_reg == 7'd0) ?
      rec_reg[`VTR_REQ_TX_MSG_SEQ] - {{(SEQ_W - 1) {1'b0}}, rec_reg[`VTR_REQ_CUR_VALID]} :
      rec_reg[`VTR_REQ_UNA_MSG_SEQ] + {9'd0, pass_count};
  assign retire_seq = rec_reg[`VTR_REQ_RETIRE_SEQ];
  assign read_done_next = rec_reg[`VTR_REQ_READ_DONE] + {{(SEQ_W - 1) {1'b0}}, kind_reg == E_RDONE};
  assign reads_out = rec_reg[`VTR_REQ_READ_SEQ] != read_done_next;
  // A message is retired only once no read is waiting for its response, so
  // a READ never retires ahead of its data and later messages wait behind it.
  assign retire_limit = reads_out ? retire_seq :
      (is_ack ? una_seq_next : rec_reg[`VTR_REQ_UNA_MSG_SEQ]);
  assign is_rnr_nak = is_ack && (syndrome_reg == `VTR_SYN_RNR) && !rec_reg[`VTR_REQ_RNR_WAIT];
  assign is_fatal_nak = is_ack && (syndrome_reg != `VTR_SYN_OK) && (syndrome_reg != `VTR_SYN_RNR);
  // A connection that this side moved to error is frozen: later events write
  // its record back unchanged and act on nothing, so no hole is resent, no
  // message retires and no second fault is raised.
  assign frozen = rec_reg[`VTR_REQ_FAULTED];
  assign live = !mismatch_reg && !frozen;
  assign any_out = out_reg != 7'd0;
  assign expiry_act = (kind_reg == E_EXPIRY) && !rec_reg[`VTR_REQ_RNR_WAIT] &&
      (any_out || reads_out);

  reg [ `VTR_REQ_W-1:0] rec_next;
  reg                   wake_next;
  reg [`VTR_WAKE_W-1:0] cause_next;
  reg                   arm_next;
  reg                   cancel_next;
  reg                   backoff_next;
  reg                   fault_next;
  reg [      SEQ_W-1:0] fault_seq_next;
  reg [  `VTR_ST_W-1:0] fault_status_next;

  always @* begin
    rec_next = rec_reg;
    wake_next = 1'b0;
    cause_next = `VTR_WAKE_HOLE;
    arm_next = 1'b0;
    cancel_next = 1'b0;
    backoff_next = 1'b0;
    fault_next = 1'b0;
    fault_seq_next = rec_reg[`VTR_REQ_UNA_MSG_SEQ];
    fault_status_next = `VTR_ST_REMOTE_ACCESS;

    case (kind_reg)
      E_ACK: begin
        if (adv_ok_reg) begin
          rec_next[`VTR_REQ_UNA_PSN] = psn_reg;
          rec_next[`VTR_REQ_MSG_START] = rec_reg[`VTR_REQ_MSG_START] >> adv_reg;
          rec_next[`VTR_REQ_HOLES] = (holes_shift & ~sack_live_reg) | eligible;
          rec_next[`VTR_REQ_RETRANSMITTED] = rtx_shift;
          rec_next[`VTR_REQ_UNA_MSG_SEQ] = una_seq_next;
          if (have_high_reg) begin
            rec_next[`VTR_REQ_HIGH_SACK] = psn_reg + {{(PSN_W - 7) {1'b0}}, high_rel_reg};
          end
          if (adv_reg != 7'd0) begin
            rec_next[`VTR_REQ_RETRY] = 4'd0;
            arm_next = 1'b1;
            cancel_next = (out_new_reg == 7'd0) && !reads_out;
            backoff_next = 1'b1;
          end
          if (|(eligible & ~holes_shift)) begin
            wake_next  = 1'b1;
            cause_next = `VTR_WAKE_HOLE;
          end else if (adv_reg != 7'd0 && out_reg == 7'd64) begin
            wake_next  = 1'b1;
            cause_next = `VTR_WAKE_WINDOW;
          end
          // The PSNs to resend after the wait are marked now. The builder
          // sends nothing during the wait, and later SACKs clear their marks.
          if (is_rnr_nak) begin
            rec_next[`VTR_REQ_RNR_WAIT] = 1'b1;
            rec_next[`VTR_REQ_HOLES] = (holes_shift & ~sack_live_reg) | eligible | rnr_marks;
            rec_next[`VTR_REQ_RETRANSMITTED] = rtx_shift & ~rnr_marks;
            arm_next = 1'b1;
            cancel_next = 1'b1;
            wake_next = 1'b0;
          end
          if (is_fatal_nak) begin
            fault_next = 1'b1;
            fault_seq_next = rec_reg[`VTR_REQ_UNA_MSG_SEQ] + {9'd0, nak_count};
            fault_status_next = (syndrome_reg == `VTR_SYN_ACCESS) ? `VTR_ST_REMOTE_ACCESS :
                `VTR_ST_REMOTE_INVALID;
            wake_next = 1'b0;
          end
        end
      end
      E_EXPIRY: begin
        if (expiry_act && exceeded_reg) begin
          fault_next = 1'b1;
          fault_status_next = `VTR_ST_RETRY_EXCEEDED;
        end else if (expiry_act) begin
          if (any_out) begin
            rec_next[`VTR_REQ_HOLES] = rec_reg[`VTR_REQ_HOLES] | {{(MAP_W - 1) {1'b0}}, 1'b1};
            wake_next = 1'b1;
            cause_next = `VTR_WAKE_TIMEOUT;
          end
          rec_next[`VTR_REQ_RETRANSMITTED] = {MAP_W{1'b0}};
          if (rec_reg[`VTR_REQ_RETRY] != 4'hF) begin
            rec_next[`VTR_REQ_RETRY] = rec_reg[`VTR_REQ_RETRY] + 4'd1;
          end
          arm_next = 1'b1;
        end
      end
      E_RDONE: begin
        rec_next[`VTR_REQ_READ_DONE] = read_done_next;
        arm_next = 1'b1;
        cancel_next = !any_out && !reads_out;
      end
      default: begin
        if (rec_reg[`VTR_REQ_RNR_WAIT]) begin
          rec_next[`VTR_REQ_RNR_WAIT] = 1'b0;
          wake_next = 1'b1;
          cause_next = `VTR_WAKE_RNR;
          arm_next = any_out || reads_out;
        end
      end
    endcase
    rec_next[`VTR_REQ_RETIRE_SEQ] = retire_limit;
    if (fault_next) begin
      rec_next[`VTR_REQ_FAULTED] = 1'b1;
    end
  end

  // FINAL REGISTERS
  reg  [ `VTR_REQ_W-1:0] write_reg;
  reg                    wake_reg;
  reg  [`VTR_WAKE_W-1:0] cause_reg;
  reg                    arm_reg;
  reg                    cancel_reg;
  reg                    backoff_reg;
  reg                    fault_reg;
  reg  [      SEQ_W-1:0] fault_seq_reg;
  reg  [  `VTR_ST_W-1:0] fault_status_reg;
  reg                    retire_reg;
  reg  [      SEQ_W-1:0] retire_from_reg;
  reg  [      SEQ_W-1:0] retire_count_reg;
  reg                    ecn_reg;
  reg                    rnr_reg;
  reg                    stale_reg;

  wire [      SEQ_W-1:0] retire_count;
  assign retire_count = retire_limit - retire_seq;

  always @(posedge clk) begin
    if (state_reg == S_FINAL) begin
      write_reg        <= frozen ? rec_reg : rec_next;
      wake_reg         <= live && wake_next;
      cause_reg        <= cause_next;
      arm_reg          <= live && arm_next;
      cancel_reg       <= cancel_next;
      backoff_reg      <= backoff_next;
      fault_reg        <= live && fault_next;
      fault_seq_reg    <= fault_seq_next;
      fault_status_reg <= fault_status_next;
      retire_reg       <= live && (retire_count != {SEQ_W{1'b0}});
      retire_from_reg  <= retire_seq;
      retire_count_reg <= retire_count;
      ecn_reg          <= live && is_ack && ecn_echo_reg;
      rnr_reg          <= live && is_rnr_nak;
      stale_reg        <= live && (kind_reg == E_ACK) && !adv_ok_reg;
    end
  end

  // CONTROL
  wire write_done;
  assign write_done = (state_reg == S_WRITE) && m_ctx_req_ready;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (take_expiry) begin
            state_reg <= S_CFG;
          end else if (take_rdone || take_rnr || take_ack) begin
            state_reg <= S_LOCK;
          end
        end
        S_CFG: begin
          if (m_ctx_req_ready) begin
            state_reg <= S_CFG_WAIT;
          end
        end
        S_CFG_WAIT: begin
          if (s_ctx_rsp_valid) begin
            state_reg <= (s_ctx_rsp_data[`VTR_CFG_STATE] == `VTR_CS_READY) ? S_LOCK : S_IDLE;
          end
        end
        S_LOCK: begin
          if (m_ctx_req_ready) begin
            state_reg <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (s_ctx_rsp_valid) begin
            state_reg <= s_ctx_rsp_mismatch ? S_IDLE : S_CALC;
          end
        end
        S_CALC:  state_reg <= S_FINAL;
        S_FINAL: state_reg <= S_WRITE;
        S_WRITE: begin
          if (m_ctx_req_ready) begin
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  assign m_ctx_req_valid = (state_reg == S_CFG) || (state_reg == S_LOCK) || (state_reg == S_WRITE);
  assign m_ctx_req_op = (state_reg == S_CFG) ? `VTR_CTX_OP_SNAPSHOT :
      (state_reg == S_WRITE) ? `VTR_CTX_OP_WRITEBACK : `VTR_CTX_OP_LOCK;
  assign m_ctx_req_rec = (state_reg == S_CFG) ? `VTR_CTX_REC_CFG : `VTR_CTX_REC_REQ;
  assign m_ctx_req_conn = conn_reg;
  assign m_ctx_req_gen = gen_reg;
  assign m_ctx_req_data = {{(512 - `VTR_REQ_W) {1'b0}}, write_reg};
  assign s_ctx_rsp_ready = (state_reg == S_WAIT) || (state_reg == S_CFG_WAIT);

  assign ack_stale = write_done && stale_reg;

  // STATISTICS
  reg [MAP_W-1:0] marked_reg;
  reg [      6:0] marked_count;

  always @(posedge clk) begin
    if (state_reg == S_FINAL) begin
      marked_reg <= live ? (rec_next[`VTR_REQ_HOLES] & ~holes_shift) : {MAP_W{1'b0}};
    end
  end

  always @* begin
    marked_count = 7'd0;
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin
      marked_count = marked_count + {6'd0, marked_reg[bit_index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stat_nak_rnr        <= 1'b0;
      stat_nak_access     <= 1'b0;
      stat_nak_invalid    <= 1'b0;
      stat_ecn_echo       <= 1'b0;
      stat_timeout        <= 1'b0;
      stat_retry_exceeded <= 1'b0;
      stat_holes_marked   <= 7'd0;
    end else begin
      stat_nak_rnr <= take_ack && s_ack_in_syndrome == `VTR_SYN_RNR;
      stat_nak_access <= take_ack && s_ack_in_syndrome == `VTR_SYN_ACCESS;
      stat_nak_invalid <= take_ack && s_ack_in_syndrome == `VTR_SYN_INVALID;
      stat_ecn_echo <= take_ack && s_ack_in_flags[`VTR_FLAG_ECN_ECHO];
      stat_timeout <= take_expiry;
      stat_retry_exceeded <= write_done && fault_reg && fault_status_reg == `VTR_ST_RETRY_EXCEEDED;
      stat_holes_marked <= write_done ? marked_count : 7'd0;
    end
  end

  // OUTPUT FIFOS
  wire [      31:0] rnr_delay_wide;
  wire [TICK_W-1:0] rnr_deadline;
  assign rnr_delay_wide = {{(32 - `VTR_RTO_W) {1'b0}}, cfg_rnr_delay};
  assign rnr_deadline = tick_now + rnr_delay_wide[TICK_W-1:0] + {{(TICK_W - 1) {1'b0}}, 1'b1};
  assign rnr_push = write_done && rnr_reg;
  assign rnr_push_data = {conn_reg, gen_reg, rnr_deadline};

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_WAKE_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_wake_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && wake_reg),
      .s_ready    (wake_space),
      .s_data     ({conn_reg, cause_reg}),
      .m_valid    (m_wake_valid),
      .m_ready    (m_wake_ready),
      .m_data     ({m_wake_conn, m_wake_cause}),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_ecn_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && ecn_reg),
      .s_ready    (ecn_space),
      .s_data     (conn_reg),
      .m_valid    (m_ecn_valid),
      .m_ready    (m_ecn_ready),
      .m_data     (m_ecn_conn),
      .count      (),
      .almost_full()
  );

  wire arm_event;
  assign arm_event = write_done && arm_reg;

  vtr_fifo #(
      .WIDTH  (CONN_W + 2),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_arm_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (arm_event || (s_restart_valid && s_restart_ready)),
      .s_ready    (arm_space),
      .s_data     (arm_event ? {conn_reg, cancel_reg, backoff_reg} : {s_restart_conn, 2'b00}),
      .m_valid    (m_arm_valid),
      .m_ready    (m_arm_ready),
      .m_data     ({m_arm_conn, m_arm_cancel, m_arm_reset_backoff}),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W + GEN_W + 2 * SEQ_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_retire_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(write_done && retire_reg),
      .s_ready(retire_space),
      .s_data({conn_reg, gen_reg, retire_from_reg, retire_count_reg}),
      .m_valid(m_sdesc_retire_valid),
      .m_ready(m_sdesc_retire_ready),
      .m_data({m_sdesc_retire_conn, m_sdesc_retire_gen, m_sdesc_retire_seq, m_sdesc_retire_count}),
      .count(),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W + GEN_W + SEQ_W + `VTR_ST_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_fault_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && fault_reg),
      .s_ready    (fault_space),
      .s_data     ({conn_reg, gen_reg, fault_seq_reg, fault_status_reg}),
      .m_valid    (m_fault_valid),
      .m_ready    (m_fault_ready),
      .m_data     ({m_fault_conn, m_fault_gen, m_fault_seq, m_fault_status}),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W + GEN_W + `VTR_ST_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_error_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && fault_reg),
      .s_ready    (error_space),
      .s_data     ({conn_reg, gen_reg, fault_status_reg}),
      .m_valid    (m_error_valid),
      .m_ready    (m_error_ready),
      .m_data     ({m_error_conn, m_error_gen, m_error_status}),
      .count      (),
      .almost_full()
  );

endmodule

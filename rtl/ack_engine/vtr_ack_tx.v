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
    input  wire              s_expiry_probe,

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
    output wire                      m_ctx_write_valid,
    input  wire                      m_ctx_write_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_write_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_write_rec,
    output wire [        CONN_W-1:0] m_ctx_write_conn,
    output wire [             511:0] m_ctx_write_data,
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
    output wire                  m_ecn_valid,
    input  wire                  m_ecn_ready,
    output wire [    CONN_W-1:0] m_ecn_conn,
    output wire [`VTR_GEN_W-1:0] m_ecn_gen,

    // the builder's own arm, as the timer takes it
    input wire              builder_arm,
    input wire [CONN_W-1:0] builder_arm_conn,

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
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_seq,    // first message acknowledged
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_count,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_reads,  // READs completed since the last one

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

    // messages an ACK frame acknowledges wholly by SACK
    output wire                     m_rsack_valid,
    input  wire                     m_rsack_ready,
    output wire [       CONN_W-1:0] m_rsack_conn,
    output wire [   `VTR_GEN_W-1:0] m_rsack_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_rsack_seq,
    output wire [`VTR_BITMAP_W-1:0] m_rsack_map,

    // statistics pulses
    output reg        stat_nak_rnr,         // NAK frames taken, by syndrome
    output reg        stat_nak_access,
    output reg        stat_nak_invalid,
    output reg        stat_ecn_echo,        // ACK frames taken with ECN_ECHO
    output reg        stat_timeout,         // expiries taken, probes excluded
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


  // OUTPUT QUEUES
  // Each queue keeps room for every event in flight and the one entering.
  reg  [2:0] slots_used;
  reg        lock_hold_reg;  // a lock offered to the store and not yet taken
  wire       lock_issue;
  localparam [3:0] QUEUE_DEPTH = 4'd4;
  wire [2:0] wake_count;
  wire [2:0] ecn_count;
  wire [2:0] arm_count;
  wire [2:0] retire_count_q;
  wire [2:0] fault_count;
  wire [2:0] error_count;
  wire [2:0] rsack_used;
  wire       rnr_space;
  wire       room_event;
  wire       room_restart;
  wire [3:0] flight;

  assign flight = {1'b0, slots_used};
  assign room_event = ({1'b0, wake_count} + flight < QUEUE_DEPTH) &&
      ({1'b0, ecn_count} + flight < QUEUE_DEPTH) && ({1'b0, arm_count} + flight < QUEUE_DEPTH) &&
      ({1'b0, retire_count_q} + flight < QUEUE_DEPTH) &&
      ({1'b0, fault_count} + flight < QUEUE_DEPTH) &&
      ({1'b0, error_count} + flight < QUEUE_DEPTH) &&
      ({1'b0, rsack_used} + flight < QUEUE_DEPTH);
  assign room_restart = {1'b0, arm_count} + flight + 4'd1 < QUEUE_DEPTH;

  // RNR WAITS
  // The delay is one global value, so waits end in the order they start and
  // one ring ordered by deadline serves every connection.
  localparam RNR_AW = $clog2(RNR_DEPTH);
  localparam [RNR_AW:0] RNR_FULL = RNR_DEPTH[RNR_AW:0];
  wire              rnr_push;
  wire [TICK_W-1:0] rnr_deadline;
  wire              rnr_head_valid;
  wire              rnr_pop;
  wire [CONN_W-1:0] rnr_head_conn;
  wire [ GEN_W-1:0] rnr_head_gen;
  wire [TICK_W-1:0] rnr_head_deadline;
  wire [TICK_W-1:0] rnr_lateness;
  wire              rnr_due;
  wire [  RNR_AW:0] rnr_used;
  wire [ GEN_W-1:0] b_gen;
  wire [CONN_W-1:0] b_conn;

  vtr_ack_rnr #(
      .CONN_W(CONN_W),
      .GEN_W (GEN_W),
      .TICK_W(TICK_W),
      .DEPTH (RNR_DEPTH)
  ) u_rnr (
      .clk       (clk),
      .rst       (rst),
      .s_push    (rnr_push),
      .s_conn    (b_conn),
      .s_gen     (b_gen),
      .s_deadline(rnr_deadline),
      .m_valid   (rnr_head_valid),
      .m_pop     (rnr_pop),
      .m_conn    (rnr_head_conn),
      .m_gen     (rnr_head_gen),
      .m_deadline(rnr_head_deadline),
      .kill      (kill),
      .kill_conn (hold_conn),
      .used_reg  (rnr_used)
  );

  assign rnr_space = {1'b0, rnr_used} + {{(RNR_AW - 2) {1'b0}}, slots_used} < {1'b0, RNR_FULL};
  assign rnr_lateness = tick_now - rnr_head_deadline;
  assign rnr_due = rnr_head_valid && !rnr_lateness[TICK_W-1];

  // EVENT SELECTION
  // Events enter one intake register in the order completed reads, ended
  // RNR waits, timer expiries, ACK frames. Read response restarts go to the
  // timer only while nothing waits to enter, so a restart never lands behind
  // the cancel of the completed read it belongs to.
  localparam SLOTS = 4;  // events from lock to writeback
  localparam [2:0] SLOT_LIMIT = 3'd3;  // below the store's four response credits

  reg                   i_valid_reg;
  reg  [           1:0] i_kind_reg;
  reg  [    CONN_W-1:0] i_conn_reg;
  reg  [     GEN_W-1:0] i_gen_reg;
  reg  [     PSN_W-1:0] i_psn_reg;  // cumulative PSN
  reg  [`VTR_SYN_W-1:0] i_syndrome_reg;
  reg                   i_ecn_echo_reg;
  reg  [     PSN_W-1:0] i_nak_psn_reg;
  reg                   i_sack_ok_reg;
  reg  [     MAP_W-1:0] i_sack_reg;
  reg                   i_exceeded_reg;
  reg                   i_probe_reg;
  reg                   i_void_reg;  // met a command on its connection, acts on nothing
  wire                  void_now;

  // An expiry first reads the configuration for the generation, alone in
  // the pipeline, and enters the intake register only for a READY connection.
  localparam [1:0] X_IDLE = 2'd0;
  localparam [1:0] X_DRAIN = 2'd1;
  localparam [1:0] X_SNAP = 2'd2;
  localparam [1:0] X_WAIT = 2'd3;
  reg     [       1:0] x_state_reg;
  reg     [CONN_W-1:0] x_conn_reg;
  reg                  x_exceeded_reg;
  reg                  x_probe_reg;
  wire                 x_ready;
  wire                 x_snap_done;

  reg     [ SLOTS-1:0] slot_valid_reg;
  wire                 pipe_empty;
  wire                 take_open;
  wire                 take_rdone;
  reg                  rdone_wait_reg;  // a completed read offered and not taken
  wire                 take_rnr;
  wire                 take_expiry;
  wire                 take_ack;
  wire                 arm_push_event;

  integer              slot_count_index;
  always @* begin
    slots_used = 3'd0;
    for (
        slot_count_index = 0; slot_count_index < SLOTS; slot_count_index = slot_count_index + 1
    ) begin
      slots_used = slots_used + {2'd0, slot_valid_reg[slot_count_index]};
    end
  end

  assign pipe_empty = (slot_valid_reg == {SLOTS{1'b0}}) && !i_valid_reg;
  assign s_restart_ready = enable && room_restart && !arm_push_event;
  // Completed reads are still taken under a command, so the receive side's
  // drain, which waits for them, can empty.
  assign take_open = enable && !i_valid_reg && (x_state_reg == X_IDLE) && !s_restart_valid;
  // The completed-read valid comes from the receive drain's head late in the
  // cycle, so it is kept off s_expiry_ready and s_ack_in_ready. A completed
  // read that loses its first cycle to an expiry or ACK frame goes first in
  // the next one.
  assign take_rdone = take_open && s_rdone_valid && !take_expiry && !take_ack;
  assign take_rnr = take_open && !hold && !s_rdone_valid && rnr_due;
  assign take_expiry = take_open && !hold && !rdone_wait_reg && !rnr_due && s_expiry_valid;
  assign take_ack = take_open && !hold && !rdone_wait_reg && !rnr_due && !s_expiry_valid &&
      s_ack_in_valid && rnr_space;

  always @(posedge clk) begin
    if (rst) begin
      rdone_wait_reg <= 1'b0;
    end else begin
      rdone_wait_reg <= s_rdone_valid && !take_rdone;
    end
  end
  assign s_rdone_ready = take_rdone;
  assign rnr_pop = take_rnr;
  assign s_expiry_ready = take_expiry;
  assign s_ack_in_ready = take_ack;
  // An event at the intake holds no lock and may wait for queue room, so a
  // command waits only for the events that hold one.
  assign quiet = (slot_valid_reg == {SLOTS{1'b0}}) && (x_state_reg == X_IDLE) && !lock_hold_reg;

  always @(posedge clk) begin
    if (take_rdone) begin
      i_kind_reg <= E_RDONE;
      i_conn_reg <= s_rdone_conn;
      i_gen_reg  <= s_rdone_gen;
    end else if (take_rnr) begin
      i_kind_reg <= E_RNR_END;
      i_conn_reg <= rnr_head_conn;
      i_gen_reg  <= rnr_head_gen;
    end else if (take_ack) begin
      i_kind_reg     <= E_ACK;
      i_conn_reg     <= s_ack_in_conn;
      i_gen_reg      <= s_ack_in_gen;
      i_psn_reg      <= s_ack_in_psn;
      i_syndrome_reg <= s_ack_in_syndrome;
      i_ecn_echo_reg <= s_ack_in_flags[`VTR_FLAG_ECN_ECHO];
      i_nak_psn_reg  <= s_ack_in_nak_psn;
      // The SACK block is based at the cumulative PSN; any other base is ignored.
      i_sack_ok_reg  <= s_ack_in_sack_base == s_ack_in_psn;
      i_sack_reg     <= s_ack_in_sack_map & ~{{(MAP_W - 1) {1'b0}}, 1'b1};
    end else if (x_snap_done) begin
      i_kind_reg     <= E_EXPIRY;
      i_conn_reg     <= x_conn_reg;
      i_gen_reg      <= s_ctx_rsp_data[`VTR_CFG_GEN];
      i_exceeded_reg <= x_exceeded_reg;
      i_probe_reg    <= x_probe_reg;
    end
  end

  // EXPIRY SNAPSHOT
  assign x_ready = s_ctx_rsp_data[`VTR_CFG_STATE] == `VTR_CS_READY;
  assign x_snap_done = (x_state_reg == X_WAIT) && s_ctx_rsp_valid;

  always @(posedge clk) begin
    if (take_expiry) begin
      x_conn_reg     <= s_expiry_conn;
      x_exceeded_reg <= s_expiry_retry_exceeded;
      x_probe_reg    <= s_expiry_probe;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      x_state_reg <= X_IDLE;
    end else begin
      case (x_state_reg)
        X_IDLE:  if (take_expiry) x_state_reg <= X_DRAIN;
        X_DRAIN: if (pipe_empty && !lock_hold_reg) x_state_reg <= X_SNAP;
        X_SNAP:  if (m_ctx_req_ready) x_state_reg <= X_WAIT;
        default: if (s_ctx_rsp_valid) x_state_reg <= X_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      i_valid_reg <= 1'b0;
    end else if (take_rdone || take_rnr || take_ack || (x_snap_done && x_ready)) begin
      i_valid_reg <= 1'b1;
    end else if (lock_issue) begin
      i_valid_reg <= 1'b0;
    end
  end

  // An event of the connection that is still at the intake when a command
  // clears the connection would otherwise run after the clear and could
  // leave an RNR wait or a timer behind. It still takes its lock, because a
  // lock may already be offered, but writes the record back unchanged.
  assign void_now = kill && i_valid_reg && (i_conn_reg == hold_conn);

  always @(posedge clk) begin
    if (rst) begin
      i_void_reg <= 1'b0;
    end else if (take_rdone || take_rnr || take_ack || x_snap_done) begin
      i_void_reg <= take_rdone && kill && (s_rdone_conn == hold_conn);
    end else if (void_now) begin
      i_void_reg <= 1'b1;
    end
  end

  // LOCK ISSUE
  // A lock waits while an event of the same connection is in flight and is
  // issued in the cycle after that writeback is taken. Every output queue
  // keeps room for each event in flight, so a writeback never waits.
  reg  [    CONN_W-1:0] slot_conn_reg     [0:SLOTS-1];
  reg  [     GEN_W-1:0] slot_gen_reg      [0:SLOTS-1];
  reg  [           1:0] slot_kind_reg     [0:SLOTS-1];
  reg  [     PSN_W-1:0] slot_psn_reg      [0:SLOTS-1];
  reg  [`VTR_SYN_W-1:0] slot_syndrome_reg [0:SLOTS-1];
  reg  [     PSN_W-1:0] slot_nak_psn_reg  [0:SLOTS-1];
  reg  [     MAP_W-1:0] slot_sack_reg     [0:SLOTS-1];
  reg  [     SLOTS-1:0] slot_ecn_echo_reg;
  reg  [     SLOTS-1:0] slot_sack_ok_reg;
  reg  [     SLOTS-1:0] slot_exceeded_reg;
  reg  [     SLOTS-1:0] slot_probe_reg;
  reg  [     SLOTS-1:0] slot_void_reg;
  reg  [           1:0] alloc_ptr_reg;
  reg  [           1:0] rsp_ptr_reg;
  reg  [           1:0] a_slot_reg;
  reg  [           1:0] b_slot_reg;
  reg                   a_valid_reg;
  reg                   b_valid_reg;
  reg                   b_mismatch_reg;
  wire [     SLOTS-1:0] slot_hazard;
  wire                  lock_want;
  wire                  wb_valid;
  wire                  write_done;
  wire                  rsp_take;
  wire                  a_move;
  wire                  b_leave;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_hazard
      assign slot_hazard[slot_index] = slot_valid_reg[slot_index] &&
          slot_conn_reg[slot_index] == i_conn_reg;
    end
  endgenerate

  assign lock_want = i_valid_reg && !hold && !(|slot_hazard) && (slots_used < SLOT_LIMIT) &&
      room_event;

  // The expiry snapshot has the request port alone, otherwise it carries
  // locks. Writebacks go to the writeback port, so a lock held at the
  // request port never delays the writeback of an earlier one.
  assign m_ctx_req_valid = (x_state_reg == X_SNAP) || lock_hold_reg || lock_want;
  assign lock_issue = (x_state_reg != X_SNAP) && m_ctx_req_valid && m_ctx_req_ready;
  assign write_done = wb_valid && m_ctx_write_ready;

  always @(posedge clk) begin
    if (rst) begin
      lock_hold_reg <= 1'b0;
    end else begin
      lock_hold_reg <= (x_state_reg != X_SNAP) && m_ctx_req_valid && !m_ctx_req_ready;
    end
  end

  always @(posedge clk) begin
    if (lock_issue) begin
      slot_conn_reg[alloc_ptr_reg]     <= i_conn_reg;
      slot_gen_reg[alloc_ptr_reg]      <= i_gen_reg;
      slot_kind_reg[alloc_ptr_reg]     <= i_kind_reg;
      slot_psn_reg[alloc_ptr_reg]      <= i_psn_reg;
      slot_syndrome_reg[alloc_ptr_reg] <= i_syndrome_reg;
      slot_nak_psn_reg[alloc_ptr_reg]  <= i_nak_psn_reg;
      slot_sack_reg[alloc_ptr_reg]     <= i_sack_reg;
      slot_ecn_echo_reg[alloc_ptr_reg] <= i_ecn_echo_reg;
      slot_sack_ok_reg[alloc_ptr_reg]  <= i_sack_ok_reg;
      slot_exceeded_reg[alloc_ptr_reg] <= i_exceeded_reg;
      slot_probe_reg[alloc_ptr_reg]    <= i_probe_reg;
      slot_void_reg[alloc_ptr_reg]     <= i_void_reg || void_now;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      alloc_ptr_reg  <= 2'd0;
      rsp_ptr_reg    <= 2'd0;
      a_valid_reg    <= 1'b0;
      b_valid_reg    <= 1'b0;
    end else begin
      if (b_leave) begin
        slot_valid_reg[b_slot_reg] <= 1'b0;
      end
      if (lock_issue) begin
        slot_valid_reg[alloc_ptr_reg] <= 1'b1;
        alloc_ptr_reg <= alloc_ptr_reg + 2'd1;
      end
      if (rsp_take) begin
        rsp_ptr_reg <= rsp_ptr_reg + 2'd1;
      end
      if (rsp_take) begin
        a_valid_reg <= 1'b1;
      end else if (a_move) begin
        a_valid_reg <= 1'b0;
      end
      if (a_move) begin
        b_valid_reg <= 1'b1;
      end else if (b_leave) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  // event fields at each stage
  wire [           1:0] r_kind;
  wire [     PSN_W-1:0] r_psn;
  wire [     PSN_W-1:0] r_nak_psn;
  wire                  r_sack_ok;
  wire [     MAP_W-1:0] r_sack;
  wire [           1:0] a_kind;
  wire [     PSN_W-1:0] a_psn;
  wire [`VTR_SYN_W-1:0] a_syndrome;
  wire                  a_ecn_echo;
  wire                  a_exceeded;
  wire                  a_probe;
  wire                  a_void;

  assign r_kind = slot_kind_reg[rsp_ptr_reg];
  assign r_psn = slot_psn_reg[rsp_ptr_reg];
  assign r_nak_psn = slot_nak_psn_reg[rsp_ptr_reg];
  assign r_sack_ok = slot_sack_ok_reg[rsp_ptr_reg];
  assign r_sack = slot_sack_reg[rsp_ptr_reg];
  assign a_kind = slot_kind_reg[a_slot_reg];
  assign a_psn = slot_psn_reg[a_slot_reg];
  assign a_syndrome = slot_syndrome_reg[a_slot_reg];
  assign a_ecn_echo = slot_ecn_echo_reg[a_slot_reg];
  assign a_exceeded = slot_exceeded_reg[a_slot_reg];
  assign a_probe = slot_probe_reg[a_slot_reg];
  assign a_void = slot_void_reg[a_slot_reg];
  assign b_conn = slot_conn_reg[b_slot_reg];
  assign b_gen = slot_gen_reg[b_slot_reg];

  // STAGE 1, AT THE LOCK RESPONSE
  wire    [`VTR_REQ_W-1:0] rec_in;
  wire    [     PSN_W-1:0] una_in;
  wire    [     PSN_W-1:0] out_full;
  wire    [     PSN_W-1:0] adv_full;
  wire    [     PSN_W-1:0] high_full;
  wire    [     PSN_W-1:0] nak_full;
  wire    [     PSN_W-1:0] rnr_full;
  wire    [     PSN_W-1:0] tail_full;
  wire                     tail_high_ok;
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
  integer                  bit_index;

  assign rec_in = s_ctx_rsp_data[`VTR_REQ_W-1:0];
  assign una_in = rec_in[`VTR_REQ_UNA_PSN];
  assign out_full = rec_in[`VTR_REQ_NEXT_PSN] - una_in;
  assign adv_full = r_psn - una_in;
  assign adv_ok = (r_kind == E_ACK) && (adv_full <= out_full);
  assign out_in = out_full[6:0];
  assign adv_in = adv_ok ? adv_full[6:0] : 7'd0;
  assign out_new_in = out_in - adv_in;
  assign live_new_in = out_new_in[6] ? {MAP_W{1'b1}} : ~({MAP_W{1'b1}} << out_new_in[5:0]);
  assign sack_live = (adv_ok && r_sack_ok) ? (r_sack & live_new_in) : {MAP_W{1'b0}};

  always @* begin
    sack_top = 7'd0;
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin
      if (sack_live[bit_index]) begin
        sack_top = bit_index[6:0];
      end
    end
  end

  // The stored highest SACK counts only while its valid bit is set, that is
  // while a SACK of the current window named it and una has not passed it.
  // Its value alone can lie in [una, next) again after a pass of the PSN space.
  assign high_full = rec_in[`VTR_REQ_HIGH_SACK] - r_psn;
  assign old_high_ok = adv_ok && rec_in[`VTR_REQ_HIGH_VALID] &&
      (high_full < {{(PSN_W - 7) {1'b0}}, out_new_in});
  assign old_high_rel = high_full[6:0];
  assign have_high = (|sack_live) || old_high_ok;
  assign high_rel = (!old_high_ok || ((|sack_live) && sack_top > old_high_rel)) ?
      sack_top : old_high_rel;
  // An expiry marks everything above the highest SACK, which no SACK can
  // mark, or everything when no SACK lies in [una, next).
  assign tail_full = rec_in[`VTR_REQ_HIGH_SACK] - una_in;
  assign tail_high_ok = rec_in[`VTR_REQ_HIGH_VALID] && (tail_full < out_full);
  assign nak_full = r_nak_psn - una_in;
  assign rnr_full = r_nak_psn - r_psn;
  assign rsp_take = (x_state_reg != X_WAIT) && s_ctx_rsp_valid && (!a_valid_reg || a_move);
  assign s_ctx_rsp_ready = (x_state_reg == X_WAIT) || !a_valid_reg || a_move;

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
  reg [     MAP_W-1:0] tail_mask_reg;  // positions an expiry marks
  reg                  tail_high_reg;  // a SACK named a PSN in (una, next)
  reg                  have_high_reg;
  reg [           6:0] high_rel_reg;
  reg                  mismatch_reg;

  always @(posedge clk) begin
    if (rsp_take) begin
      a_slot_reg <= rsp_ptr_reg;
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
      tail_mask_reg <= live_new_in & (tail_high_ok ?
          ({MAP_W{1'b1}} << ({1'b0, tail_full[5:0]} + 7'd1)) : {MAP_W{1'b1}});
      tail_high_reg <= tail_high_ok && (tail_full != {PSN_W{1'b0}});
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
  wire             read_completed;
  wire             is_ack;
  wire             is_rnr_nak;
  wire             is_fatal_nak;
  wire             live;
  wire             frozen;
  wire             expiry_act;
  wire             probe_act;
  wire [MAP_W-1:0] probe_marks;
  wire             any_out;

  assign is_ack = (a_kind == E_ACK) && adv_ok_reg;
  assign holes_shift = rec_reg[`VTR_REQ_HOLES] >> adv_reg;
  assign rtx_shift = rec_reg[`VTR_REQ_RETRANSMITTED] >> adv_reg;
  assign eligible = ~sack_live_reg & ~rtx_shift & live_new_reg & allow_reg;
  assign rnr_marks = rnr_mask_reg & live_new_reg & ~sack_live_reg;
  assign una_seq_next = (out_new_reg == 7'd0) ?
      rec_reg[`VTR_REQ_TX_MSG_SEQ] - {{(SEQ_W - 1) {1'b0}}, rec_reg[`VTR_REQ_CUR_VALID]} :
      rec_reg[`VTR_REQ_UNA_MSG_SEQ] + {9'd0, pass_count};
  assign retire_seq = rec_reg[`VTR_REQ_RETIRE_SEQ];
  assign read_completed = a_kind == E_RDONE;
  assign read_done_next = rec_reg[`VTR_REQ_READ_DONE] + {{(SEQ_W - 1) {1'b0}}, read_completed};
  assign reads_out = rec_reg[`VTR_REQ_READ_SEQ] != read_done_next;
  // The acknowledged limit follows una whether or not a READ waits. The
  // work-queue fetch holds a READ, and every later message, until a
  // request has brought it credit for that READ's response.
  assign retire_limit = is_ack ? una_seq_next : rec_reg[`VTR_REQ_UNA_MSG_SEQ];
  assign is_rnr_nak = is_ack && (a_syndrome == `VTR_SYN_RNR) && !rec_reg[`VTR_REQ_RNR_WAIT];
  assign is_fatal_nak = is_ack && (a_syndrome != `VTR_SYN_OK) && (a_syndrome != `VTR_SYN_RNR);
  // A connection that this side moved to error is frozen: later events write
  // its record back unchanged and act on nothing, so no hole is resent, no
  // message retires and no second fault is raised. A voided event is treated
  // the same way.
  assign frozen = rec_reg[`VTR_REQ_FAULTED] || a_void;
  assign live = !mismatch_reg && !frozen;
  assign any_out = out_reg != 7'd0;
  assign expiry_act = (a_kind == E_EXPIRY) && !a_probe && !rec_reg[`VTR_REQ_RNR_WAIT] &&
      (any_out || reads_out);
  // A probe marks next - 1, the top bit of the tail mask, unless a SACK
  // named it, which leaves the tail mask empty. It also marks una when a
  // SACK named a PSN above it, because the SACK rule never marks the two
  // PSNs just below the highest SACK and the last packets may have arrived.
  assign probe_act = (a_kind == E_EXPIRY) && a_probe && !rec_reg[`VTR_REQ_RNR_WAIT] && any_out;
  assign probe_marks = ((tail_mask_reg & ~(live_new_reg >> 1)) |
      {{(MAP_W - 1) {1'b0}}, tail_high_reg}) & ~rec_reg[`VTR_REQ_HOLES] &
      ~rec_reg[`VTR_REQ_RETRANSMITTED];

  reg [ `VTR_REQ_W-1:0] rec_next;
  reg                   wake_next;
  reg [`VTR_WAKE_W-1:0] cause_next;
  reg                   arm_next;
  reg                   cancel_next;
  reg                   backoff_next;
  reg                   yield_next;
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
    yield_next = 1'b0;
    fault_next = 1'b0;
    fault_seq_next = rec_reg[`VTR_REQ_UNA_MSG_SEQ];
    fault_status_next = `VTR_ST_REMOTE_ACCESS;

    case (a_kind)
      E_ACK: begin
        if (adv_ok_reg) begin
          rec_next[`VTR_REQ_UNA_PSN] = a_psn;
          rec_next[`VTR_REQ_MSG_START] = rec_reg[`VTR_REQ_MSG_START] >> adv_reg;
          rec_next[`VTR_REQ_HOLES] = (holes_shift & ~sack_live_reg) | eligible;
          rec_next[`VTR_REQ_RETRANSMITTED] = rtx_shift;
          rec_next[`VTR_REQ_UNA_MSG_SEQ] = una_seq_next;
          if (have_high_reg) begin
            rec_next[`VTR_REQ_HIGH_SACK] = a_psn + {{(PSN_W - 7) {1'b0}}, high_rel_reg};
          end
          rec_next[`VTR_REQ_HIGH_VALID] = have_high_reg;
          if (adv_reg != 7'd0) begin
            rec_next[`VTR_REQ_RETRY] = 4'd0;
            arm_next = 1'b1;
            cancel_next = (out_new_reg == 7'd0) && !reads_out;
            backoff_next = 1'b1;
            yield_next = 1'b1;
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
            yield_next = 1'b0;
            wake_next = 1'b0;
          end
          if (is_fatal_nak) begin
            fault_next = 1'b1;
            fault_seq_next = rec_reg[`VTR_REQ_UNA_MSG_SEQ] + {9'd0, nak_count};
            fault_status_next = (a_syndrome == `VTR_SYN_ACCESS) ? `VTR_ST_REMOTE_ACCESS :
                `VTR_ST_REMOTE_INVALID;
            wake_next = 1'b0;
          end
        end
      end
      E_EXPIRY: begin
        if (a_probe) begin
          if (probe_act && (|probe_marks)) begin
            rec_next[`VTR_REQ_HOLES] = rec_reg[`VTR_REQ_HOLES] | probe_marks;
            wake_next = 1'b1;
            cause_next = `VTR_WAKE_HOLE;
          end
        end else if (expiry_act && a_exceeded) begin
          fault_next = 1'b1;
          fault_status_next = `VTR_ST_RETRY_EXCEEDED;
        end else if (expiry_act) begin
          if (any_out) begin
            rec_next[`VTR_REQ_HOLES] = rec_reg[`VTR_REQ_HOLES] | tail_mask_reg |
                {{(MAP_W - 1) {1'b0}}, 1'b1};
            wake_next = 1'b1;
            cause_next = `VTR_WAKE_TIMEOUT;
          end
          rec_next[`VTR_REQ_RETRANSMITTED] = {MAP_W{1'b0}};
          if (rec_reg[`VTR_REQ_RETRY] != 4'hF) begin
            rec_next[`VTR_REQ_RETRY] = rec_reg[`VTR_REQ_RETRY] + 4'd1;
          end
          arm_next = 1'b1;
        end else if (!rec_reg[`VTR_REQ_RNR_WAIT]) begin
          // A builder arm that reached the timer after the cancel of its own
          // ACK leaves a timer with nothing outstanding. Its expiry is undone
          // by a cancel with reset-backoff, so the RTO and the retry count
          // the timer raised return to their programmed values.
          arm_next = 1'b1;
          cancel_next = 1'b1;
          backoff_next = 1'b1;
        end
      end
      E_RDONE: begin
        rec_next[`VTR_REQ_READ_DONE] = read_done_next;
        rec_next[`VTR_REQ_RETRY] = 4'd0;
        arm_next = 1'b1;
        cancel_next = !any_out && !reads_out;
        backoff_next = 1'b1;
        yield_next = 1'b1;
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
  reg                    yield_reg;
  reg                    fault_reg;
  reg  [      SEQ_W-1:0] fault_seq_reg;
  reg  [  `VTR_ST_W-1:0] fault_status_reg;
  reg                    retire_reg;
  reg  [      SEQ_W-1:0] retire_from_reg;
  reg  [      SEQ_W-1:0] retire_count_reg;
  reg                    retire_read_reg;
  reg                    ecn_reg;
  reg                    rnr_reg;
  reg                    rsack_reg;
  reg  [      SEQ_W-1:0] rsack_seq_reg;
  reg  [      MAP_W-1:0] rsack_starts_reg;
  reg  [      MAP_W-1:0] rsack_live_reg;
  reg  [      MAP_W-1:0] rsack_sacked_reg;
  reg                    rsack_open_reg;

  wire [      SEQ_W-1:0] retire_count;
  assign retire_count = retire_limit - retire_seq;

  always @(posedge clk) begin
    if (a_move) begin
      b_slot_reg       <= a_slot_reg;
      b_mismatch_reg   <= mismatch_reg;
      write_reg        <= frozen ? rec_reg : rec_next;
      wake_reg         <= live && wake_next;
      cause_reg        <= cause_next;
      arm_reg          <= live && arm_next;
      cancel_reg       <= cancel_next;
      backoff_reg      <= backoff_next;
      yield_reg        <= yield_next;
      fault_reg        <= live && fault_next;
      fault_seq_reg    <= fault_seq_next;
      fault_status_reg <= fault_status_next;
      retire_reg       <= live && ((retire_count != {SEQ_W{1'b0}}) || read_completed);
      retire_from_reg  <= retire_seq;
      retire_count_reg <= retire_count;
      retire_read_reg  <= read_completed;
      ecn_reg          <= live && is_ack && a_ecn_echo;
      rnr_reg          <= live && is_rnr_nak;
      rsack_reg        <= live && is_ack && (|sack_live_reg);
      rsack_seq_reg    <= una_seq_next;
      rsack_starts_reg <= rec_reg[`VTR_REQ_MSG_START] >> adv_reg;
      rsack_live_reg   <= live_new_reg;
      rsack_sacked_reg <= sack_live_reg;
      rsack_open_reg   <= rec_reg[`VTR_REQ_CUR_VALID];
    end
  end

  // WRITEBACK
  // An event whose lock met a stale generation holds no lock and leaves
  // stage B with no writeback and no effect.
  assign a_move = a_valid_reg && (!b_valid_reg || b_leave);
  assign wb_valid = b_valid_reg && !b_mismatch_reg;
  assign b_leave = b_valid_reg && (b_mismatch_reg || write_done);

  assign m_ctx_req_op = (x_state_reg == X_SNAP) ? `VTR_CTX_OP_SNAPSHOT : `VTR_CTX_OP_LOCK;
  assign m_ctx_req_rec = (x_state_reg == X_SNAP) ? `VTR_CTX_REC_CFG : `VTR_CTX_REC_REQ;
  assign m_ctx_req_conn = (x_state_reg == X_SNAP) ? x_conn_reg : i_conn_reg;
  assign m_ctx_req_gen = i_gen_reg;
  assign m_ctx_req_data = 512'd0;

  assign m_ctx_write_valid = wb_valid;
  assign m_ctx_write_op = `VTR_CTX_OP_WRITEBACK;
  assign m_ctx_write_rec = `VTR_CTX_REC_REQ;
  assign m_ctx_write_conn = b_conn;
  assign m_ctx_write_data = {{(512 - `VTR_REQ_W) {1'b0}}, write_reg};

  // STATISTICS
  reg [MAP_W-1:0] marked_reg;
  reg [      6:0] marked_count;

  always @(posedge clk) begin
    if (a_move) begin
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
      stat_timeout <= take_expiry && !s_expiry_probe;
      stat_retry_exceeded <= write_done && fault_reg && fault_status_reg == `VTR_ST_RETRY_EXCEEDED;
      stat_holes_marked <= write_done ? marked_count : 7'd0;
    end
  end

  // OUTPUT FIFOS
  wire [31:0] rnr_delay_wide;
  assign rnr_delay_wide = {{(32 - `VTR_RTO_W) {1'b0}}, cfg_rnr_delay};
  assign rnr_deadline = tick_now + rnr_delay_wide[TICK_W-1:0] + {{(TICK_W - 1) {1'b0}}, 1'b1};
  assign rnr_push = write_done && rnr_reg;

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_WAKE_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_wake_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && wake_reg),
      .s_ready    (),
      .s_data     ({b_conn, cause_reg}),
      .m_valid    (m_wake_valid),
      .m_ready    (m_wake_ready),
      .m_data     ({m_wake_conn, m_wake_cause}),
      .count      (wake_count),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W + GEN_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_ecn_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && ecn_reg),
      .s_ready    (),
      .s_data     ({b_conn, b_gen}),
      .m_valid    (m_ecn_valid),
      .m_ready    (m_ecn_ready),
      .m_data     ({m_ecn_conn, m_ecn_gen}),
      .count      (ecn_count),
      .almost_full()
  );

  wire arm_event;
  assign arm_event = write_done && arm_reg;
  assign arm_push_event = arm_event;

  // A cancel can wait here while the builder arms the same connection for
  // a new packet, so the queue turns such a cancel into a restart.
  vtr_ack_arm #(
      .CONN_W(CONN_W),
      .DEPTH (4)
  ) u_arm (
      .clk            (clk),
      .rst            (rst),
      .s_push         (arm_event || (s_restart_valid && s_restart_ready)),
      .s_conn         (arm_event ? b_conn : s_restart_conn),
      .s_cancel       (arm_event && cancel_reg),
      .s_reset_backoff(arm_event && backoff_reg),
      .s_yield        (arm_event && cancel_reg && yield_reg),
      .builder_arm    (builder_arm),
      .builder_conn   (builder_arm_conn),
      .m_valid        (m_arm_valid),
      .m_ready        (m_arm_ready),
      .m_conn         (m_arm_conn),
      .m_cancel       (m_arm_cancel),
      .m_reset_backoff(m_arm_reset_backoff),
      .count_reg      (arm_count)
  );

  wire retire_read_out;

  vtr_fifo #(
      .WIDTH  (CONN_W + GEN_W + 2 * SEQ_W + 1),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_retire_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(write_done && retire_reg),
      .s_ready(),
      .s_data({b_conn, b_gen, retire_from_reg, retire_count_reg, retire_read_reg}),
      .m_valid(m_sdesc_retire_valid),
      .m_ready(m_sdesc_retire_ready),
      .m_data({
        m_sdesc_retire_conn,
        m_sdesc_retire_gen,
        m_sdesc_retire_seq,
        m_sdesc_retire_count,
        retire_read_out
      }),
      .count(retire_count_q),
      .almost_full()
  );

  vtr_ack_rsack #(
      .CONN_W(CONN_W),
      .GEN_W (GEN_W),
      .SEQ_W (SEQ_W),
      .MAP_W (MAP_W),
      .DEPTH (4)
  ) u_rsack (
      .clk     (clk),
      .rst     (rst),
      .s_push  (write_done && rsack_reg),
      .s_conn  (b_conn),
      .s_gen   (b_gen),
      .s_seq   (rsack_seq_reg),
      .s_starts(rsack_starts_reg),
      .s_live  (rsack_live_reg),
      .s_sacked(rsack_sacked_reg),
      .s_open  (rsack_open_reg),
      .m_valid (m_rsack_valid),
      .m_ready (m_rsack_ready),
      .m_conn  (m_rsack_conn),
      .m_gen   (m_rsack_gen),
      .m_seq   (m_rsack_seq),
      .m_map   (m_rsack_map),
      .used    (rsack_used)
  );

  // One request carries at most one completed READ.
  assign m_sdesc_retire_reads = {{(SEQ_W - 1) {1'b0}}, retire_read_out};

  vtr_fifo #(
      .WIDTH  (CONN_W + GEN_W + SEQ_W + `VTR_ST_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_fault_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && fault_reg),
      .s_ready    (),
      .s_data     ({b_conn, b_gen, fault_seq_reg, fault_status_reg}),
      .m_valid    (m_fault_valid),
      .m_ready    (m_fault_ready),
      .m_data     ({m_fault_conn, m_fault_gen, m_fault_seq, m_fault_status}),
      .count      (fault_count),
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
      .s_ready    (),
      .s_data     ({b_conn, b_gen, fault_status_reg}),
      .m_valid    (m_error_valid),
      .m_ready    (m_error_ready),
      .m_data     ({m_error_conn, m_error_gen, m_error_status}),
      .count      (error_count),
      .almost_full()
  );

endmodule

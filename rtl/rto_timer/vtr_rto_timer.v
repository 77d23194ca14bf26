// Retransmission timers for every connection on a two-level wheel.
`include "vtr_defs.vh"

module vtr_rto_timer #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter NEAR_SLOTS = `VTR_NEAR_SLOTS,  // power of two, far slots are half as long
    parameter FAR_SLOTS = `VTR_FAR_SLOTS,  // power of two
    parameter TICK_CYCLES = `VTR_TICK_CYCLES,
    parameter RTO_MIN = `VTR_RTO_MIN_TICKS,
    parameter RTO_MAX = `VTR_RTO_MAX_TICKS,  // below (FAR_SLOTS - 2) * NEAR_SLOTS / 2
    parameter PROBE_SHIFT = `VTR_PROBE_SHIFT,  // probe after RTO >> PROBE_SHIFT, 0 for none
    parameter RETRY_W = 4,
    parameter CONN_W = $clog2(CONN_COUNT),  // derived
    parameter TICK_W = $clog2(NEAR_SLOTS) + $clog2(FAR_SLOTS)  // derived
) (
    input wire clk,
    input wire rst,

    input  wire              s_arm_valid,
    output wire              s_arm_ready,
    input  wire [CONN_W-1:0] s_arm_conn,
    input  wire              s_arm_cancel,
    input  wire              s_arm_reset_backoff,

    input  wire                  s_setup_valid,
    output wire                  s_setup_ready,
    input  wire [    CONN_W-1:0] s_setup_conn,
    input  wire                  s_setup_destroy,
    input  wire                  s_setup_modify,   // new RTO, arming kept
    input  wire [`VTR_RTO_W-1:0] s_setup_rto,

    input  wire                  s_query_valid,
    output wire                  s_query_ready,
    input  wire [    CONN_W-1:0] s_query_conn,
    output wire                  m_query_valid,    // one pulse, no ready
    output wire [`VTR_RTO_W-1:0] m_query_rto,

    input wire [RETRY_W-1:0] retry_limit,

    output wire                        m_expiry_valid,
    input  wire                        m_expiry_ready,
    output wire [          CONN_W-1:0] m_expiry_conn,
    output wire [`VTR_ARM_COUNT_W-1:0] m_expiry_count,
    output wire                        m_expiry_retry_exceeded,
    output wire [          TICK_W-1:0] m_expiry_deadline,
    output wire                        m_expiry_probe,

    output wire              init_done,
    output wire [TICK_W-1:0] tick_now,
    output wire              fire_valid,
    output wire [TICK_W-1:0] fire_tick
);

  // GEOMETRY
  localparam NEAR_W = $clog2(NEAR_SLOTS);
  localparam FAR_W = $clog2(FAR_SLOTS);
  localparam SLOT_COUNT = NEAR_SLOTS + FAR_SLOTS;
  localparam SLOT_W = $clog2(SLOT_COUNT);
  localparam FAR_LO = NEAR_W - 1;  // far slot index is deadline[TICK_W-2:FAR_LO]
  localparam LINK_W = CONN_W + 1;  // valid bit above the index
  localparam RTO_W = `VTR_RTO_W;
  localparam COUNT_W = `VTR_ARM_COUNT_W;
  localparam RETRY_COUNT_W = RETRY_W + 1;
  localparam CYCLE_W = (TICK_CYCLES > 1) ? $clog2(TICK_CYCLES) : 1;
  localparam SWEEP_COUNT = (SLOT_COUNT > CONN_COUNT) ? SLOT_COUNT : CONN_COUNT;
  localparam SWEEP_W = $clog2(SWEEP_COUNT + 1);

  // Entry states
  localparam [1:0] STATE_FREE = 2'd0;  // not created
  localparam [1:0] STATE_IDLE = 2'd1;
  localparam [1:0] STATE_NEAR = 2'd2;  // near slot, or expiry queue once its tick is spliced
  localparam [1:0] STATE_FAR = 2'd3;

  // Entry record fields
  localparam RETRY_LO = 0;
  localparam RTO_INIT_LO = RETRY_LO + RETRY_COUNT_W;
  localparam RTO_LO = RTO_INIT_LO + RTO_W;
  localparam COUNT_LO = RTO_LO + RTO_W;
  localparam DEADLINE_LO = COUNT_LO + COUNT_W;
  localparam STATE_LO = DEADLINE_LO + TICK_W;
  localparam PROBE_LO = STATE_LO + 2;  // the next firing of this arming is its probe
  localparam INFO_W = PROBE_LO + 1;

  // Engine states
  localparam [2:0] ENG_INIT = 3'd0;
  localparam [2:0] ENG_IDLE = 3'd1;
  localparam [2:0] ENG_UNLINK = 3'd2;
  localparam [2:0] ENG_PLACE = 3'd3;
  localparam [2:0] ENG_LINK = 3'd4;
  localparam [2:0] ENG_SPLICE = 3'd5;
  localparam [2:0] ENG_CASCADE = 3'd6;
  localparam [2:0] ENG_STREAM = 3'd7;  // expiry queue popped one entry a cycle

  // Entry operations
  localparam [2:0] OP_ARM = 3'd0;
  localparam [2:0] OP_CANCEL = 3'd1;
  localparam [2:0] OP_CREATE = 3'd2;
  localparam [2:0] OP_DESTROY = 3'd3;
  localparam [2:0] OP_CASCADE = 3'd5;
  localparam [2:0] OP_QUERY = 3'd6;
  localparam [2:0] OP_MODIFY = 3'd7;

  // Dispatch classes below the splice. Commands go first, but after three in a
  // row that waited on background work, one cascade step or pop goes next.
  localparam [1:0] CLASS_CMD = 2'd0;
  localparam [1:0] CLASS_CASCADE = 2'd1;
  localparam [1:0] CLASS_POP = 2'd2;
  localparam [1:0] STREAK_LIMIT = 2'd3;

  localparam [LINK_W-1:0] LINK_NULL = {LINK_W{1'b0}};
  localparam [CYCLE_W-1:0] LAST_CYCLE = TICK_CYCLES - 1;
  localparam [RTO_W-1:0] RTO_MIN_VALUE = RTO_MIN;
  localparam [RTO_W-1:0] RTO_MAX_VALUE = RTO_MAX;
  localparam [RTO_W:0] RTO_MAX_WIDE = RTO_MAX;
  localparam [SLOT_W-1:0] NEAR_BASE = NEAR_SLOTS;
  localparam [FAR_W-1:0] FAR_ONE = 1;
  localparam [SWEEP_W-1:0] SWEEP_LAST = SWEEP_COUNT - 1;

  // ENTRY AND SLOT RAMS
  reg               next_we;
  reg  [CONN_W-1:0] next_waddr;
  reg  [LINK_W-1:0] next_wdata;
  reg               next_re;
  reg  [CONN_W-1:0] next_raddr;
  wire [LINK_W-1:0] next_rdata;
  wire [CONN_W-1:0] next_index_rdata;
  reg               next_cut_we;  // clears one valid bit beside the write
  reg  [CONN_W-1:0] next_cut_waddr;

  reg               prev_we;
  reg  [CONN_W-1:0] prev_waddr;
  reg  [LINK_W-1:0] prev_wdata;
  reg               prev_re;
  reg  [CONN_W-1:0] prev_raddr;
  wire [LINK_W-1:0] prev_rdata;

  reg               info_we;
  reg  [CONN_W-1:0] info_waddr;
  reg  [INFO_W-1:0] info_wdata;
  reg               info_re;
  reg  [CONN_W-1:0] info_raddr;
  wire [INFO_W-1:0] info_rdata;

  reg               head_we;
  reg  [SLOT_W-1:0] head_waddr;
  reg  [LINK_W-1:0] head_wdata;
  reg               head_re;
  reg  [SLOT_W-1:0] head_raddr;
  wire [LINK_W-1:0] head_rdata;

  reg               tail_we;
  reg  [SLOT_W-1:0] tail_waddr;
  reg  [LINK_W-1:0] tail_wdata;
  reg               tail_re;
  reg  [SLOT_W-1:0] tail_raddr;
  wire [LINK_W-1:0] tail_rdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(CONN_W)
  ) u_next_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata[CONN_W-1:0]),
      .re   (next_re),
      .raddr(next_raddr),
      .rdata(next_index_rdata)
  );

  // The valid bits of the next links sit in flops with a second write port.
  // A probe linked again by the pop stream ends its new list, which clears
  // its own bit in the cycle that the old tail's link to it is written.
  reg [CONN_COUNT-1:0] next_live_reg;
  reg                  next_live_rdata_reg;

  assign next_rdata = {next_live_rdata_reg, next_index_rdata};

  always @(posedge clk) begin
    if (rst) begin
      next_live_reg       <= {CONN_COUNT{1'b0}};
      next_live_rdata_reg <= 1'b0;
    end else begin
      if (next_cut_we) begin
        next_live_reg[next_cut_waddr] <= 1'b0;
      end
      if (next_we) begin
        next_live_reg[next_waddr] <= next_wdata[CONN_W];
      end
      if (next_re) begin
        next_live_rdata_reg <= next_live_reg[next_raddr];
      end
    end
  end

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(LINK_W)
  ) u_prev_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (prev_we),
      .waddr(prev_waddr),
      .wdata(prev_wdata),
      .re   (prev_re),
      .raddr(prev_raddr),
      .rdata(prev_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (info_we),
      .waddr(info_waddr),
      .wdata(info_wdata),
      .re   (info_re),
      .raddr(info_raddr),
      .rdata(info_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(LINK_W)
  ) u_head_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (head_we),
      .waddr(head_waddr),
      .wdata(head_wdata),
      .re   (head_re),
      .raddr(head_raddr),
      .rdata(head_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(LINK_W)
  ) u_tail_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (tail_we),
      .waddr(tail_waddr),
      .wdata(tail_wdata),
      .re   (tail_re),
      .raddr(tail_raddr),
      .rdata(tail_rdata)
  );

  // STATE
  reg  [              2:0] engine_reg;
  reg  [              2:0] engine_next;
  reg  [      SWEEP_W-1:0] sweep_reg;
  reg  [      SWEEP_W-1:0] sweep_next;
  reg                      init_done_reg;
  reg                      init_done_next;

  reg  [      CYCLE_W-1:0] cycle_reg;
  reg  [       TICK_W-1:0] now_reg;
  reg  [       TICK_W-1:0] now_plus_one_reg;
  reg  [       TICK_W-1:0] spliced_tick_reg;
  reg  [       TICK_W-1:0] spliced_tick_next;
  reg                      splice_pending_reg;
  reg                      splice_pending_next;
  reg                      cascade_pending_reg;
  reg                      cascade_pending_next;
  reg  [        FAR_W-1:0] cascade_slot_reg;
  wire                     tick_step;
  wire [       TICK_W-1:0] now_step;
  wire                     period_step;

  reg  [       LINK_W-1:0] expiry_head_reg;
  reg  [       LINK_W-1:0] expiry_head_next;
  reg  [       LINK_W-1:0] expiry_tail_reg;
  reg  [       LINK_W-1:0] expiry_tail_next;

  reg  [              2:0] op_reg;
  reg  [              2:0] op_next;
  reg  [       CONN_W-1:0] entry_reg;
  reg  [       CONN_W-1:0] entry_next;
  reg                      reset_backoff_reg;
  reg                      reset_backoff_next;
  reg  [        RTO_W-1:0] setup_rto_reg;
  reg  [        RTO_W-1:0] setup_rto_next;
  reg  [       INFO_W-1:0] placed_info_reg;
  reg  [       INFO_W-1:0] placed_info_next;
  reg  [       SLOT_W-1:0] slot_reg;
  reg  [       SLOT_W-1:0] slot_next;
  reg  [              1:0] streak_reg;
  reg  [              1:0] streak_next;
  reg                      pop_turn_reg;
  reg                      pop_turn_next;
  reg                      setup_turn_reg;
  reg                      setup_turn_next;

  // Pop stream
  wire                     pop_start;
  wire                     pop_active;
  wire                     pop_room;
  wire                     pop_done;
  wire                     pop_head_update;
  wire                     pop_tail_clear;
  reg  [       INFO_W-1:0] popped_info;
  wire                     popped_exceeded;
  wire                     pop_info_re;
  wire [       CONN_W-1:0] pop_info_raddr;
  wire                     pop_info_we;
  wire [       CONN_W-1:0] pop_info_waddr;
  wire [       INFO_W-1:0] pop_info_wdata;
  wire                     pop_next_re;
  wire [       CONN_W-1:0] pop_next_raddr;
  wire                     pop_next_we;
  wire [       CONN_W-1:0] pop_next_waddr;
  wire [       LINK_W-1:0] pop_next_wdata;
  wire                     pop_next_cut_we;
  wire [       CONN_W-1:0] pop_next_cut_waddr;
  wire                     pop_head_we;
  wire [       SLOT_W-1:0] pop_head_waddr;
  wire [       LINK_W-1:0] pop_head_wdata;
  wire                     pop_tail_re;
  wire [       SLOT_W-1:0] pop_tail_raddr;
  wire                     pop_tail_we;
  wire [       SLOT_W-1:0] pop_tail_waddr;
  wire [       LINK_W-1:0] pop_tail_wdata;
  wire                     pop_prev_we;
  wire [       CONN_W-1:0] pop_prev_waddr;
  wire [       LINK_W-1:0] pop_prev_wdata;

  reg                      fire_valid_reg;
  reg                      fire_valid_next;

  reg                      query_valid_reg;
  reg                      query_valid_next;
  reg  [        RTO_W-1:0] query_rto_reg;
  reg  [        RTO_W-1:0] query_rto_next;

  // Dispatch
  reg                      want_cmd;
  reg                      want_cascade;
  reg                      want_pop;
  reg  [              1:0] grant_class;
  reg                      grant_any;
  reg                      take_arm;
  reg                      take_setup;
  reg                      take_query;

  // Entry fields read in the unlink step
  wire [              1:0] entry_state;
  wire [       TICK_W-1:0] entry_deadline;
  wire [      COUNT_W-1:0] entry_count;
  wire [        RTO_W-1:0] entry_rto;
  wire [        RTO_W-1:0] entry_rto_init;
  wire [RETRY_COUNT_W-1:0] entry_retry;
  wire [       TICK_W-1:0] entry_age;
  wire                     entry_linked;
  wire                     entry_queued;
  wire                     entry_moves;
  wire                     entry_first;
  wire [       LINK_W-1:0] entry_prev;
  wire [       SLOT_W-1:0] entry_slot;
  wire [        RTO_W-1:0] armed_rto;
  wire [       TICK_W-1:0] armed_deadline;
  wire [          RTO_W:0] doubled_rto;
  wire [        RTO_W-1:0] backoff_rto;
  wire [RETRY_COUNT_W-1:0] bumped_retry;

  // Tail-loss probe
  wire                     entry_probe;
  wire [        RTO_W-1:0] armed_probe;
  wire                     armed_probed;
  wire [        RTO_W-1:0] armed_wait;
  wire [        RTO_W-1:0] rest_wait;
  wire [       TICK_W-1:0] rest_deadline;
  wire [       TICK_W-1:0] rest_lead;
  wire [       TICK_W-1:0] resumed_deadline;

  // Placement of the new deadline
  wire [       TICK_W-2:0] placed_deadline;
  wire [        FAR_W-1:0] placed_far;
  wire [        FAR_W-1:0] far_distance;
  wire                     placed_near;
  wire [       SLOT_W-1:0] placed_slot;

  assign tick_step = init_done_reg && (cycle_reg == LAST_CYCLE);
  assign now_step = now_reg + 1'b1;
  assign period_step = (now_step[FAR_LO-1:0] == {FAR_LO{1'b0}});

  assign entry_state = info_rdata[STATE_LO+:2];
  assign entry_deadline = info_rdata[DEADLINE_LO+:TICK_W];
  assign entry_count = info_rdata[COUNT_LO+:COUNT_W];
  assign entry_rto = info_rdata[RTO_LO+:RTO_W];
  assign entry_rto_init = info_rdata[RTO_INIT_LO+:RTO_W];
  assign entry_retry = info_rdata[RETRY_LO+:RETRY_COUNT_W];
  assign entry_probe = info_rdata[PROBE_LO];

  // A near entry whose tick has been spliced sits on the expiry queue.
  assign entry_age = spliced_tick_reg - entry_deadline;
  assign entry_linked = (entry_state == STATE_NEAR) || (entry_state == STATE_FAR);
  assign entry_moves = (op_reg != OP_QUERY) && (op_reg != OP_MODIFY);
  assign entry_queued = (entry_state == STATE_NEAR) && !entry_age[TICK_W-1];

  // The pop stream leaves the prev link of a new queue head pointing at the
  // entry popped before it, so the queue head is told by the head register.
  assign entry_first = entry_queued && (expiry_head_reg == {1'b1, entry_reg});
  assign entry_prev = entry_first ? LINK_NULL : prev_rdata;
  assign entry_slot = (entry_state == STATE_FAR) ?
      (NEAR_BASE + {{(SLOT_W - FAR_W) {1'b0}}, entry_deadline[TICK_W-2:FAR_LO]}) : {{(SLOT_W - NEAR_W) {1'b0}}, entry_deadline[NEAR_W-1:0]};

  assign armed_rto = reset_backoff_reg ? entry_rto_init : entry_rto;

  // An arming at a zero retry count fires first at its probe timeout, then
  // goes on to the rest of its RTO. A probe popped so late that the RTO
  // deadline has passed resumes two ticks on, the nearest slot not yet spliced.
  assign armed_probe = (PROBE_SHIFT == 0) ? {RTO_W{1'b0}} : (armed_rto >> PROBE_SHIFT);
  assign armed_probed = (reset_backoff_reg || (entry_retry == {RETRY_COUNT_W{1'b0}})) &&
      (armed_probe != {RTO_W{1'b0}});
  assign armed_wait = armed_probed ? armed_probe : armed_rto;
  assign armed_deadline = now_plus_one_reg + armed_wait;
  assign rest_wait = entry_rto - ((PROBE_SHIFT == 0) ? {RTO_W{1'b0}} : (entry_rto >> PROBE_SHIFT));
  assign rest_deadline = entry_deadline + rest_wait;
  assign rest_lead = rest_deadline - now_plus_one_reg;
  assign resumed_deadline = (rest_lead[TICK_W-1] || (rest_lead == {TICK_W{1'b0}})) ?
      now_plus_one_reg + 1'b1 : rest_deadline;
  assign doubled_rto = {entry_rto, 1'b0};
  assign backoff_rto = (doubled_rto > RTO_MAX_WIDE) ? RTO_MAX_VALUE : doubled_rto[RTO_W-1:0];
  assign bumped_retry = (&entry_retry) ? entry_retry : entry_retry + 1'b1;

  assign placed_deadline = placed_info_reg[DEADLINE_LO+:TICK_W-1];
  assign placed_far = placed_deadline[TICK_W-2:FAR_LO];
  assign far_distance = placed_far - now_reg[TICK_W-2:FAR_LO];
  assign placed_near = (op_reg == OP_CASCADE) || (far_distance <= FAR_ONE);
  assign placed_slot = placed_near ?
      {{(SLOT_W - NEAR_W) {1'b0}}, placed_deadline[NEAR_W-1:0]} : (NEAR_BASE + {{(SLOT_W - FAR_W) {1'b0}}, placed_far});

  // POP STREAM
  // The RTO, retry count and exceeded flag change when the expiry enters the
  // output queue, so a command taken while it waits there already sees them.
  // A probe keeps its RTO and retry count and goes on to the rest of its RTO.
  always @* begin
    popped_info = info_rdata;
    if (entry_probe) begin
      popped_info[DEADLINE_LO+:TICK_W] = resumed_deadline;
      popped_info[PROBE_LO]            = 1'b0;
    end else begin
      popped_info[STATE_LO+:2]             = STATE_IDLE;
      popped_info[RTO_LO+:RTO_W]           = backoff_rto;
      popped_info[RETRY_LO+:RETRY_COUNT_W] = bumped_retry;
    end
  end

  assign popped_exceeded = !entry_probe && (bumped_retry > {1'b0, retry_limit});
  assign pop_start = (engine_reg == ENG_IDLE) && !splice_pending_reg && grant_any &&
      (grant_class == CLASS_POP);
  assign pop_active = (engine_reg == ENG_STREAM);

  vtr_rto_pop #(
      .CONN_COUNT(CONN_COUNT),
      .NEAR_SLOTS(NEAR_SLOTS),
      .FAR_SLOTS (FAR_SLOTS),
      .INFO_W    (INFO_W),
      .STATE_LO  (STATE_LO),
      .STATE_NEAR(STATE_NEAR),
      .STATE_FAR (STATE_FAR)
  ) u_pop (
      .clk                    (clk),
      .rst                    (rst),
      .start                  (pop_start),
      .active                 (pop_active),
      .head                   (expiry_head_reg),
      .splice_pending         (splice_pending_reg),
      .yield_request          (want_cmd || cascade_pending_reg),
      .now_far                (now_reg[TICK_W-2:FAR_LO]),
      .room                   (pop_room),
      .done                   (pop_done),
      .s_record               (popped_info),
      .s_probe                (entry_probe),
      .s_deadline             (resumed_deadline[TICK_W-2:0]),
      .s_count                (entry_count),
      .s_exceeded             (popped_exceeded),
      .s_fired                (entry_deadline),
      .next_rdata             (next_rdata),
      .tail_rdata             (tail_rdata),
      .head_update            (pop_head_update),
      .tail_clear             (pop_tail_clear),
      .info_re                (pop_info_re),
      .info_raddr             (pop_info_raddr),
      .info_we                (pop_info_we),
      .info_waddr             (pop_info_waddr),
      .info_wdata             (pop_info_wdata),
      .next_re                (pop_next_re),
      .next_raddr             (pop_next_raddr),
      .next_we                (pop_next_we),
      .next_waddr             (pop_next_waddr),
      .next_wdata             (pop_next_wdata),
      .next_cut_we            (pop_next_cut_we),
      .next_cut_waddr         (pop_next_cut_waddr),
      .head_we                (pop_head_we),
      .head_waddr             (pop_head_waddr),
      .head_wdata             (pop_head_wdata),
      .tail_re                (pop_tail_re),
      .tail_raddr             (pop_tail_raddr),
      .tail_we                (pop_tail_we),
      .tail_waddr             (pop_tail_waddr),
      .tail_wdata             (pop_tail_wdata),
      .prev_we                (pop_prev_we),
      .prev_waddr             (pop_prev_waddr),
      .prev_wdata             (pop_prev_wdata),
      .m_expiry_valid         (m_expiry_valid),
      .m_expiry_ready         (m_expiry_ready),
      .m_expiry_conn          (m_expiry_conn),
      .m_expiry_count         (m_expiry_count),
      .m_expiry_retry_exceeded(m_expiry_retry_exceeded),
      .m_expiry_deadline      (m_expiry_deadline),
      .m_expiry_probe         (m_expiry_probe)
  );

  assign s_arm_ready = take_arm;
  assign s_setup_ready = take_setup;
  assign s_query_ready = take_query;
  assign m_query_valid = query_valid_reg;
  assign m_query_rto = query_rto_reg;
  assign init_done = init_done_reg;
  assign tick_now = now_reg;
  assign fire_valid = fire_valid_reg;
  assign fire_tick = spliced_tick_reg;

  // DISPATCH
  always @* begin
    want_cmd = s_arm_valid || s_setup_valid || s_query_valid;
    want_cascade = cascade_pending_reg;
    want_pop = expiry_head_reg[CONN_W] && pop_room;
    grant_class = CLASS_CMD;
    grant_any = want_cmd || want_cascade || want_pop;
    if (want_cmd && ((streak_reg != STREAK_LIMIT) || !(want_cascade || want_pop))) begin
      grant_class = CLASS_CMD;
    end else if (want_cascade && (!want_pop || !pop_turn_reg)) begin
      grant_class = CLASS_CASCADE;
    end else if (want_pop) begin
      grant_class = CLASS_POP;
    end else begin
      grant_class = CLASS_CMD;
    end

    take_arm   = 1'b0;
    take_setup = 1'b0;
    take_query = 1'b0;
    if ((engine_reg == ENG_IDLE) && !splice_pending_reg && grant_any && (grant_class == CLASS_CMD)) begin
      if (s_setup_valid && (setup_turn_reg || !s_arm_valid)) begin
        take_setup = 1'b1;
      end else if (s_query_valid && (setup_turn_reg || !s_arm_valid)) begin
        take_query = 1'b1;
      end else begin
        take_arm = 1'b1;
      end
    end
  end

  // ENGINE
  always @* begin
    engine_next          = engine_reg;
    sweep_next           = sweep_reg;
    init_done_next       = init_done_reg;
    spliced_tick_next    = spliced_tick_reg;
    splice_pending_next  = splice_pending_reg;
    cascade_pending_next = cascade_pending_reg;
    expiry_head_next     = expiry_head_reg;
    expiry_tail_next     = expiry_tail_reg;
    op_next              = op_reg;
    entry_next           = entry_reg;
    reset_backoff_next   = reset_backoff_reg;
    setup_rto_next       = setup_rto_reg;
    placed_info_next     = placed_info_reg;
    slot_next            = slot_reg;
    streak_next          = streak_reg;
    pop_turn_next        = pop_turn_reg;
    setup_turn_next      = setup_turn_reg;
    fire_valid_next      = 1'b0;
    query_valid_next     = 1'b0;
    query_rto_next       = query_rto_reg;

    next_we              = 1'b0;
    next_waddr           = entry_reg;
    next_wdata           = LINK_NULL;
    next_re              = 1'b0;
    next_raddr           = entry_reg;
    next_cut_we          = 1'b0;
    next_cut_waddr       = entry_reg;
    prev_we              = 1'b0;
    prev_waddr           = entry_reg;
    prev_wdata           = LINK_NULL;
    prev_re              = 1'b0;
    prev_raddr           = entry_reg;
    info_we              = 1'b0;
    info_waddr           = entry_reg;
    info_wdata           = placed_info_reg;
    info_re              = 1'b0;
    info_raddr           = entry_reg;
    head_we              = 1'b0;
    head_waddr           = slot_reg;
    head_wdata           = LINK_NULL;
    head_re              = 1'b0;
    head_raddr           = slot_reg;
    tail_we              = 1'b0;
    tail_waddr           = slot_reg;
    tail_wdata           = LINK_NULL;
    tail_re              = 1'b0;
    tail_raddr           = slot_reg;

    case (engine_reg)

      // Clear every slot list and mark every entry free
      ENG_INIT: begin
        head_we    = (sweep_reg < SLOT_COUNT);
        head_waddr = sweep_reg[SLOT_W-1:0];
        tail_we    = (sweep_reg < SLOT_COUNT);
        tail_waddr = sweep_reg[SLOT_W-1:0];
        info_we    = (sweep_reg < CONN_COUNT);
        info_waddr = sweep_reg[CONN_W-1:0];
        info_wdata = {INFO_W{1'b0}};
        sweep_next = sweep_reg + 1'b1;
        if (sweep_reg == SWEEP_LAST) begin
          engine_next    = ENG_IDLE;
          init_done_next = 1'b1;
        end
      end

      ENG_IDLE: begin
        if (splice_pending_reg) begin
          slot_next   = {{(SLOT_W - NEAR_W) {1'b0}}, now_reg[NEAR_W-1:0]};
          head_re     = 1'b1;
          head_raddr  = {{(SLOT_W - NEAR_W) {1'b0}}, now_reg[NEAR_W-1:0]};
          tail_re     = 1'b1;
          tail_raddr  = {{(SLOT_W - NEAR_W) {1'b0}}, now_reg[NEAR_W-1:0]};
          engine_next = ENG_SPLICE;
        end else if (grant_any) begin
          if (grant_class == CLASS_CMD) begin
            streak_next = (want_cascade || want_pop) ? streak_reg + 1'b1 : 2'd0;
          end else begin
            streak_next   = 2'd0;
            pop_turn_next = (grant_class == CLASS_CASCADE);
          end
          case (grant_class)
            CLASS_CASCADE: begin
              slot_next   = NEAR_BASE + {{(SLOT_W - FAR_W) {1'b0}}, cascade_slot_reg};
              head_re     = 1'b1;
              head_raddr  = NEAR_BASE + {{(SLOT_W - FAR_W) {1'b0}}, cascade_slot_reg};
              engine_next = ENG_CASCADE;
            end
            CLASS_POP: begin
              entry_next  = expiry_head_reg[CONN_W-1:0];
              engine_next = ENG_STREAM;
            end
            default: begin
              setup_turn_next = !(take_setup || take_query);
              if (take_setup) begin
                if (s_setup_destroy) begin
                  op_next = OP_DESTROY;
                end else if (s_setup_modify) begin
                  op_next = OP_MODIFY;
                end else begin
                  op_next = OP_CREATE;
                end
                entry_next = s_setup_conn;
              end else if (take_query) begin
                op_next    = OP_QUERY;
                entry_next = s_query_conn;
              end else begin
                op_next    = s_arm_cancel ? OP_CANCEL : OP_ARM;
                entry_next = s_arm_conn;
              end
              reset_backoff_next = s_arm_reset_backoff;
              if (s_setup_rto < RTO_MIN_VALUE) begin
                setup_rto_next = RTO_MIN_VALUE;
              end else if (s_setup_rto > RTO_MAX_VALUE) begin
                setup_rto_next = RTO_MAX_VALUE;
              end else begin
                setup_rto_next = s_setup_rto;
              end
              engine_next = ENG_UNLINK;
            end
          endcase
          if (grant_class != CLASS_CASCADE) begin
            info_re    = 1'b1;
            info_raddr = entry_next;
            next_re    = 1'b1;
            next_raddr = entry_next;
            prev_re    = 1'b1;
            prev_raddr = entry_next;
          end
        end
      end

      // Far slot head, moved to the near wheel one entry at a time
      ENG_CASCADE: begin
        if (head_rdata[CONN_W]) begin
          op_next     = OP_CASCADE;
          entry_next  = head_rdata[CONN_W-1:0];
          info_re     = 1'b1;
          info_raddr  = head_rdata[CONN_W-1:0];
          next_re     = 1'b1;
          next_raddr  = head_rdata[CONN_W-1:0];
          prev_re     = 1'b1;
          prev_raddr  = head_rdata[CONN_W-1:0];
          engine_next = ENG_UNLINK;
        end else begin
          cascade_pending_next = 1'b0;
          engine_next          = ENG_IDLE;
        end
      end

      ENG_UNLINK: begin
        // Unlink
        if (entry_linked && entry_moves) begin
          if (entry_prev[CONN_W]) begin
            next_we    = 1'b1;
            next_waddr = entry_prev[CONN_W-1:0];
            next_wdata = next_rdata;
          end else if (entry_queued) begin
            expiry_head_next = next_rdata;
          end else begin
            head_we    = 1'b1;
            head_waddr = entry_slot;
            head_wdata = next_rdata;
          end
          if (next_rdata[CONN_W]) begin
            prev_we    = 1'b1;
            prev_waddr = next_rdata[CONN_W-1:0];
            prev_wdata = entry_prev;
          end else if (entry_queued) begin
            expiry_tail_next = entry_prev;
          end else begin
            tail_we    = 1'b1;
            tail_waddr = entry_slot;
            tail_wdata = entry_prev;
          end
        end

        // New entry record
        placed_info_next = info_rdata;
        engine_next      = ENG_IDLE;
        case (op_reg)
          OP_ARM: begin
            if (entry_state != STATE_FREE) begin
              placed_info_next[DEADLINE_LO+:TICK_W] = armed_deadline;
              placed_info_next[PROBE_LO] = armed_probed;
              placed_info_next[COUNT_LO+:COUNT_W] = entry_count + 1'b1;
              placed_info_next[RTO_LO+:RTO_W] = armed_rto;
              if (reset_backoff_reg) begin
                placed_info_next[RETRY_LO+:RETRY_COUNT_W] = {RETRY_COUNT_W{1'b0}};
              end
              engine_next = ENG_PLACE;
            end
          end
          OP_CASCADE: begin
            engine_next = ENG_PLACE;
          end
          OP_CANCEL: begin
            if (entry_state != STATE_FREE) begin
              placed_info_next[STATE_LO+:2] = STATE_IDLE;
              placed_info_next[PROBE_LO] = 1'b0;
              if (reset_backoff_reg) begin
                placed_info_next[RTO_LO+:RTO_W] = entry_rto_init;
                placed_info_next[RETRY_LO+:RETRY_COUNT_W] = {RETRY_COUNT_W{1'b0}};
              end
            end
            info_we    = 1'b1;
            info_wdata = placed_info_next;
          end
          OP_QUERY: begin
            query_valid_next = 1'b1;
            query_rto_next   = entry_rto;
          end

          // The deadline and the links stay, so a running arming still fires
          // at its old deadline and the new RTO applies from the next arming.
          OP_MODIFY: begin
            if (entry_state != STATE_FREE) begin
              placed_info_next[RTO_LO+:RTO_W]      = setup_rto_reg;
              placed_info_next[RTO_INIT_LO+:RTO_W] = setup_rto_reg;
            end
            info_we    = 1'b1;
            info_wdata = placed_info_next;
          end
          OP_DESTROY: begin
            placed_info_next[STATE_LO+:2] = STATE_FREE;
            placed_info_next[PROBE_LO] = 1'b0;
            info_we    = 1'b1;
            info_wdata = placed_info_next;
          end
          default: begin
            placed_info_next = {INFO_W{1'b0}};
            placed_info_next[STATE_LO+:2] = STATE_IDLE;
            placed_info_next[RTO_LO+:RTO_W] = setup_rto_reg;
            placed_info_next[RTO_INIT_LO+:RTO_W] = setup_rto_reg;
            info_we    = 1'b1;
            info_wdata = placed_info_next;
          end
        endcase
      end

      // Choose the slot and read its tail
      ENG_PLACE: begin
        slot_next                     = placed_slot;
        tail_re                       = 1'b1;
        tail_raddr                    = placed_slot;
        next_we                       = 1'b1;
        next_waddr                    = entry_reg;
        next_wdata                    = LINK_NULL;
        info_we                       = 1'b1;
        info_wdata                    = placed_info_reg;
        info_wdata[STATE_LO+:2]       = placed_near ? STATE_NEAR : STATE_FAR;
        placed_info_next[STATE_LO+:2] = placed_near ? STATE_NEAR : STATE_FAR;
        engine_next                   = ENG_LINK;
      end

      // Append at the slot tail
      ENG_LINK: begin
        if (tail_rdata[CONN_W]) begin
          next_we    = 1'b1;
          next_waddr = tail_rdata[CONN_W-1:0];
          next_wdata = {1'b1, entry_reg};
        end else begin
          head_we    = 1'b1;
          head_waddr = slot_reg;
          head_wdata = {1'b1, entry_reg};
        end
        tail_we     = 1'b1;
        tail_waddr  = slot_reg;
        tail_wdata  = {1'b1, entry_reg};
        prev_we     = 1'b1;
        prev_waddr  = entry_reg;
        prev_wdata  = tail_rdata;
        engine_next = ENG_IDLE;
      end

      // The pop stream has every RAM port until it drains
      ENG_STREAM: begin
        info_re        = pop_info_re;
        info_raddr     = pop_info_raddr;
        info_we        = pop_info_we;
        info_waddr     = pop_info_waddr;
        info_wdata     = pop_info_wdata;
        next_re        = pop_next_re;
        next_raddr     = pop_next_raddr;
        next_we        = pop_next_we;
        next_waddr     = pop_next_waddr;
        next_wdata     = pop_next_wdata;
        next_cut_we    = pop_next_cut_we;
        next_cut_waddr = pop_next_cut_waddr;
        head_we        = pop_head_we;
        head_waddr     = pop_head_waddr;
        head_wdata     = pop_head_wdata;
        tail_re        = pop_tail_re;
        tail_raddr     = pop_tail_raddr;
        tail_we        = pop_tail_we;
        tail_waddr     = pop_tail_waddr;
        tail_wdata     = pop_tail_wdata;
        prev_we        = pop_prev_we;
        prev_waddr     = pop_prev_waddr;
        prev_wdata     = pop_prev_wdata;
        if (pop_head_update) begin
          expiry_head_next = next_rdata;
        end
        if (pop_tail_clear) begin
          expiry_tail_next = LINK_NULL;
        end
        if (pop_done) begin
          engine_next = ENG_IDLE;
        end
      end

      // The splice of the current near slot onto the expiry queue is the firing
      ENG_SPLICE: begin
        if (head_rdata[CONN_W]) begin
          if (expiry_tail_reg[CONN_W]) begin
            next_we    = 1'b1;
            next_waddr = expiry_tail_reg[CONN_W-1:0];
            next_wdata = head_rdata;
          end else begin
            expiry_head_next = head_rdata;
          end
          prev_we          = 1'b1;
          prev_waddr       = head_rdata[CONN_W-1:0];
          prev_wdata       = expiry_tail_reg;
          expiry_tail_next = tail_rdata;
          head_we          = 1'b1;
          tail_we          = 1'b1;
        end
        spliced_tick_next   = now_reg;
        splice_pending_next = 1'b0;
        fire_valid_next     = 1'b1;
        engine_next         = ENG_IDLE;
      end

      default: begin
        engine_next = ENG_INIT;
      end
    endcase

    // Nothing is written while in reset, because the engine state is not yet
    // known there.
    if (rst) begin
      next_we = 1'b0;
      next_cut_we = 1'b0;
      prev_we = 1'b0;
      info_we = 1'b0;
      head_we = 1'b0;
      tail_we = 1'b0;
    end

    // Each tick opens one near slot, and each far period starts the cascade
    // of the far slot after it.
    if (tick_step) begin
      splice_pending_next = 1'b1;
      if (period_step) begin
        cascade_pending_next = 1'b1;
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      engine_reg          <= ENG_INIT;
      sweep_reg           <= {SWEEP_W{1'b0}};
      init_done_reg       <= 1'b0;
      cycle_reg           <= {CYCLE_W{1'b0}};
      now_reg             <= {TICK_W{1'b0}};
      now_plus_one_reg    <= {{(TICK_W - 1) {1'b0}}, 1'b1};
      spliced_tick_reg    <= {TICK_W{1'b0}};
      splice_pending_reg  <= 1'b0;
      cascade_pending_reg <= 1'b0;
      cascade_slot_reg    <= {FAR_W{1'b0}};
      expiry_head_reg     <= LINK_NULL;
      expiry_tail_reg     <= LINK_NULL;
      op_reg              <= OP_ARM;
      entry_reg           <= {CONN_W{1'b0}};
      reset_backoff_reg   <= 1'b0;
      setup_rto_reg       <= RTO_MIN_VALUE;
      placed_info_reg     <= {INFO_W{1'b0}};
      slot_reg            <= {SLOT_W{1'b0}};
      streak_reg          <= 2'd0;
      pop_turn_reg        <= 1'b0;
      setup_turn_reg      <= 1'b0;
      fire_valid_reg      <= 1'b0;
      query_valid_reg     <= 1'b0;
      query_rto_reg       <= {RTO_W{1'b0}};
    end else begin
      engine_reg          <= engine_next;
      sweep_reg           <= sweep_next;
      init_done_reg       <= init_done_next;
      spliced_tick_reg    <= spliced_tick_next;
      splice_pending_reg  <= splice_pending_next;
      cascade_pending_reg <= cascade_pending_next;
      expiry_head_reg     <= expiry_head_next;
      expiry_tail_reg     <= expiry_tail_next;
      op_reg              <= op_next;
      entry_reg           <= entry_next;
      reset_backoff_reg   <= reset_backoff_next;
      setup_rto_reg       <= setup_rto_next;
      placed_info_reg     <= placed_info_next;
      slot_reg            <= slot_next;
      streak_reg          <= streak_next;
      pop_turn_reg        <= pop_turn_next;
      setup_turn_reg      <= setup_turn_next;
      fire_valid_reg      <= fire_valid_next;
      query_valid_reg     <= query_valid_next;
      query_rto_reg       <= query_rto_next;

      // Tick counter
      if (init_done_reg) begin
        cycle_reg <= tick_step ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1;
      end
      if (tick_step) begin
        now_reg          <= now_step;
        now_plus_one_reg <= now_step + 1'b1;
        if (period_step) begin
          cascade_slot_reg <= now_step[TICK_W-2:FAR_LO] + 1'b1;
        end
      end
    end
  end

endmodule

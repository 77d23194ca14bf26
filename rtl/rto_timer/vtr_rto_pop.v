// Pop pipeline of the timer's expiry queue, one expiry a cycle.
`include "vtr_defs.vh"

module vtr_rto_pop #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter NEAR_SLOTS = `VTR_NEAR_SLOTS,
    parameter FAR_SLOTS = `VTR_FAR_SLOTS,
    parameter INFO_W = 73,  // entry record
    parameter STATE_LO = 70,  // state field of the entry record
    parameter [1:0] STATE_NEAR = 2'd2,
    parameter [1:0] STATE_FAR = 2'd3,
    parameter CONN_W = $clog2(CONN_COUNT),  // derived
    parameter FAR_W = $clog2(FAR_SLOTS),  // derived
    parameter TICK_W = $clog2(NEAR_SLOTS) + FAR_W,  // derived
    parameter SLOT_W = $clog2(NEAR_SLOTS + FAR_SLOTS)  // derived
) (
    input wire clk,
    input wire rst,

    input  wire              start,          // pop turn, the queue head is read in this cycle
    input  wire              active,         // the engine has handed its RAM ports over
    input  wire [  CONN_W:0] head,           // queue head, valid bit above the index
    input  wire              splice_pending,
    input  wire              yield_request,  // a command or a cascade step waits
    input  wire [ FAR_W-1:0] now_far,        // far slot of the current tick
    output wire              room,           // the output queue can take a pop
    output wire              done,           // the engine may take its RAM ports back next cycle

    // Fields of the entry in stage 1, from its record
    input wire [      INFO_W-1:0] s_record,    // record to write back
    input wire                    s_probe,     // the record goes on to the rest of its RTO
    input wire [      TICK_W-2:0] s_deadline,  // slot bits of the record's deadline
    input wire [`VTR_ARM_COUNT_W-1:0] s_count,
    input wire                    s_exceeded,
    input wire [      TICK_W-1:0] s_fired,     // deadline that fired

    input  wire [CONN_W:0] next_rdata,
    input  wire [CONN_W:0] tail_rdata,
    output wire            head_update,  // the queue head takes next_rdata
    output wire            tail_clear,   // the queue is left empty

    output reg              info_re,
    output reg [CONN_W-1:0] info_raddr,
    output reg              info_we,
    output reg [CONN_W-1:0] info_waddr,
    output reg [INFO_W-1:0] info_wdata,
    output reg              next_re,
    output reg [CONN_W-1:0] next_raddr,
    output reg              next_we,
    output reg [CONN_W-1:0] next_waddr,
    output reg [  CONN_W:0] next_wdata,
    output reg              next_cut_we,
    output reg [CONN_W-1:0] next_cut_waddr,
    output reg              head_we,
    output reg [SLOT_W-1:0] head_waddr,
    output reg [  CONN_W:0] head_wdata,
    output reg              tail_re,
    output reg [SLOT_W-1:0] tail_raddr,
    output reg              tail_we,
    output reg [SLOT_W-1:0] tail_waddr,
    output reg [  CONN_W:0] tail_wdata,
    output reg              prev_we,
    output reg [CONN_W-1:0] prev_waddr,
    output reg [  CONN_W:0] prev_wdata,

    output wire                        m_expiry_valid,
    input  wire                        m_expiry_ready,
    output wire [          CONN_W-1:0] m_expiry_conn,
    output wire [`VTR_ARM_COUNT_W-1:0] m_expiry_count,
    output wire                        m_expiry_retry_exceeded,
    output wire [          TICK_W-1:0] m_expiry_deadline,
    output wire                        m_expiry_probe
);

  // GEOMETRY
  localparam NEAR_W = $clog2(NEAR_SLOTS);
  localparam FAR_LO = NEAR_W - 1;
  localparam COUNT_W = `VTR_ARM_COUNT_W;
  localparam [SLOT_W-1:0] NEAR_BASE = NEAR_SLOTS;
  localparam [FAR_W-1:0] FAR_ONE = 1;

  // Output queue. A pop is issued only while the queue has room for it and
  // for the pop in stage 1, so no stage ever waits.
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = CONN_W + COUNT_W + 1 + TICK_W + 1;
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH;

  // The stream gives the engine back after this many pops when a command or
  // a cascade step waits.
  localparam STREAM_BURST = 16;
  localparam BURST_W = $clog2(STREAM_BURST + 1);
  localparam [BURST_W-1:0] BURST_LAST = STREAM_BURST;

  // STAGES
  reg                stream_open_reg;
  reg  [BURST_W-1:0] burst_reg;
  reg                p1_valid_reg;  // record and next link of the entry read
  reg  [ CONN_W-1:0] p1_entry_reg;
  reg                p2_valid_reg;  // record written, probe slot tail read
  reg  [ CONN_W-1:0] p2_entry_reg;
  reg                p2_probe_reg;
  reg  [ INFO_W-1:0] p2_info_reg;
  reg  [ TICK_W-2:0] p2_deadline_reg;
  reg                p3_valid_reg;  // probe linked at the tail of its slot
  reg  [ CONN_W-1:0] p3_entry_reg;
  reg  [ SLOT_W-1:0] p3_slot_reg;
  reg                tail_fwd_valid_reg;  // tail written by stage 3 in the last cycle
  reg  [ SLOT_W-1:0] tail_fwd_slot_reg;
  reg  [ CONN_W-1:0] tail_fwd_entry_reg;

  wire [   CONN_W:0] candidate;
  wire               issue;
  wire [ TICK_W-2:0] placed_deadline;
  wire [  FAR_W-1:0] placed_far;
  wire [  FAR_W-1:0] far_distance;
  wire               placed_near;
  wire [ SLOT_W-1:0] placed_slot;
  wire [   CONN_W:0] old_tail;

  wire               out_push;
  wire [  OUT_W-1:0] out_push_data;
  wire [  OUT_W-1:0] out_data;
  wire [OUT_COUNT_W-1:0] out_count;

  // ISSUE
  // Stage 1 reads the successor of its own entry, which is the next pop.
  assign room = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, p1_valid_reg} + 1'b1) <= OUT_LIMIT;
  assign candidate = p1_valid_reg ? next_rdata : head;
  assign issue = active && stream_open_reg && candidate[CONN_W] && room && !splice_pending &&
      !((burst_reg == BURST_LAST) && yield_request);
  assign done = active && !issue && !p1_valid_reg && !p2_valid_reg;
  assign head_update = p1_valid_reg;
  assign tail_clear = p1_valid_reg && !next_rdata[CONN_W];

  // PLACEMENT OF A PROBE
  assign placed_deadline = p2_deadline_reg;
  assign placed_far = placed_deadline[TICK_W-2:FAR_LO];
  assign far_distance = placed_far - now_far;
  assign placed_near = (far_distance <= FAR_ONE);
  assign placed_slot = placed_near ?
      {{(SLOT_W - NEAR_W) {1'b0}}, placed_deadline[NEAR_W-1:0]} : (NEAR_BASE + {{(SLOT_W - FAR_W) {1'b0}}, placed_far});

  // The tail read of stage 2 cannot see the tail written by stage 3 in the
  // same cycle, so that write is forwarded.
  assign old_tail = (tail_fwd_valid_reg && (tail_fwd_slot_reg == p3_slot_reg)) ?
      {1'b1, tail_fwd_entry_reg} : tail_rdata;

  // RAM REQUESTS
  always @* begin
    info_re        = issue;
    info_raddr     = candidate[CONN_W-1:0];
    next_re        = issue;
    next_raddr     = candidate[CONN_W-1:0];

    // Stage 2 writes the record, and a probe's state names its new wheel
    info_we        = p2_valid_reg;
    info_waddr     = p2_entry_reg;
    info_wdata     = p2_info_reg;
    tail_re        = p2_valid_reg && p2_probe_reg;
    tail_raddr     = placed_slot;
    if (p2_probe_reg) begin
      info_wdata[STATE_LO+:2] = placed_near ? STATE_NEAR : STATE_FAR;
    end

    // Stage 3 appends the probe and ends the list at it. The old tail's link
    // takes the next array's write port, so the probe's own valid bit is
    // cleared on the second port.
    next_we        = p3_valid_reg && old_tail[CONN_W];
    next_waddr     = old_tail[CONN_W-1:0];
    next_wdata     = {1'b1, p3_entry_reg};
    next_cut_we    = p3_valid_reg;
    next_cut_waddr = p3_entry_reg;
    head_we        = p3_valid_reg && !old_tail[CONN_W];
    head_waddr     = p3_slot_reg;
    head_wdata     = {1'b1, p3_entry_reg};
    tail_we        = p3_valid_reg;
    tail_waddr     = p3_slot_reg;
    tail_wdata     = {1'b1, p3_entry_reg};
    prev_we        = p3_valid_reg;
    prev_waddr     = p3_entry_reg;
    prev_wdata     = old_tail;
  end

  // OUTPUT QUEUE
  assign out_push = p1_valid_reg;
  assign out_push_data = {p1_entry_reg, s_count, s_exceeded, s_fired, s_probe};

  vtr_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .STORAGE("FLOP")
  ) u_out_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (out_push),
      .s_ready    (),
      .s_data     (out_push_data),
      .m_valid    (m_expiry_valid),
      .m_ready    (m_expiry_ready),
      .m_data     (out_data),
      .count      (out_count),
      .almost_full()
  );

  assign {m_expiry_conn, m_expiry_count, m_expiry_retry_exceeded, m_expiry_deadline,
      m_expiry_probe} = out_data;

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      stream_open_reg    <= 1'b0;
      burst_reg          <= {BURST_W{1'b0}};
      p1_valid_reg       <= 1'b0;
      p1_entry_reg       <= {CONN_W{1'b0}};
      p2_valid_reg       <= 1'b0;
      p2_entry_reg       <= {CONN_W{1'b0}};
      p2_probe_reg       <= 1'b0;
      p2_info_reg        <= {INFO_W{1'b0}};
      p2_deadline_reg    <= {(TICK_W - 1) {1'b0}};
      p3_valid_reg       <= 1'b0;
      p3_entry_reg       <= {CONN_W{1'b0}};
      p3_slot_reg        <= {SLOT_W{1'b0}};
      tail_fwd_valid_reg <= 1'b0;
      tail_fwd_slot_reg  <= {SLOT_W{1'b0}};
      tail_fwd_entry_reg <= {CONN_W{1'b0}};
    end else begin

      // Stream
      if (start) begin
        stream_open_reg <= 1'b1;
        burst_reg       <= {{(BURST_W - 1) {1'b0}}, 1'b1};
      end else if (active && !issue) begin
        stream_open_reg <= 1'b0;
      end else if (issue && (burst_reg != BURST_LAST)) begin
        burst_reg <= burst_reg + 1'b1;
      end

      // Stage 1
      p1_valid_reg <= start || issue;
      if (start) begin
        p1_entry_reg <= head[CONN_W-1:0];
      end else if (issue) begin
        p1_entry_reg <= candidate[CONN_W-1:0];
      end

      // Stage 2
      p2_valid_reg <= p1_valid_reg;
      if (p1_valid_reg) begin
        p2_entry_reg    <= p1_entry_reg;
        p2_probe_reg    <= s_probe;
        p2_info_reg     <= s_record;
        p2_deadline_reg <= s_deadline;
      end

      // Stage 3
      p3_valid_reg <= p2_valid_reg && p2_probe_reg;
      if (p2_valid_reg && p2_probe_reg) begin
        p3_entry_reg <= p2_entry_reg;
        p3_slot_reg  <= placed_slot;
      end

      tail_fwd_valid_reg <= p3_valid_reg;
      if (p3_valid_reg) begin
        tail_fwd_slot_reg  <= p3_slot_reg;
        tail_fwd_entry_reg <= p3_entry_reg;
      end
    end
  end

endmodule

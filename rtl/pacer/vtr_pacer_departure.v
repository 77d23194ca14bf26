// Departure time and next schedule record of one pacer operation.
`include "vtr_defs.vh"

module vtr_pacer_departure #(
    parameter CYCLE_W     = 40,
    parameter TIME_W      = 64,
    parameter TIME_FRAC_W = 24,
    parameter BURST_W     = 18,
    parameter BYTES_W     = 19,
    parameter MANT_W      = 33
) (
    input  wire               clk,
    input  wire [CYCLE_W-1:0] now,
    // Operation with its records, from stage 2
    input  wire [        2:0] s_op,
    input  wire               s_more,
    input  wire [CYCLE_W-1:0] s_cycle,
    input  wire [BYTES_W-1:0] s_total,
    input  wire               s_close,
    input  wire [ MANT_W-1:0] s_mantissa,
    input  wire [        3:0] s_shift,
    input  wire [ TIME_W-1:0] s_start,
    input  wire [        1:0] s_state,
    input  wire               s_pending,
    // Decision, four cycles later
    output wire [        2:0] m_op,
    output reg  [ TIME_W-1:0] m_start,
    output reg  [ TIME_W-1:0] m_start_add,
    output reg  [BURST_W-1:0] m_bytes,
    output reg  [        1:0] m_state,
    output reg                m_pending,
    output reg                m_insert,
    output reg  [CYCLE_W-1:0] m_insert_due,
    output wire [CYCLE_W-1:0] m_ideal,
    output wire [CYCLE_W-1:0] m_late
);

  localparam [CYCLE_W-1:0] TOLERANCE = `VTR_RELEASE_TOL_CYCLES;
  localparam [CYCLE_W-1:0] FUTURE_LIMIT = 40'h00_1000_0000;  // 2^28 cycles
  localparam [TIME_W-1:0] STALE_LIMIT = 64'hFFC0_0000_0000_0000;  // -2^30 cycles
  localparam [CYCLE_W-1:0] WAKE_LEAD = 40'd16;  // cycles from a wake-up to a passed departure

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SCHEDULED = 2'd1;
  localparam [1:0] STATE_SERVICE = 2'd2;
  localparam [1:0] STATE_CLEARED = 2'd3;  // in service, cleared since the release

  localparam [2:0] OP_NOTIFY = 3'd0;
  localparam [2:0] OP_REPORT = 3'd1;
  localparam [2:0] OP_WAKE = 3'd2;
  localparam [2:0] OP_RATE = 3'd3;
  localparam [2:0] OP_CAP = 3'd4;
  localparam [2:0] OP_CLEAR = 3'd5;

  // STAGE 3: PARTIAL PRODUCTS
  // Departure offset = bytes * mantissa * 2 >> shift, in 2^-24 cycles.
  reg [2:0] op3_reg;
  reg more3_reg;
  reg [CYCLE_W-1:0] cycle3_reg;
  reg [BURST_W-1:0] total3_reg;
  reg close3_reg;
  reg [3:0] shift3_reg;
  reg [TIME_W-1:0] start3_reg;
  reg [1:0] state3_reg;
  reg pending3_reg;
  reg [35:0] low3_reg;
  reg [34:0] high3_reg;

  always @(posedge clk) begin
    op3_reg      <= s_op;
    more3_reg    <= s_more;
    cycle3_reg   <= s_cycle;
    total3_reg   <= s_total[BURST_W-1:0];
    close3_reg   <= s_close;
    shift3_reg   <= s_shift;
    start3_reg   <= s_start;
    state3_reg   <= s_state;
    pending3_reg <= s_pending;
    low3_reg     <= s_total * s_mantissa[16:0];
    high3_reg    <= s_total * s_mantissa[32:17];
  end

  // STAGE 4: PRODUCT
  reg [2:0] op4_reg;
  reg more4_reg;
  reg [CYCLE_W-1:0] cycle4_reg;
  reg [BURST_W-1:0] total4_reg;
  reg close4_reg;
  reg [3:0] shift4_reg;
  reg [TIME_W-1:0] start4_reg;
  reg [1:0] state4_reg;
  reg pending4_reg;
  reg [52:0] doubled4_reg;

  always @(posedge clk) begin
    op4_reg      <= op3_reg;
    more4_reg    <= more3_reg;
    cycle4_reg   <= cycle3_reg;
    total4_reg   <= total3_reg;
    close4_reg   <= close3_reg;
    shift4_reg   <= shift3_reg;
    start4_reg   <= start3_reg;
    state4_reg   <= state3_reg;
    pending4_reg <= pending3_reg;
    doubled4_reg <= {{high3_reg, 17'd0} + {16'd0, low3_reg}, 1'b0};
  end

  // STAGE 5: SCALE
  // The bits shifted out are folded into a carry, so the offset is rounded
  // up and a departure is never computed early.
  reg [2:0] op5_reg;
  reg more5_reg;
  reg [CYCLE_W-1:0] cycle5_reg;
  reg [BURST_W-1:0] total5_reg;
  reg close5_reg;
  reg [TIME_W-1:0] start5_reg;
  reg [1:0] state5_reg;
  reg pending5_reg;
  reg [52:0] offset5_reg;
  reg carry5_reg;
  wire [52:0] dropped_mask;

  assign dropped_mask = ~({53{1'b1}} << shift4_reg);

  always @(posedge clk) begin
    op5_reg      <= op4_reg;
    more5_reg    <= more4_reg;
    cycle5_reg   <= cycle4_reg;
    total5_reg   <= total4_reg;
    close5_reg   <= close4_reg;
    start5_reg   <= start4_reg;
    state5_reg   <= state4_reg;
    pending5_reg <= pending4_reg;
    offset5_reg  <= doubled4_reg >> shift4_reg;
    carry5_reg   <= |(doubled4_reg & dropped_mask);
  end

  // STAGE 6: DEPARTURE
  reg [2:0] op6_reg;
  reg more6_reg;
  reg [CYCLE_W-1:0] cycle6_reg;
  reg [BURST_W-1:0] total6_reg;
  reg close6_reg;
  reg [TIME_W-1:0] start6_reg;
  reg [1:0] state6_reg;
  reg pending6_reg;
  reg [TIME_W-1:0] departure6_reg;

  always @(posedge clk) begin
    op6_reg        <= op5_reg;
    more6_reg      <= more5_reg;
    cycle6_reg     <= cycle5_reg;
    total6_reg     <= total5_reg;
    close6_reg     <= close5_reg;
    start6_reg     <= start5_reg;
    state6_reg     <= state5_reg;
    pending6_reg   <= pending5_reg;
    departure6_reg <= start5_reg + {11'd0, offset5_reg} + {63'd0, carry5_reg};
  end

  // STAGE 7: DECISION
  wire [CYCLE_W-1:0] departure_cycle;
  wire [TIME_W-1:0] excess;
  wire [CYCLE_W-1:0] lead;
  wire [CYCLE_W-1:0] late_cycles;
  wire in_future;
  wire late_shift;
  wire [TIME_W-1:0] wake_excess;
  wire wake_shift;

  assign departure_cycle = departure6_reg[TIME_W-1:TIME_FRAC_W] +
      {39'd0, |departure6_reg[TIME_FRAC_W-1:0]};
  assign excess = {cycle6_reg - TOLERANCE, {TIME_FRAC_W{1'b0}}} - departure6_reg;
  assign late_shift = (!excess[TIME_W-1] && (excess != 0)) || (excess < STALE_LIMIT && excess[TIME_W-1]);
  assign wake_excess = {cycle6_reg + WAKE_LEAD, {TIME_FRAC_W{1'b0}}} - departure6_reg;
  assign wake_shift = (!wake_excess[TIME_W-1] && (wake_excess != 0)) ||
      (wake_excess < STALE_LIMIT && wake_excess[TIME_W-1]);
  assign lead = departure_cycle - now;
  assign in_future = !lead[CYCLE_W-1] && (lead != 0) && (lead < FUTURE_LIMIT);
  assign late_cycles = cycle6_reg - departure_cycle;

  // A connection that went idle long ago has a stale departure. Any lead
  // beyond the longest gap the rates allow is taken as past, so the stale
  // time is replaced by now.
  always @* begin
    m_start      = start6_reg;
    m_start_add  = {TIME_W{1'b0}};
    m_bytes      = total6_reg;
    m_state      = state6_reg;
    m_pending    = pending6_reg;
    m_insert     = 1'b0;
    m_insert_due = in_future ? departure_cycle : now;
    case (op6_reg)
      OP_NOTIFY: begin
        m_state = STATE_SERVICE;
        if (late_shift) begin
          m_start_add = excess;
        end
      end
      // A connection woken after its departure, or too close to it, has its
      // schedule moved to 16 cycles after the wake-up, so the release that
      // follows is on time against the moved departure.
      OP_WAKE: begin
        if (state6_reg == STATE_IDLE) begin
          m_state  = STATE_SCHEDULED;
          m_insert = 1'b1;
          if (wake_shift) begin
            m_start_add  = wake_excess;
            m_insert_due = cycle6_reg + WAKE_LEAD;
          end
        end else if (state6_reg == STATE_SERVICE || state6_reg == STATE_CLEARED) begin
          m_pending = 1'b1;
        end
      end
      OP_REPORT: begin
        if (state6_reg == STATE_SERVICE) begin
          if (close6_reg) begin
            m_start = departure6_reg;
            m_bytes = {BURST_W{1'b0}};
          end
          m_pending = 1'b0;
          if (more6_reg || pending6_reg) begin
            m_state  = STATE_SCHEDULED;
            m_insert = 1'b1;
          end else begin
            m_state = STATE_IDLE;
          end
        end else if (state6_reg == STATE_CLEARED) begin
          // The release belonged to the connection before its clear, so its
          // bytes are not paced and the connection is due at once. Pacing
          // them at the cleared rate would hold the next incarnation for
          // milliseconds.
          m_pending    = 1'b0;
          m_insert_due = now;
          if (more6_reg || pending6_reg) begin
            m_state  = STATE_SCHEDULED;
            m_insert = 1'b1;
          end else begin
            m_state = STATE_IDLE;
          end
        end
      end
      OP_RATE, OP_CAP: begin
        m_start = departure6_reg;
        m_bytes = {BURST_W{1'b0}};
      end
      OP_CLEAR: begin
        m_start = {cycle6_reg, {TIME_FRAC_W{1'b0}}};
        m_bytes = {BURST_W{1'b0}};
        if (state6_reg == STATE_SERVICE) begin
          m_state = STATE_CLEARED;
        end
      end
      default: begin
      end
    endcase
  end

  assign m_op    = op6_reg;
  assign m_ideal = departure_cycle;
  assign m_late  = late_cycles;

endmodule

// Congestion control: multiplicative decrease on ECN echo, additive increase by sweep.
`include "vtr_defs.vh"

module vtr_cc #(
    parameter CONN_COUNT  = `VTR_CONN_MAX,
    parameter TICK_CYCLES = `VTR_TICK_CYCLES,
    parameter RATE_FLOOR  = 62915,              // 10 Mb/s at 3.0 ns, bytes per cycle in 8.24
    parameter CAP_DEPTH   = 8,                  // power of two, 8 or more
    parameter CONN_W      = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    input  wire                   s_rate_valid,
    output wire                   s_rate_ready,
    input  wire [     CONN_W-1:0] s_rate_conn,
    input  wire [`VTR_RATE_W-1:0] s_rate_peak,
    input  wire [ `VTR_GEN_W-1:0] s_rate_gen,

    input  wire                  s_ecn_valid,
    output wire                  s_ecn_ready,
    input  wire [    CONN_W-1:0] s_ecn_conn,
    input  wire [`VTR_GEN_W-1:0] s_ecn_gen,

    input wire [           15:0] cfg_decrease_factor,    // 0.16
    input wire [           15:0] cfg_decrease_interval,  // ticks
    input wire [`VTR_RATE_W-1:0] cfg_increase_step,      // 8.24
    input wire [           15:0] cfg_increase_period,    // ticks

    output wire                   m_cap_valid,
    input  wire                   m_cap_ready,
    output wire [     CONN_W-1:0] m_cap_conn,
    output wire [`VTR_RATE_W-1:0] m_cap_rate,

    output wire init_done,
    output reg  stat_decrease  // one pulse per rate decrease applied
);

  localparam RATE_W = `VTR_RATE_W;
  localparam STAMP_W = 16;
  localparam GEN_W = `VTR_GEN_W;
  localparam ENTRY_W = 2 * RATE_W + STAMP_W + 1 + GEN_W;
  localparam CYCLE_W = (TICK_CYCLES > 1) ? $clog2(TICK_CYCLES) : 1;
  localparam CAP_W = CONN_W + RATE_W;
  localparam CAP_COUNT_W = $clog2(CAP_DEPTH + 1);

  // Entry fields
  localparam RATE_LO = 0;
  localparam PEAK_LO = RATE_LO + RATE_W;
  localparam STAMP_LO = PEAK_LO + RATE_W;
  localparam HOLD_BIT = STAMP_LO + STAMP_W;
  localparam GEN_LO = HOLD_BIT + 1;

  // Operations
  localparam [1:0] OP_RATE = 2'd0;
  localparam [1:0] OP_ECN = 2'd1;
  localparam [1:0] OP_SWEEP = 2'd2;

  localparam [CYCLE_W-1:0] LAST_CYCLE = TICK_CYCLES - 1;
  localparam integer LAST_CONN_INT = CONN_COUNT - 1;
  localparam [CONN_W-1:0] LAST_CONN = LAST_CONN_INT[CONN_W-1:0];
  localparam [RATE_W-1:0] FLOOR_VALUE = RATE_FLOOR;
  localparam [CAP_COUNT_W-1:0] CAP_LIMIT = CAP_DEPTH - 1;

  // ENTRY RAM
  reg                ram_we;
  reg  [ CONN_W-1:0] ram_waddr;
  reg  [ENTRY_W-1:0] ram_wdata;
  wire               ram_re;
  wire [ CONN_W-1:0] ram_raddr;
  wire [ENTRY_W-1:0] ram_rdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // CONTROL STATE
  reg                    init_done_reg;
  reg  [     CONN_W-1:0] init_index_reg;
  reg  [    CYCLE_W-1:0] cycle_reg;
  reg  [    STAMP_W-1:0] now_reg;
  reg  [           15:0] period_count_reg;
  reg                    sweep_pending_reg;
  reg                    sweep_active_reg;
  reg  [     CONN_W-1:0] sweep_index_reg;
  reg                    sweep_turn_reg;
  wire                   tick_step;
  wire [           15:0] period_limit;

  // ISSUE
  wire                   can_issue;
  wire                   pick_rate;
  wire                   pick_ecn;
  wire                   pick_sweep;
  wire                   issue;
  wire [            1:0] issue_op;
  wire [     CONN_W-1:0] issue_conn;
  wire                   issue_hazard;
  wire [CAP_COUNT_W-1:0] cap_count;
  wire [            2:0] inflight;

  // PIPELINE
  reg                    p1_valid_reg;
  reg  [            1:0] p1_op_reg;
  reg  [     CONN_W-1:0] p1_conn_reg;
  reg  [     RATE_W-1:0] p1_peak_reg;
  reg  [    STAMP_W-1:0] p1_now_reg;
  reg  [      GEN_W-1:0] p1_gen_reg;
  reg  [      GEN_W-1:0] p2_gen_reg;
  reg  [      GEN_W-1:0] p3_gen_reg;
  reg  [      GEN_W-1:0] p4_gen_reg;
  wire                   p4_current;

  reg                    p2_valid_reg;
  reg  [            1:0] p2_op_reg;
  reg  [     CONN_W-1:0] p2_conn_reg;
  reg  [     RATE_W-1:0] p2_new_peak_reg;
  reg  [    STAMP_W-1:0] p2_now_reg;
  reg  [    ENTRY_W-1:0] p2_entry_reg;

  reg                    p3_valid_reg;
  reg  [            1:0] p3_op_reg;
  reg  [     CONN_W-1:0] p3_conn_reg;
  reg  [     RATE_W-1:0] p3_new_peak_reg;
  reg  [    STAMP_W-1:0] p3_now_reg;
  reg  [    ENTRY_W-1:0] p3_entry_reg;
  reg  [           31:0] p3_high_product_reg;
  reg  [           15:0] p3_low_product_reg;
  reg  [       RATE_W:0] p3_sum_reg;
  reg                    p3_elapsed_reg;

  reg                    p4_valid_reg;
  reg  [            1:0] p4_op_reg;
  reg  [     CONN_W-1:0] p4_conn_reg;
  reg  [     RATE_W-1:0] p4_new_peak_reg;
  reg  [    STAMP_W-1:0] p4_now_reg;
  reg  [    ENTRY_W-1:0] p4_entry_reg;
  reg  [     RATE_W-1:0] p4_reduced_reg;
  reg  [     RATE_W-1:0] p4_floor_reg;
  reg  [     RATE_W-1:0] p4_raised_reg;
  reg                    p4_elapsed_reg;

  wire [    STAMP_W-1:0] p2_elapsed;
  wire [     RATE_W-1:0] p3_product_high;
  wire [           31:0] low_product;
  wire [     RATE_W-1:0] p4_rate;
  wire [     RATE_W-1:0] p4_peak;
  wire                   p4_hold;
  wire [     RATE_W-1:0] p4_decreased;
  reg                    cap_push;
  reg  [     RATE_W-1:0] cap_rate;

  assign tick_step = init_done_reg && (cycle_reg == LAST_CYCLE);
  assign period_limit = (cfg_increase_period == 16'd0) ? 16'd1 : cfg_increase_period;

  // Issue one operation a cycle unless it meets one of its own connection in
  // flight or the cap queue could overflow.
  assign inflight = {2'b00, p1_valid_reg} + {2'b00, p2_valid_reg} + {2'b00, p3_valid_reg} +
      {2'b00, p4_valid_reg};
  assign can_issue = init_done_reg && ((cap_count + inflight) <= CAP_LIMIT);
  assign pick_rate = s_rate_valid;
  assign pick_ecn = !pick_rate && s_ecn_valid && (!sweep_active_reg || !sweep_turn_reg);
  assign pick_sweep = !pick_rate && !pick_ecn && sweep_active_reg;
  assign issue_op = pick_rate ? OP_RATE : (pick_ecn ? OP_ECN : OP_SWEEP);
  assign issue_conn = pick_rate ? s_rate_conn : (pick_ecn ? s_ecn_conn : sweep_index_reg);
  assign issue_hazard = (p1_valid_reg && (p1_conn_reg == issue_conn)) ||
      (p2_valid_reg && (p2_conn_reg == issue_conn)) ||
      (p3_valid_reg && (p3_conn_reg == issue_conn)) ||
      (p4_valid_reg && (p4_conn_reg == issue_conn));
  assign issue = can_issue && (pick_rate || pick_ecn || pick_sweep) && !issue_hazard;

  assign s_rate_ready = issue && pick_rate;
  assign s_ecn_ready = issue && pick_ecn;
  assign ram_re = issue;
  assign ram_raddr = issue_conn;
  assign init_done = init_done_reg;

  // DECREASE AND INCREASE ARITHMETIC
  assign p2_elapsed = p2_now_reg - p2_entry_reg[STAMP_LO+:STAMP_W];
  assign low_product = p2_entry_reg[RATE_LO+:16] * cfg_decrease_factor;

  // The product of a 32-bit rate and a 0.16 factor stays below 2^48, so its
  // upper 32 bits cannot carry out.
  assign p3_product_high = p3_high_product_reg + {16'd0, p3_low_product_reg};
  assign p4_rate = p4_entry_reg[RATE_LO+:RATE_W];
  assign p4_peak = p4_entry_reg[PEAK_LO+:RATE_W];
  assign p4_hold = p4_entry_reg[HOLD_BIT];
  assign p4_decreased = (p4_reduced_reg < p4_floor_reg) ? p4_floor_reg : p4_reduced_reg;

  // An echo of another generation of the connection is ignored
  assign p4_current = p4_entry_reg[GEN_LO+:GEN_W] == p4_gen_reg;

  // WRITE BACK
  always @* begin
    ram_we    = 1'b0;
    ram_waddr = p4_conn_reg;
    ram_wdata = p4_entry_reg;
    cap_push  = 1'b0;
    cap_rate  = p4_rate;
    if (!init_done_reg) begin
      ram_we    = 1'b1;
      ram_waddr = init_index_reg;
      ram_wdata = {ENTRY_W{1'b0}};
    end else if (p4_valid_reg) begin
      case (p4_op_reg)
        OP_RATE: begin
          ram_we                       = 1'b1;
          ram_wdata                    = {ENTRY_W{1'b0}};
          ram_wdata[RATE_LO+:RATE_W]   = p4_new_peak_reg;
          ram_wdata[PEAK_LO+:RATE_W]   = p4_new_peak_reg;
          ram_wdata[STAMP_LO+:STAMP_W] = p4_now_reg;
          ram_wdata[GEN_LO+:GEN_W]     = p4_gen_reg;
          cap_push                     = 1'b1;
          cap_rate                     = p4_new_peak_reg;
        end
        OP_ECN: begin
          if (p4_current && (!p4_hold || p4_elapsed_reg)) begin
            ram_we                       = 1'b1;
            ram_wdata[RATE_LO+:RATE_W]   = p4_decreased;
            ram_wdata[STAMP_LO+:STAMP_W] = p4_now_reg;
            ram_wdata[HOLD_BIT]          = 1'b1;
            cap_push                     = (p4_decreased != p4_rate);
            cap_rate                     = p4_decreased;
          end
        end
        default: begin
          ram_we = 1'b1;
          if (p4_hold && p4_elapsed_reg) begin
            ram_wdata[HOLD_BIT] = 1'b0;
          end
          if (p4_rate < p4_peak) begin
            ram_wdata[RATE_LO+:RATE_W] = p4_raised_reg;
            cap_push                   = 1'b1;
            cap_rate                   = p4_raised_reg;
          end
        end
      endcase
    end
  end

  vtr_fifo #(
      .WIDTH  (CAP_W),
      .DEPTH  (CAP_DEPTH),
      .STORAGE("FLOP")
  ) u_cap_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (cap_push),
      .s_ready    (),
      .s_data     ({p4_conn_reg, cap_rate}),
      .m_valid    (m_cap_valid),
      .m_ready    (m_cap_ready),
      .m_data     ({m_cap_conn, m_cap_rate}),
      .count      (cap_count),
      .almost_full()
  );

  // A decrease counts when it lowers the rate, not when the floor holds it.
  always @(posedge clk) begin
    if (rst) begin
      stat_decrease <= 1'b0;
    end else begin
      stat_decrease <= init_done_reg && p4_valid_reg && (p4_op_reg == OP_ECN) &&
          p4_current && (!p4_hold || p4_elapsed_reg) && (p4_decreased != p4_rate);
    end
  end

  // PIPELINE REGISTERS
  always @(posedge clk) begin
    // Stage 1, entry read
    p1_op_reg <= issue_op;
    p1_conn_reg <= issue_conn;
    p1_peak_reg <= s_rate_peak;
    p1_now_reg <= now_reg;
    p1_gen_reg <= pick_rate ? s_rate_gen : s_ecn_gen;

    // Stage 2, entry captured
    p2_op_reg <= p1_op_reg;
    p2_conn_reg <= p1_conn_reg;
    p2_new_peak_reg <= p1_peak_reg;
    p2_now_reg <= p1_now_reg;
    p2_gen_reg <= p1_gen_reg;
    p2_entry_reg <= ram_rdata;

    // Stage 3, partial products and sum
    p3_op_reg <= p2_op_reg;
    p3_conn_reg <= p2_conn_reg;
    p3_new_peak_reg <= p2_new_peak_reg;
    p3_now_reg <= p2_now_reg;
    p3_gen_reg <= p2_gen_reg;
    p3_entry_reg <= p2_entry_reg;
    p3_high_product_reg <= p2_entry_reg[RATE_LO+16+:16] * cfg_decrease_factor;
    p3_low_product_reg <= low_product[31:16];
    p3_sum_reg <= {1'b0, p2_entry_reg[RATE_LO+:RATE_W]} + {1'b0, cfg_increase_step};
    p3_elapsed_reg <= (p2_elapsed >= cfg_decrease_interval);

    // Stage 4, product, raised rate and floor
    p4_op_reg <= p3_op_reg;
    p4_conn_reg <= p3_conn_reg;
    p4_new_peak_reg <= p3_new_peak_reg;
    p4_now_reg <= p3_now_reg;
    p4_gen_reg <= p3_gen_reg;
    p4_entry_reg <= p3_entry_reg;
    p4_reduced_reg <= p3_product_high;
    p4_raised_reg   <= (p3_sum_reg > {1'b0, p3_entry_reg[PEAK_LO+:RATE_W]}) ?
        p3_entry_reg[PEAK_LO+:RATE_W] : p3_sum_reg[RATE_W-1:0];
    p4_floor_reg    <= (p3_entry_reg[RATE_LO+:RATE_W] < FLOOR_VALUE) ?
        p3_entry_reg[RATE_LO+:RATE_W] : FLOOR_VALUE;
    p4_elapsed_reg <= p3_elapsed_reg;

    if (rst) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      p4_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= issue;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
      p4_valid_reg <= p3_valid_reg;
    end
  end

  // TICKS AND SWEEP
  always @(posedge clk) begin
    if (rst) begin
      init_done_reg     <= 1'b0;
      init_index_reg    <= {CONN_W{1'b0}};
      cycle_reg         <= {CYCLE_W{1'b0}};
      now_reg           <= {STAMP_W{1'b0}};
      period_count_reg  <= 16'd0;
      sweep_pending_reg <= 1'b0;
      sweep_active_reg  <= 1'b0;
      sweep_index_reg   <= {CONN_W{1'b0}};
      sweep_turn_reg    <= 1'b0;
    end else begin
      if (!init_done_reg) begin
        init_index_reg <= init_index_reg + 1'b1;
        if (init_index_reg == LAST_CONN) begin
          init_done_reg <= 1'b1;
        end
      end else begin
        cycle_reg <= tick_step ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1;
      end

      if (tick_step) begin
        now_reg <= now_reg + 1'b1;
        if ((period_count_reg + 1'b1) >= period_limit) begin
          period_count_reg  <= 16'd0;
          sweep_pending_reg <= 1'b1;
        end else begin
          period_count_reg <= period_count_reg + 1'b1;
        end
      end

      // A sweep that comes due while one runs starts right after it.
      if (sweep_active_reg) begin
        if (issue && pick_sweep) begin
          sweep_index_reg <= sweep_index_reg + 1'b1;
          if (sweep_index_reg == LAST_CONN) begin
            sweep_active_reg <= 1'b0;
          end
        end
      end else if (sweep_pending_reg) begin
        sweep_active_reg  <= 1'b1;
        sweep_pending_reg <= tick_step && ((period_count_reg + 1'b1) >= period_limit);
        sweep_index_reg   <= {CONN_W{1'b0}};
      end

      // Echoes and the sweep take turns when both wait.
      if (issue && (pick_ecn || pick_sweep)) begin
        sweep_turn_reg <= pick_ecn;
      end
    end
  end

endmodule

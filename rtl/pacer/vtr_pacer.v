// Pacer and transmit scheduler: rate state, departure times and releases.
`include "vtr_defs.vh"

module vtr_pacer #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter WAKE_PORTS = 4,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input  wire                              clk,
    input  wire                              rst,
    output wire                              init_done,
    output wire [                      39:0] time_now,         // enabled cycles since init_done
    input  wire                              cfg_enable,       // CONTROL.ENABLE
    // Rate programming
    input  wire                              s_rate_valid,
    output wire                              s_rate_ready,
    input  wire [                CONN_W-1:0] s_rate_conn,
    input  wire [           `VTR_RATE_W-1:0] s_rate_peak,
    input  wire [           `VTR_RATE_W-1:0] s_rate_average,
    input  wire [                      31:0] s_rate_burst,     // bytes
    // Rate state clear at create and destroy
    input  wire                              s_clear_valid,
    output wire                              s_clear_ready,
    input  wire [                CONN_W-1:0] s_clear_conn,
    // Congestion control cap
    input  wire                              s_cap_valid,
    output wire                              s_cap_ready,
    input  wire [                CONN_W-1:0] s_cap_conn,
    input  wire [           `VTR_RATE_W-1:0] s_cap_rate,
    // Wake-ups
    input  wire [            WAKE_PORTS-1:0] s_wake_valid,
    output wire [            WAKE_PORTS-1:0] s_wake_ready,
    input  wire [     WAKE_PORTS*CONN_W-1:0] s_wake_conn,
    input  wire [WAKE_PORTS*`VTR_WAKE_W-1:0] s_wake_cause,
    // Builder report after each release
    input  wire                              s_report_valid,
    output wire                              s_report_ready,
    input  wire [                CONN_W-1:0] s_report_conn,
    input  wire [                      15:0] s_report_bytes,   // frame bytes sent
    input  wire                              s_report_more,    // work remains
    // Releases
    output wire                              m_release_valid,
    input  wire                              m_release_ready,
    output wire [                CONN_W-1:0] m_release_conn,
    // Release lateness
    output wire                              stat_valid,
    output wire [                CONN_W-1:0] stat_conn,
    output wire [                      39:0] stat_ideal,       // ideal departure, rounded up
    output wire [                      15:0] stat_late         // cycles after it, saturated
);

  // FORMATS
  // Times are 40.24 fixed-point cycles, wider than the shared 40.8 format,
  // so that the rounding of 10,000 departures stays far below one cycle.
  localparam TIME_W = 64;
  localparam TIME_FRAC_W = 24;
  localparam CYCLE_W = 40;
  localparam BURST_W = 18;
  localparam BYTES_W = 19;
  localparam MANT_W = 33;
  localparam [BURST_W-1:0] BURST_MAX = {BURST_W{1'b1}};
  localparam [MANT_W-1:0] MIN_MANTISSA = 33'h0_8555_1839;  // ceil(2^63 / (62915 << 16))
  localparam RECIP_LATENCY = 15;
  localparam SIDE_DEPTH = RECIP_LATENCY + 1;
  localparam INSERT_DEPTH = 32;
  localparam INSERT_SPARE = 9;

  // Configuration record: peak, average, burst, cap, and both reciprocals
  localparam CFG_W = 32 + 32 + BURST_W + 32 + 2 * (MANT_W + 4);
  // Schedule record: burst start, bytes in the burst, state, pending bit
  localparam SCH_W = TIME_W + BURST_W + 2 + 1;

  localparam [1:0] STATE_SERVICE = 2'd2;

  localparam [2:0] OP_NOTIFY = 3'd0;
  localparam [2:0] OP_REPORT = 3'd1;
  localparam [2:0] OP_WAKE = 3'd2;
  localparam [2:0] OP_RATE = 3'd3;
  localparam [2:0] OP_CAP = 3'd4;
  localparam [2:0] OP_CLEAR = 3'd5;

  integer i;

  // INITIALIZATION AND TIME
  reg [CONN_W:0] sweep_reg;
  reg sweep_done_reg;
  reg [CYCLE_W-1:0] now_reg;
  reg enable_reg;
  reg offered_reg;
  wire wheel_init_done;
  wire running;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= {(CONN_W + 1) {1'b0}};
      sweep_done_reg <= 1'b0;
    end else if (!sweep_done_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == CONN_COUNT - 1) begin
        sweep_done_reg <= 1'b1;
      end
    end
  end

  assign running   = sweep_done_reg && wheel_init_done;
  assign init_done = running;
  assign time_now  = now_reg;

  // The time base stops while ENABLE is clear, so every schedule stands
  // still and resumes where it stopped. The due selection stops with it,
  // because an entry taken at the edge of a stop would be offered early.
  always @(posedge clk) begin
    if (rst || !running) begin
      now_reg <= {CYCLE_W{1'b0}};
    end else if (enable_reg) begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // WAKE-UP MERGE
  // The arbiter picks one port, and that port is accepted only in the cycle
  // its wake-up enters the pipeline, so acceptance order is issue order.
  localparam WAKE_INDEX_W = (WAKE_PORTS > 1) ? $clog2(WAKE_PORTS) : 1;
  wire [WAKE_PORTS-1:0] wake_grant;
  wire [WAKE_INDEX_W-1:0] wake_index;
  wire wake_grant_valid;
  wire wake_issue;
  wire [CONN_W-1:0] wake_conn;

  vtr_rr_arb #(
      .N(WAKE_PORTS)
  ) u_wake_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (s_wake_valid),
      .accept     (wake_issue),
      .lock       (1'b0),
      .grant      (wake_grant),
      .grant_index(wake_index),
      .grant_valid(wake_grant_valid)
  );

  assign wake_conn = s_wake_conn[wake_index*CONN_W+:CONN_W];

  // ISSUE
  // One operation enters the schedule pipeline per cycle. The release
  // handshake always wins, so its state change is ordered before any
  // wake-up or report that follows it.
  reg [6:0] pipe_valid_reg;
  reg [CONN_W-1:0] pipe_conn_reg[0:6];
  reg [SIDE_DEPTH-1:0] side_valid_reg;
  reg [CONN_W-1:0] side_conn_reg[0:SIDE_DEPTH-1];
  reg candidate_valid_reg;
  reg [CONN_W-1:0] candidate_conn_reg;
  wire candidate_held;
  wire [$clog2(INSERT_DEPTH+1)-1:0] insert_count;
  wire insert_credit;
  wire release_fire;

  function automatic busy_short(input [CONN_W-1:0] conn, input [6:0] valid_bits,
                                input [7*CONN_W-1:0] conns);
    integer k;
    begin
      busy_short = 1'b0;
      for (k = 0; k < 7; k = k + 1) begin
        if (valid_bits[k] && conns[k*CONN_W+:CONN_W] == conn) begin
          busy_short = 1'b1;
        end
      end
    end
  endfunction

  reg [7*CONN_W-1:0] pipe_conn_flat;
  reg [SIDE_DEPTH*CONN_W-1:0] side_conn_flat;

  always @* begin
    for (i = 0; i < 7; i = i + 1) begin
      pipe_conn_flat[i*CONN_W+:CONN_W] = pipe_conn_reg[i];
    end
    for (i = 0; i < SIDE_DEPTH; i = i + 1) begin
      side_conn_flat[i*CONN_W+:CONN_W] = side_conn_reg[i];
    end
  end

  function automatic busy_side(input [CONN_W-1:0] conn, input [SIDE_DEPTH-1:0] valid_bits,
                               input [SIDE_DEPTH*CONN_W-1:0] conns);
    integer k;
    begin
      busy_side = 1'b0;
      for (k = 0; k < SIDE_DEPTH; k = k + 1) begin
        if (valid_bits[k] && conns[k*CONN_W+:CONN_W] == conn) begin
          busy_side = 1'b1;
        end
      end
    end
  endfunction

  wire report_ok;
  wire wake_ok;
  wire wake_held;
  wire clear_ok;
  wire rate_ok;
  wire cap_ok;
  reg issue_valid;
  reg [2:0] issue_op;
  reg [CONN_W-1:0] issue_conn;

  // A report needs the reciprocals, so it also waits for a rate change of
  // its connection to be written. A wake-up and the release need only the
  // schedule record, which a rate change has already rewritten.
  assign insert_credit = (insert_count <= INSERT_DEPTH - INSERT_SPARE);
  assign report_ok = s_report_valid && insert_credit && !busy_short(
      s_report_conn, pipe_valid_reg, pipe_conn_flat
  ) && !busy_side(
      s_report_conn, side_valid_reg, side_conn_flat
  ) && !(candidate_held && candidate_conn_reg == s_report_conn);
  assign wake_ok = wake_grant_valid && insert_credit && !busy_short(
      wake_conn, pipe_valid_reg, pipe_conn_flat
  ) && !(candidate_valid_reg && candidate_conn_reg == wake_conn);

  // The connection held for release is scheduled, and a wake-up changes
  // nothing for a scheduled connection. Such a wake-up is taken without
  // entering the pipeline, so the held release stays offered and the wake
  // port never waits on the builder.
  assign wake_held = wake_grant_valid && candidate_valid_reg && candidate_conn_reg == wake_conn;
  assign clear_ok = s_clear_valid && !busy_short(
      s_clear_conn, pipe_valid_reg, pipe_conn_flat
  ) && !busy_side(
      s_clear_conn, side_valid_reg, side_conn_flat
  ) && !(candidate_held && candidate_conn_reg == s_clear_conn);
  assign rate_ok = s_rate_valid && !busy_short(
      s_rate_conn, pipe_valid_reg, pipe_conn_flat
  ) && !busy_side(
      s_rate_conn, side_valid_reg, side_conn_flat
  ) && !(candidate_held && candidate_conn_reg == s_rate_conn);
  assign cap_ok = s_cap_valid && !busy_short(
      s_cap_conn, pipe_valid_reg, pipe_conn_flat
  ) && !busy_side(
      s_cap_conn, side_valid_reg, side_conn_flat
  ) && !(candidate_held && candidate_conn_reg == s_cap_conn);

  always @* begin
    issue_valid = running;
    issue_op    = OP_NOTIFY;
    issue_conn  = candidate_conn_reg;
    if (release_fire) begin
      issue_op = OP_NOTIFY;
    end else if (report_ok) begin
      issue_op   = OP_REPORT;
      issue_conn = s_report_conn;
    end else if (wake_ok) begin
      issue_op   = OP_WAKE;
      issue_conn = wake_conn;
    end else if (wake_held) begin
      issue_valid = 1'b0;
    end else if (clear_ok) begin
      issue_op   = OP_CLEAR;
      issue_conn = s_clear_conn;
    end else if (rate_ok) begin
      issue_op   = OP_RATE;
      issue_conn = s_rate_conn;
    end else if (cap_ok) begin
      issue_op   = OP_CAP;
      issue_conn = s_cap_conn;
    end else begin
      issue_valid = 1'b0;
    end
  end

  assign s_report_ready = running && !release_fire && report_ok;
  assign s_clear_ready = running && !release_fire && !report_ok && !wake_ok && !wake_held &&
      clear_ok;
  assign s_rate_ready = running && !release_fire && !report_ok && !wake_ok && !wake_held &&
      !clear_ok && rate_ok;
  assign s_cap_ready = running && !release_fire && !report_ok && !wake_ok && !wake_held &&
      !clear_ok && !rate_ok && cap_ok;

  assign wake_issue = running && !release_fire && !report_ok && (wake_ok || wake_held);
  assign s_wake_ready = wake_grant & {WAKE_PORTS{wake_issue}};

  // RAMS
  reg cfg_we;
  reg [CONN_W-1:0] cfg_waddr;
  reg [CFG_W-1:0] cfg_wdata;
  wire [CFG_W-1:0] cfg_rdata;
  reg sch_we;
  reg [CONN_W-1:0] sch_waddr;
  reg [SCH_W-1:0] sch_wdata;
  wire [SCH_W-1:0] sch_rdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (cfg_we),
      .waddr(cfg_waddr),
      .wdata(cfg_wdata),
      .re   (issue_valid),
      .raddr(issue_conn),
      .rdata(cfg_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SCH_W)
  ) u_sch_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (sch_we),
      .waddr(sch_waddr),
      .wdata(sch_wdata),
      .re   (issue_valid),
      .raddr(issue_conn),
      .rdata(sch_rdata)
  );

  // STAGE 1: RECORDS
  reg [2:0] op1_reg;
  reg [15:0] bytes1_reg;
  reg more1_reg;
  reg [31:0] rate_a1_reg;
  reg [31:0] rate_b1_reg;
  reg [31:0] burst1_reg;
  reg [CYCLE_W-1:0] cycle1_reg;

  always @(posedge clk) begin
    op1_reg    <= issue_op;
    bytes1_reg <= s_report_bytes;
    more1_reg  <= s_report_more;
    rate_a1_reg <= (issue_op == OP_CAP) ? s_cap_rate : s_rate_peak;
    rate_b1_reg <= s_rate_average;
    burst1_reg <= s_rate_burst;
    cycle1_reg <= now_reg;
  end

  wire [31:0] cfg_peak;
  wire [31:0] cfg_average;
  wire [BURST_W-1:0] cfg_burst;
  wire [31:0] cfg_cap;
  wire [MANT_W-1:0] cfg_peak_mant;
  wire [3:0] cfg_peak_shift;
  wire [MANT_W-1:0] cfg_average_mant;
  wire [3:0] cfg_average_shift;
  wire [TIME_W-1:0] sch_start;
  wire [BURST_W-1:0] sch_bytes;
  wire [1:0] sch_state;
  wire sch_pending;

  assign {cfg_peak, cfg_average, cfg_burst, cfg_cap, cfg_peak_mant, cfg_peak_shift,
          cfg_average_mant, cfg_average_shift} = cfg_rdata;
  assign {sch_start, sch_bytes, sch_state, sch_pending} = sch_rdata;

  reg [BYTES_W-1:0] burst_total;
  reg burst_close;
  reg serviced;
  reg [31:0] new_peak;
  reg [31:0] new_average;
  reg [BURST_W-1:0] new_burst;
  reg [31:0] new_cap;

  always @* begin
    // A report outside service changes nothing, so its bytes are not added
    serviced    = (op1_reg == OP_REPORT) && (sch_state == STATE_SERVICE);
    burst_total = {1'b0, sch_bytes};
    if (serviced) begin
      burst_total = {1'b0, sch_bytes} + {3'd0, bytes1_reg};
    end
    burst_close = serviced && (burst_total >= {1'b0, cfg_burst});
    new_peak    = cfg_peak;
    new_average = cfg_average;
    new_burst   = cfg_burst;
    new_cap     = cfg_cap;
    case (op1_reg)
      OP_RATE: begin
        new_peak    = rate_a1_reg;
        new_average = rate_b1_reg;
        new_burst   = (|burst1_reg[31:BURST_W]) ? BURST_MAX : burst1_reg[BURST_W-1:0];
      end
      OP_CAP: begin
        new_cap = rate_a1_reg;
      end
      OP_CLEAR: begin
        new_peak    = 32'd0;
        new_average = 32'd0;
        new_burst   = {BURST_W{1'b0}};
        new_cap     = 32'hFFFF_FFFF;
      end
      default: begin
      end
    endcase
  end

  // STAGE 2: PRODUCT OPERANDS
  reg [2:0] op2_reg;
  reg more2_reg;
  reg [CYCLE_W-1:0] cycle2_reg;
  reg [BYTES_W-1:0] total2_reg;
  reg close2_reg;
  reg [MANT_W-1:0] mant2_reg;
  reg [3:0] shift2_reg;
  reg [TIME_W-1:0] start2_reg;
  reg [1:0] state2_reg;
  reg pending2_reg;
  reg [31:0] peak2_reg;
  reg [31:0] average2_reg;
  reg [BURST_W-1:0] burst2_reg;
  reg [31:0] cap2_reg;
  reg [31:0] capped_peak2_reg;
  reg [31:0] capped_average2_reg;

  always @(posedge clk) begin
    op2_reg             <= op1_reg;
    more2_reg           <= more1_reg;
    cycle2_reg          <= cycle1_reg;
    total2_reg          <= burst_total;
    close2_reg          <= burst_close;
    mant2_reg           <= burst_close ? cfg_average_mant : cfg_peak_mant;
    shift2_reg          <= burst_close ? cfg_average_shift : cfg_peak_shift;
    start2_reg          <= sch_start;
    state2_reg          <= sch_state;
    pending2_reg        <= sch_pending;
    peak2_reg           <= new_peak;
    average2_reg        <= new_average;
    burst2_reg          <= new_burst;
    cap2_reg            <= new_cap;
    capped_peak2_reg    <= (new_peak < new_cap) ? new_peak : new_cap;
    capped_average2_reg <= (new_average < new_cap) ? new_average : new_cap;
  end

  // RECIPROCALS
  // The effective average never exceeds the effective peak. Clamping both
  // to the supported range keeps that order.
  localparam SIDE_TAG_W = CONN_W + 64;
  wire side_start;
  wire [31:0] effective_average;
  wire peak_recip_valid;
  wire average_recip_valid;
  wire [MANT_W-1:0] peak_recip_mant;
  wire [3:0] peak_recip_shift;
  wire [MANT_W-1:0] average_recip_mant;
  wire [3:0] average_recip_shift;
  wire [SIDE_TAG_W-1:0] peak_recip_tag;
  wire [BURST_W+31:0] average_recip_tag;

  assign side_start = pipe_valid_reg[1] &&
      (op2_reg == OP_RATE || op2_reg == OP_CAP || op2_reg == OP_CLEAR);
  assign effective_average = (capped_average2_reg < capped_peak2_reg) ?
      capped_average2_reg : capped_peak2_reg;

  vtr_pacer_recip #(
      .TAG_W(SIDE_TAG_W)
  ) u_peak_recip (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (side_start),
      .s_rate    (capped_peak2_reg),
      .s_tag     ({pipe_conn_reg[1], peak2_reg, average2_reg}),
      .m_valid   (peak_recip_valid),
      .m_mantissa(peak_recip_mant),
      .m_shift   (peak_recip_shift),
      .m_tag     (peak_recip_tag)
  );

  vtr_pacer_recip #(
      .TAG_W(BURST_W + 32)
  ) u_average_recip (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (side_start),
      .s_rate    (effective_average),
      .s_tag     ({burst2_reg, cap2_reg}),
      .m_valid   (average_recip_valid),
      .m_mantissa(average_recip_mant),
      .m_shift   (average_recip_shift),
      .m_tag     (average_recip_tag)
  );

  // Side occupancy, for the hazard check
  always @(posedge clk) begin
    if (rst) begin
      side_valid_reg <= {SIDE_DEPTH{1'b0}};
    end else begin
      side_valid_reg <= {side_valid_reg[SIDE_DEPTH-2:0], side_start};
    end
    side_conn_reg[0] <= pipe_conn_reg[1];
    for (i = 1; i < SIDE_DEPTH; i = i + 1) begin
      side_conn_reg[i] <= side_conn_reg[i-1];
    end
  end

  // STAGES 3 TO 7: DEPARTURE AND DECISION
  wire [2:0] op6;
  wire [TIME_W-1:0] start_next;
  wire [TIME_W-1:0] start_add;
  wire [BURST_W-1:0] bytes_next;
  wire [1:0] state_next;
  wire pending_next;
  wire insert_next;
  wire [CYCLE_W-1:0] insert_due_next;
  wire [CYCLE_W-1:0] departure_cycle;
  wire [CYCLE_W-1:0] late_cycles;

  vtr_pacer_departure #(
      .CYCLE_W    (CYCLE_W),
      .TIME_W     (TIME_W),
      .TIME_FRAC_W(TIME_FRAC_W),
      .BURST_W    (BURST_W),
      .BYTES_W    (BYTES_W),
      .MANT_W     (MANT_W)
  ) u_departure (
      .clk         (clk),
      .now         (now_reg),
      .s_op        (op2_reg),
      .s_more      (more2_reg),
      .s_cycle     (cycle2_reg),
      .s_total     (total2_reg),
      .s_close     (close2_reg),
      .s_mantissa  (mant2_reg),
      .s_shift     (shift2_reg),
      .s_start     (start2_reg),
      .s_state     (state2_reg),
      .s_pending   (pending2_reg),
      .m_op        (op6),
      .m_start     (start_next),
      .m_start_add (start_add),
      .m_bytes     (bytes_next),
      .m_state     (state_next),
      .m_pending   (pending_next),
      .m_insert    (insert_next),
      .m_insert_due(insert_due_next),
      .m_ideal     (departure_cycle),
      .m_late      (late_cycles)
  );

  // STAGE 8: WRITE
  reg [2:0] op7_reg;
  reg [TIME_W-1:0] start7_reg;
  reg [TIME_W-1:0] add7_reg;
  reg [BURST_W-1:0] bytes7_reg;
  reg [1:0] state7_reg;
  reg pending7_reg;
  reg insert7_reg;
  reg [CYCLE_W-1:0] due7_reg;
  reg [CYCLE_W-1:0] ideal7_reg;
  reg [CYCLE_W-1:0] late7_reg;
  wire insert_push;
  wire insert_ready_unused;
  wire wheel_insert_valid;
  wire wheel_insert_ready;
  wire [CONN_W-1:0] wheel_insert_conn;
  wire [CYCLE_W-1:0] wheel_insert_due;
  wire due_valid;
  wire due_ready;
  wire [CONN_W-1:0] due_conn;

  always @(posedge clk) begin
    op7_reg      <= op6;
    start7_reg   <= start_next;
    add7_reg     <= start_add;
    bytes7_reg   <= bytes_next;
    state7_reg   <= state_next;
    pending7_reg <= pending_next;
    insert7_reg  <= insert_next;
    due7_reg     <= insert_due_next;
    ideal7_reg   <= departure_cycle;
    late7_reg    <= late_cycles;
  end

  always @* begin
    cfg_we = !sweep_done_reg;
    cfg_waddr = sweep_reg[CONN_W-1:0];
    cfg_wdata = {
      32'd0, 32'd0, {BURST_W{1'b0}}, 32'hFFFF_FFFF, MIN_MANTISSA, 4'd0, MIN_MANTISSA, 4'd0
    };
    sch_we = !sweep_done_reg;
    sch_waddr = sweep_reg[CONN_W-1:0];
    sch_wdata = {SCH_W{1'b0}};
    if (sweep_done_reg) begin
      cfg_we = peak_recip_valid && average_recip_valid;
      cfg_waddr = peak_recip_tag[SIDE_TAG_W-1-:CONN_W];
      cfg_wdata = {
        peak_recip_tag[63:0],
        average_recip_tag,
        peak_recip_mant,
        peak_recip_shift,
        average_recip_mant,
        average_recip_shift
      };
      sch_we = pipe_valid_reg[6];
      sch_waddr = pipe_conn_reg[6];
      sch_wdata = {start7_reg + add7_reg, bytes7_reg, state7_reg, pending7_reg};
    end
  end

  assign insert_push = pipe_valid_reg[6] && insert7_reg;

  vtr_fifo #(
      .WIDTH  (CONN_W + CYCLE_W),
      .DEPTH  (INSERT_DEPTH),
      .STORAGE("FLOP")
  ) u_insert_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (insert_push),
      .s_ready    (insert_ready_unused),
      .s_data     ({pipe_conn_reg[6], due7_reg}),
      .m_valid    (wheel_insert_valid),
      .m_ready    (wheel_insert_ready),
      .m_data     ({wheel_insert_conn, wheel_insert_due}),
      .count      (insert_count),
      .almost_full()
  );

  assign stat_valid = pipe_valid_reg[6] && (op7_reg == OP_NOTIFY);
  assign stat_conn  = pipe_conn_reg[6];
  assign stat_ideal = ideal7_reg;
  assign stat_late  = (|late7_reg[CYCLE_W-1:16]) ? 16'hFFFF : late7_reg[15:0];

  // PIPELINE OCCUPANCY
  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= 7'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[5:0], issue_valid};
    end
    pipe_conn_reg[0] <= issue_conn;
    for (i = 1; i < 7; i = i + 1) begin
      pipe_conn_reg[i] <= pipe_conn_reg[i-1];
    end
  end

  // WHEELS

  vtr_pacer_wheel #(
      .CONN_COUNT(CONN_COUNT)
  ) u_wheel (
      .clk           (clk),
      .rst           (rst),
      .init_done     (wheel_init_done),
      .now           (now_reg),
      .s_insert_valid(wheel_insert_valid),
      .s_insert_ready(wheel_insert_ready),
      .s_insert_conn (wheel_insert_conn),
      .s_insert_due  (wheel_insert_due),
      .m_due_valid   (due_valid),
      .m_due_ready   (due_ready),
      .m_due_conn    (due_conn)
  );

  // RELEASE ENABLE
  // With ENABLE clear the candidate is not offered, and operations on its
  // connection are let into the pipeline so that a command never waits for
  // ENABLE. An offer already made stays up until it is taken.
  always @(posedge clk) begin
    if (rst) begin
      enable_reg  <= 1'b0;
      offered_reg <= 1'b0;
    end else begin
      enable_reg  <= cfg_enable;
      offered_reg <= m_release_valid && !m_release_ready;
    end
  end

  assign candidate_held = candidate_valid_reg && (enable_reg || offered_reg);

  // RELEASE
  // The candidate is offered only when no operation on its connection is in
  // flight. Operations on it are held back while it waits, so the offer is
  // never withdrawn.
  assign release_fire = m_release_valid && m_release_ready;
  assign due_ready = enable_reg && (!candidate_valid_reg || release_fire);
  assign m_release_valid = candidate_held && !busy_short(
      candidate_conn_reg, pipe_valid_reg, pipe_conn_flat
  );
  assign m_release_conn = candidate_conn_reg;

  always @(posedge clk) begin
    if (rst) begin
      candidate_valid_reg <= 1'b0;
    end else if (due_ready) begin
      candidate_valid_reg <= due_valid;
    end else if (release_fire) begin
      candidate_valid_reg <= 1'b0;
    end
    if (due_ready) begin
      candidate_conn_reg <= due_conn;
    end
  end

endmodule

// Pacer testbench with a real-arithmetic model of the ideal schedule.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_pacer_tb;

`ifdef PACER_TB_CONN_COUNT
  parameter CONN_COUNT = `PACER_TB_CONN_COUNT;
`else
  parameter CONN_COUNT = 4096;
`endif
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam WAKE_PORTS = 4;

  // RATE AND TIME CONSTANTS
  localparam real UNIT = 16777216.0;  // 2^24, one byte per cycle
  localparam real LINE_RATE = 37.5;  // 100 Gb/s at 333 MHz
  localparam [31:0] RATE_MIN = 32'd62915;
  localparam [31:0] RATE_MAX = 32'h3FFF_FFFF;
  localparam [31:0] BURST_SAT = 32'h0003_FFFF;
  localparam real TOLERANCE = 16.0;
  localparam real EPSILON = 0.01;  // slack for the model's double rounding
  // The pacer's reciprocals are rounded up by at most 2^-31, so its departures
  // drift later than the exact ones by up to 0.07 cycles in 10,000 packets.
  localparam real DRIFT = 0.5;
  localparam WAKE_WAIT_LIMIT = 64;  // cycles, with the release port always ready
  localparam CLEARED_WAIT_LIMIT = 64;  // cycles from the report to the release
  localparam HELD_WAIT_LIMIT = 16;  // cycles, however long the release port stalls
  localparam WAKE_LEAD = 16;  // cycles from a wake-up to a departure that has passed
  localparam NOTICE = 24;  // cycles from a report or wake-up to the earliest release
  localparam real WALK_RATE_MIN = 1.0;  // releases a cycle from one crowded fine slot

  localparam STATE_IDLE = 0;
  localparam STATE_SCHEDULED = 1;
  localparam STATE_SERVICE = 2;

  // DUT
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg enable = 1'b1;
  wire init_done;
  wire [39:0] time_now;
  reg s_rate_valid;
  wire s_rate_ready;
  reg [CONN_W-1:0] s_rate_conn;
  reg [31:0] s_rate_peak;
  reg [31:0] s_rate_average;
  reg [31:0] s_rate_burst;
  reg s_clear_valid;
  wire s_clear_ready;
  reg [CONN_W-1:0] s_clear_conn;
  reg s_cap_valid;
  wire s_cap_ready;
  reg [CONN_W-1:0] s_cap_conn;
  reg [31:0] s_cap_rate;
  reg [WAKE_PORTS-1:0] s_wake_valid;
  wire [WAKE_PORTS-1:0] s_wake_ready;
  reg [WAKE_PORTS*CONN_W-1:0] s_wake_conn;
  reg [WAKE_PORTS*3-1:0] s_wake_cause;
  reg s_report_valid;
  wire s_report_ready;
  reg [CONN_W-1:0] s_report_conn;
  reg [15:0] s_report_bytes;
  reg s_report_more;
  wire m_release_valid;
  reg m_release_ready;
  wire [CONN_W-1:0] m_release_conn;
  wire stat_valid;
  wire [CONN_W-1:0] stat_conn;
  wire [39:0] stat_ideal;
  wire [15:0] stat_late;

  always #1.5 clk = ~clk;

  vtr_pacer #(
      .CONN_COUNT(CONN_COUNT),
      .WAKE_PORTS(WAKE_PORTS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .time_now       (time_now),
      .cfg_enable     (enable),
      .s_rate_valid   (s_rate_valid),
      .s_rate_ready   (s_rate_ready),
      .s_rate_conn    (s_rate_conn),
      .s_rate_peak    (s_rate_peak),
      .s_rate_average (s_rate_average),
      .s_rate_burst   (s_rate_burst),
      .s_clear_valid  (s_clear_valid),
      .s_clear_ready  (s_clear_ready),
      .s_clear_conn   (s_clear_conn),
      .s_cap_valid    (s_cap_valid),
      .s_cap_ready    (s_cap_ready),
      .s_cap_conn     (s_cap_conn),
      .s_cap_rate     (s_cap_rate),
      .s_wake_valid   (s_wake_valid),
      .s_wake_ready   (s_wake_ready),
      .s_wake_conn    (s_wake_conn),
      .s_wake_cause   (s_wake_cause),
      .s_report_valid (s_report_valid),
      .s_report_ready (s_report_ready),
      .s_report_conn  (s_report_conn),
      .s_report_bytes (s_report_bytes),
      .s_report_more  (s_report_more),
      .m_release_valid(m_release_valid),
      .m_release_ready(m_release_ready),
      .m_release_conn (m_release_conn),
      .stat_valid     (stat_valid),
      .stat_conn      (stat_conn),
      .stat_ideal     (stat_ideal),
      .stat_late      (stat_late)
  );

  // TEST CONTROL
  string test_name;
  integer seed_value;
  longint cycle;
  longint watchdog_limit;
  integer errors;
  bit check_tolerance;  // releases must meet the 48 ns bound
  bit check_rates;
  integer report_limit;  // releases whose reports may wait, 0 for no bound
  integer ready_percent;  // release backpressure
  integer long_stall_percent;
  integer report_delay_max;
  integer more_percent;  // chance that a report says work remains
  integer echo_wake_percent;  // wake-up sent right after a release
  integer stall_left;
  bit force_valid;  // every input offered, as in the first cycle after reset
  bit forced_reg;

  integer trace_conn;

  task automatic trace(input integer c, input string text);
    if (c == trace_conn) $display("TRACE cycle %0d conn %0d: %s", time_now, c, text);
  endtask

  task automatic fail(input string text);
    errors = errors + 1;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, text);
  endtask

  // MODEL STATE
  bit [31:0] prog_peak[CONN_COUNT];
  bit [31:0] prog_average[CONN_COUNT];
  bit [31:0] prog_burst[CONN_COUNT];
  bit [31:0] prog_cap[CONN_COUNT];
  real model_start[CONN_COUNT];
  longint model_bytes[CONN_COUNT];
  integer model_state[CONN_COUNT];
  bit model_pending[CONN_COUNT];
  real model_bucket[CONN_COUNT];  // theoretical arrival time at the peak
  longint model_known[CONN_COUNT];
  longint model_release[CONN_COUNT];
  bit active[CONN_COUNT];
  integer frame_bytes[CONN_COUNT];
  integer packets_left[CONN_COUNT];
  bit stalled[CONN_COUNT];
  bit rates_fixed[CONN_COUNT];
  bit relaxed[CONN_COUNT];
  bit cleared[CONN_COUNT];  // cleared while in service
  bit dead[CONN_COUNT];  // between a clear and its new rate, sends nothing
  longint cleared_due[CONN_COUNT];  // report of a cleared connection that asked for more
  longint max_cleared_wait;

  // Measurement
  longint first_release[CONN_COUNT];
  longint last_burst_release[CONN_COUNT];
  longint bytes_before_last_burst[CONN_COUNT];
  longint bytes_sent[CONN_COUNT];
  longint bytes_at_first[CONN_COUNT];
  real stat_expected[CONN_COUNT];
  integer release_count[CONN_COUNT];
  longint total_releases;
  longint notice_releases;
  real max_late_notice;
  real max_late_all;
  real max_response;  // from a wake-up or report to a release already due
  longint max_wake_wait;  // cycles a wake-up waited at its port
  longint max_held_wait;  // the same for a wake-up of the connection held for release
  longint held_wait[WAKE_PORTS];
  longint wake_offered[WAKE_PORTS];  // first cycle the head of each port was offered
  bit wake_head_offered[WAKE_PORTS];
  longint late_bins[7];
  real worst_rate_error;

  // Crowded slot
  longint crowd_base;  // first cycle of the slot, -1 outside the walk test
  longint crowd_first;
  longint crowd_last;
  integer crowd_count;
  integer crowd_late_count;  // released once every entry of the slot is due
  longint crowd_late_first;
  real crowd_max_late;

  // EFFECTIVE RATES
  function automatic bit [31:0] clamp_rate(input bit [31:0] rate);
    clamp_rate = (rate < RATE_MIN) ? RATE_MIN : (rate > RATE_MAX) ? RATE_MAX : rate;
  endfunction

  function automatic bit [31:0] min_rate(input bit [31:0] a, input bit [31:0] b);
    min_rate = (a < b) ? a : b;
  endfunction

  function automatic real peak_of(input integer c);
    peak_of = real'(clamp_rate(min_rate(prog_peak[c], prog_cap[c]))) / UNIT;
  endfunction

  function automatic real average_of(input integer c);
    bit [31:0] peak;
    bit [31:0] average;
    peak = clamp_rate(min_rate(prog_peak[c], prog_cap[c]));
    average = clamp_rate(min_rate(prog_average[c], prog_cap[c]));
    average_of = real'(min_rate(peak, average)) / UNIT;
  endfunction

  function automatic longint burst_of(input integer c);
    burst_of = (prog_burst[c] > BURST_SAT) ? BURST_SAT : prog_burst[c];
  endfunction

  function automatic real departure_of(input integer c);
    departure_of = model_start[c] + real'(model_bytes[c]) / peak_of(c);
  endfunction

  task automatic model_reset();
    for (int c = 0; c < CONN_COUNT; c++) begin
      prog_peak[c] = 0;
      prog_average[c] = 0;
      prog_burst[c] = 0;
      prog_cap[c] = 32'hFFFF_FFFF;
      model_start[c] = 0.0;
      model_bytes[c] = 0;
      model_state[c] = STATE_IDLE;
      model_pending[c] = 0;
      model_bucket[c] = -1.0e9;
      model_known[c] = 0;
      active[c] = 0;
      stalled[c] = 0;
      rates_fixed[c] = 1;
      relaxed[c] = 0;
      cleared[c] = 0;
      dead[c] = 0;
      cleared_due[c] = -1;
      packets_left[c] = 0;
      frame_bytes[c] = 1118;
      first_release[c] = -1;
      release_count[c] = 0;
      bytes_sent[c] = 0;
      last_burst_release[c] = -1;
      bytes_before_last_burst[c] = 0;
    end
  endtask

  // MODEL EVENTS
  task automatic on_rate(input integer c, input bit [31:0] peak, input bit [31:0] average,
                         input bit [31:0] burst);
    model_start[c] = departure_of(c);
    model_bytes[c] = 0;
    prog_peak[c] = peak;
    prog_average[c] = average;
    prog_burst[c] = burst;
  endtask

  task automatic on_cap(input integer c, input bit [31:0] rate);
    model_start[c] = departure_of(c);
    model_bytes[c] = 0;
    prog_cap[c] = rate;
  endtask

  task automatic on_clear(input integer c, input longint now);
    // An entry already in a wheel keeps its release cycle
    if (model_state[c] == STATE_SCHEDULED) relaxed[c] = 1;
    if (model_state[c] == STATE_SERVICE) cleared[c] = 1;
    prog_peak[c] = 0;
    prog_average[c] = 0;
    prog_burst[c] = 0;
    prog_cap[c] = 32'hFFFF_FFFF;
    model_start[c] = real'(now);
    model_bytes[c] = 0;
    model_bucket[c] = -1.0e9;
  endtask

  task automatic on_wake(input integer c, input longint now);
    trace(c, $sformatf("wake in state %0d", model_state[c]));
    if (model_state[c] == STATE_IDLE) begin
      model_state[c] = STATE_SCHEDULED;
      model_known[c] = now;
      // A passed departure moves to WAKE_LEAD cycles after the wake-up
      if (departure_of(c) < real'(now + WAKE_LEAD))
        model_start[c] += real'(now + WAKE_LEAD) - departure_of(c);
    end else if (model_state[c] == STATE_SERVICE) begin
      model_pending[c] = 1;
    end
  endtask

  task automatic on_release(input integer c, input longint now);
    real ideal;
    real late;
    real bound;
    integer bin;
    trace(c, $sformatf("release, ideal %0.3f", departure_of(c)));
    if (model_state[c] != STATE_SCHEDULED) begin
      fail($sformatf("release of connection %0d in state %0d", c, model_state[c]));
      return;
    end
    ideal = departure_of(c);
    late  = real'(now) - ideal;
    if (late < -EPSILON) begin
      fail($sformatf("connection %0d released %0.3f cycles early", c, -late));
    end
    if (real'(now) < model_bucket[c] - TOLERANCE - EPSILON) begin
      fail($sformatf(
           "connection %0d above its peak by %0.3f cycles",
           c,
           model_bucket[c] - TOLERANCE - real'(now)
           ));
    end

    // Lateness against the ideal, and against the first cycle the pacer
    // could have known the departure
    total_releases++;
    if (late > max_late_all) max_late_all = late;
    bound = (ideal > real'(model_known[c] + NOTICE)) ? ideal : real'(model_known[c] + NOTICE);
    if (ideal >= real'(model_known[c] + NOTICE) && !relaxed[c]) begin
      notice_releases++;
      if (late > max_late_notice) max_late_notice = late;
      bin = (late <= 0.0) ? 0 : (late <= 1.0) ? 1 : (late <= 2.0) ? 2 : (late <= 4.0) ? 3 :
          (late <= 8.0) ? 4 : (late <= 16.0) ? 5 : 6;
      late_bins[bin]++;
    end
    if (ideal < real'(model_known[c] + NOTICE) && !relaxed[c]) begin
      late = real'(now) - ((ideal > real'(model_known[c])) ? ideal : real'(model_known[c]));
      if (late > max_response) max_response = late;
      late = real'(now) - ideal;
    end
    if (check_tolerance && !relaxed[c] && real'(now) > bound + TOLERANCE + EPSILON) begin
      fail($sformatf(
           "connection %0d released %0.3f cycles after its departure %0.3f",
           c,
           real'(now) - ideal,
           ideal
           ));
    end

    // Rate measurement over whole bursts, from the first burst that starts
    // after the wake-up release, which the lateness rule may have moved
    if (model_bytes[c] == 0 && release_count[c] > 0) begin
      if (first_release[c] < 0) begin
        first_release[c]  = now;
        bytes_at_first[c] = bytes_sent[c];
      end
      last_burst_release[c] = now;
      bytes_before_last_burst[c] = bytes_sent[c] - bytes_at_first[c];
    end
    release_count[c]++;
    stat_expected[c] = late;

    // Lateness rule
    if (late > TOLERANCE) begin
      model_start[c] = model_start[c] + (late - TOLERANCE);
    end
    if (cleared_due[c] >= 0 && now - cleared_due[c] > max_cleared_wait)
      max_cleared_wait = now - cleared_due[c];
    cleared_due[c] = -1;
    model_state[c] = STATE_SERVICE;
    model_release[c] = now;
    relaxed[c] = 0;
  endtask

  task automatic on_report(input integer c, input integer bytes, input bit more, input longint now);
    longint total;
    trace(c, $sformatf("report %0d bytes, more %0d, pending %0d", bytes, more, model_pending[c]));
    if (model_state[c] != STATE_SERVICE) begin
      fail($sformatf("report of connection %0d outside service", c));
      return;
    end
    // The release was made before the clear, so its bytes are not paced and
    // the connection is due at once
    if (cleared[c]) begin
      cleared[c] = 0;
      relaxed[c] = 1;
      if (more || model_pending[c]) begin
        model_state[c] = STATE_SCHEDULED;
        model_known[c] = now;
        cleared_due[c] = now;
      end else begin
        model_state[c] = STATE_IDLE;
      end
      model_pending[c] = 0;
      return;
    end
    model_bucket[c] = ((real'(model_release[c]) > model_bucket[c]) ?
        real'(model_release[c]) : model_bucket[c]) + real'(bytes) / peak_of(c);
    bytes_sent[c] += bytes;
    total = model_bytes[c] + bytes;
    if (total >= burst_of(c)) begin
      model_start[c] = model_start[c] + real'(total) / average_of(c);
      model_bytes[c] = 0;
    end else begin
      model_bytes[c] = total;
    end
    if (more || model_pending[c]) begin
      model_state[c] = STATE_SCHEDULED;
      model_known[c] = now;
    end else begin
      model_state[c] = STATE_IDLE;
    end
    model_pending[c] = 0;
  endtask

  // STIMULUS QUEUES
  typedef struct {
    integer conn;
    bit [31:0] peak;
    bit [31:0] average;
    bit [31:0] burst;
  } rate_item_t;
  typedef struct {
    integer conn;
    integer bytes;
    bit more;
    longint due;
    bit stray;  // for a connection that is never in service
  } report_item_t;
  typedef struct {
    integer conn;
    longint due;
  } wake_item_t;

  rate_item_t rate_queue[$];
  integer clear_queue[$];
  rate_item_t cap_queue[$];
  report_item_t report_queue[$];
  wake_item_t wake_queue[WAKE_PORTS][$];

  task automatic program_rate(input integer c, input real average, input real peak,
                              input integer burst);
    rate_item_t item;
    item.conn = c;
    item.average = 32'(longint'(average * UNIT));
    item.peak = 32'(longint'(peak * UNIT));
    item.burst = burst;
    rate_queue.push_back(item);
  endtask

  task automatic send_wake(input integer c, input longint due);
    wake_item_t item;
    item.conn = c;
    item.due  = due;
    wake_queue[$urandom_range(WAKE_PORTS-1, 0)].push_back(item);
  endtask

  // CROWDED SLOT
  // The first frame of each connection is sized so that its next departure
  // falls in the slot at crowd_base, and the second release is timed.
  task automatic on_crowd_release(input integer c, input longint now);
    if (release_count[c] == 1) begin
      frame_bytes[c] = int'(real'(crowd_base + c % 8) - departure_of(c));
      if (frame_bytes[c] <= 0) fail($sformatf("connection %0d released after the crowded slot", c));
    end else if (release_count[c] == 2) begin
      if (crowd_count == 0) crowd_first = now;
      crowd_last = now;
      crowd_count++;
      if (now >= crowd_base + 7) begin
        if (crowd_late_count == 0) crowd_late_first = now;
        crowd_late_count++;
      end
      if (real'(now - (crowd_base + c % 8)) > crowd_max_late)
        crowd_max_late = real'(now - (crowd_base + c % 8));
    end
  endtask

  // DRIVERS AND MONITOR
  // Every handshake is sampled before the edge and sent to the model at once.
  // Wake-ups that wait while their connection is offered for release
  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < WAKE_PORTS; p++) begin
        if (s_wake_valid[p] && !s_wake_ready[p] && m_release_valid &&
            m_release_conn == s_wake_conn[p*CONN_W+:CONN_W]) begin
          held_wait[p]++;
          if (held_wait[p] > max_held_wait) max_held_wait = held_wait[p];
        end else begin
          held_wait[p] = 0;
        end
      end
    end
  end

  // The pacer accepts at most one operation per cycle, so model order is the
  // pacer's issue order.
  always @(posedge clk) begin
    longint now;
    now = time_now;
    cycle <= cycle + 1;

    if (!rst && forced_reg) begin
      // Offers made while the sweep runs may be taken in its last cycle only
      if (!init_done && (s_rate_ready || s_clear_ready || s_cap_ready || s_wake_ready != 0 ||
                         s_report_ready || m_release_valid)) begin
        fail("a port moved during initialization");
      end
      if (s_rate_valid && s_rate_ready)
        on_rate(s_rate_conn, s_rate_peak, s_rate_average, s_rate_burst);
      if (s_cap_valid && s_cap_ready) on_cap(s_cap_conn, s_cap_rate);
      if (s_clear_valid && s_clear_ready) on_clear(s_clear_conn, now);
      for (int p = 0; p < WAKE_PORTS; p++) begin
        if (s_wake_valid[p] && s_wake_ready[p]) on_wake(s_wake_conn[p*CONN_W+:CONN_W], now);
      end
      s_rate_valid   <= force_valid;
      s_clear_valid  <= force_valid;
      s_cap_valid    <= force_valid;
      s_wake_valid   <= {WAKE_PORTS{force_valid}};
      s_report_valid <= force_valid;
      forced_reg     <= force_valid;
    end else if (!rst) begin
      // Release output
      if (m_release_valid && m_release_ready) begin
        report_item_t item;
        integer c;
        item.stray = 0;
        c = m_release_conn;
        on_release(c, now);
        if (crowd_base >= 0) on_crowd_release(c, now);
        item.conn  = c;
        item.bytes = dead[c] ? 0 : frame_bytes[c];
        if (packets_left[c] > 0) packets_left[c]--;
        item.more = (packets_left[c] > 0) && !stalled[c] && ($urandom_range(99, 0) < more_percent);
        item.due  = cycle + $urandom_range(report_delay_max, 1);
        report_queue.push_back(item);
        if (packets_left[c] > 0 && !stalled[c] && !item.more) begin
          send_wake(c, now + $urandom_range(400, 1));
        end else if ($urandom_range(99, 0) < echo_wake_percent) begin
          send_wake(c, now + $urandom_range(12, 0));
        end
      end
      if (s_report_valid && s_report_ready && report_queue[0].stray) begin
        void'(report_queue.pop_front());
      end else if (s_report_valid && s_report_ready) begin
        on_report(s_report_conn, s_report_bytes, s_report_more, now);
        void'(report_queue.pop_front());
      end
      if (s_rate_valid && s_rate_ready) begin
        on_rate(s_rate_conn, s_rate_peak, s_rate_average, s_rate_burst);
        void'(rate_queue.pop_front());
      end
      if (s_cap_valid && s_cap_ready) begin
        on_cap(s_cap_conn, s_cap_rate);
        void'(cap_queue.pop_front());
      end
      if (s_clear_valid && s_clear_ready) begin
        on_clear(s_clear_conn, now);
        void'(clear_queue.pop_front());
      end
      for (int p = 0; p < WAKE_PORTS; p++) begin
        if (s_wake_valid[p] && s_wake_ready[p]) begin
          on_wake(s_wake_conn[p*CONN_W+:CONN_W], now);
          if (now - wake_offered[p] > max_wake_wait) max_wake_wait = now - wake_offered[p];
          wake_head_offered[p] = 0;
          void'(wake_queue[p].pop_front());
        end
      end

      // Next requests
      s_report_valid <= 1'b0;
      if (report_queue.size() > 0 && report_queue[0].due <= cycle + 1) begin
        s_report_valid <= 1'b1;
        s_report_conn  <= report_queue[0].conn;
        s_report_bytes <= report_queue[0].bytes;
        s_report_more  <= report_queue[0].more;
      end
      s_rate_valid <= 1'b0;
      if (rate_queue.size() > 0 && $urandom_range(3, 0) != 0) begin
        s_rate_valid   <= 1'b1;
        s_rate_conn    <= rate_queue[0].conn;
        s_rate_peak    <= rate_queue[0].peak;
        s_rate_average <= rate_queue[0].average;
        s_rate_burst   <= rate_queue[0].burst;
      end
      s_cap_valid <= 1'b0;
      if (cap_queue.size() > 0 && $urandom_range(3, 0) != 0) begin
        s_cap_valid <= 1'b1;
        s_cap_conn  <= cap_queue[0].conn;
        s_cap_rate  <= cap_queue[0].peak;
      end
      s_clear_valid <= 1'b0;
      if (clear_queue.size() > 0) begin
        s_clear_valid <= 1'b1;
        s_clear_conn  <= clear_queue[0];
      end
      for (int p = 0; p < WAKE_PORTS; p++) begin
        s_wake_valid[p] <= 1'b0;
        if (wake_queue[p].size() > 0 && wake_queue[p][0].due <= now + 1) begin
          if (!wake_head_offered[p]) begin
            wake_head_offered[p] = 1;
            wake_offered[p] = now + 1;
          end
          s_wake_valid[p] <= 1'b1;
          s_wake_conn[p*CONN_W+:CONN_W] <= wake_queue[p][0].conn;
          s_wake_cause[p*3+:3] <= 3'(p);
        end
      end

      // Release backpressure, with an occasional long stall. A bounded
      // builder takes no release while its reports wait.
      if (report_limit > 0) begin
        m_release_ready <= report_queue.size() < report_limit;
      end else if (ready_percent >= 100) begin
        m_release_ready <= 1'b1;
      end else if ($urandom_range(9999, 0) < long_stall_percent) begin
        m_release_ready <= 1'b0;
        stall_left <= $urandom_range(2000, 200);
      end else if (stall_left > 0) begin
        m_release_ready <= 1'b0;
        stall_left <= stall_left - 1;
      end else begin
        m_release_ready <= ($urandom_range(99, 0) < ready_percent);
      end
    end
  end

  // The statistics port must agree with the model's lateness, which is not
  // rounded up
  always @(posedge clk) begin
    if (!rst && !force_valid && stat_valid && stat_expected[stat_conn] < 60000.0 &&
        (real'(stat_late) > stat_expected[stat_conn] + EPSILON ||
         real'(stat_late) < stat_expected[stat_conn] - 1.0 - DRIFT)) begin
      fail($sformatf(
           "statistics show connection %0d late by %0d cycles, model %0.3f",
           stat_conn,
           stat_late,
           stat_expected[stat_conn]
           ));
    end
  end

  // ENABLE
  // A release may be taken while enable is low only in the first cycle, or
  // when it was offered before enable fell and has waited since.
  integer enable_low;
  bit offer_kept;
  longint disabled_releases;

  always @(posedge clk) begin
    if (rst || enable) begin
      enable_low <= 0;
      offer_kept <= 1'b0;
    end else begin
      enable_low <= enable_low + 1;
      if (enable_low == 0) offer_kept <= m_release_valid && !m_release_ready;
      else if (!m_release_valid || m_release_ready) offer_kept <= 1'b0;
      if (m_release_valid && m_release_ready) begin
        disabled_releases++;
        if (enable_low >= 1 && !offer_kept)
          fail($sformatf("connection %0d released with enable clear", m_release_conn));
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // HELPERS
  task automatic clear_inputs();
    s_rate_valid = 0;
    s_clear_valid = 0;
    s_cap_valid = 0;
    s_wake_valid = 0;
    s_report_valid = 0;
    s_rate_conn = 0;
    s_rate_peak = 0;
    s_rate_average = 0;
    s_rate_burst = 0;
    s_clear_conn = 0;
    s_cap_conn = 0;
    s_cap_rate = 0;
    s_wake_conn = 0;
    s_wake_cause = 0;
    s_report_conn = 0;
    s_report_bytes = 0;
    s_report_more = 0;
    m_release_ready = 1;
    stall_left = 0;
    rate_queue.delete();
    clear_queue.delete();
    cap_queue.delete();
    report_queue.delete();
    for (int p = 0; p < WAKE_PORTS; p++) begin
      wake_queue[p].delete();
      wake_head_offered[p] = 0;
    end
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
  endtask

  function automatic bit busy();
    busy = (rate_queue.size() != 0) || (clear_queue.size() != 0) || (cap_queue.size() != 0) ||
        (report_queue.size() != 0);
    for (int p = 0; p < WAKE_PORTS; p++) if (wake_queue[p].size() != 0) busy = 1;
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (model_state[c] != STATE_IDLE || packets_left[c] > 0) busy = 1;
    end
  endfunction

  task automatic drain(input longint limit);
    longint start;
    start = cycle;
    while (busy() && cycle - start < limit) begin
      repeat (64) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (busy()) fail("traffic did not drain");
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (model_state[c] != STATE_IDLE) begin
        fail($sformatf("connection %0d left in state %0d", c, model_state[c]));
        break;
      end
    end
  endtask

  task automatic wait_programmed();
    while (rate_queue.size() != 0 || cap_queue.size() != 0 || clear_queue.size() != 0) begin
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
  endtask

  integer weight_min;
  integer frame_max;

  function automatic integer pick_frame();
    case ($urandom_range(
        3, 0
    ))
      0: pick_frame = 1118;
      1: pick_frame = 2142;
      2: pick_frame = 4210;
      default: pick_frame = $urandom_range(4210, 94);
    endcase
    if (pick_frame > frame_max) pick_frame = $urandom_range(frame_max, 94);
  endfunction

  // Active connections at random average rates whose sum is at most
  // LOAD of the line rate, with peaks of one to four times the average
  task automatic setup_population(input integer count, input real load, input integer packets,
                                  input integer first);
    real weight[];
    real weight_sum;
    real average;
    real peak;
    integer c;
    weight = new[count];
    weight_sum = 0.0;
    for (int k = 0; k < count; k++) begin
      weight[k] = real'($urandom_range(100, weight_min));
      weight_sum += weight[k];
    end
    for (int k = 0; k < count; k++) begin
      c = first + k;
      active[c] = 1;
      frame_bytes[c] = pick_frame();
      packets_left[c] = packets;
      average = load * LINE_RATE * weight[k] / weight_sum;
      peak = average * real'($urandom_range(4, 1));
      if (peak > LINE_RATE) peak = LINE_RATE;
      program_rate(c, average, peak, $urandom_range(3, 0) * frame_bytes[c] + $urandom_range(
                   frame_bytes[c] - 1, 0));
    end
  endtask

  task automatic start_population(input integer count, input integer first, input integer spread);
    for (int k = 0; k < count; k++) begin
      send_wake(first + k, cycle + $urandom_range(spread, 1));
    end
  endtask

  task automatic check_rate_figures();
    real measured;
    real expected;
    real error;
    integer checked;
    checked = 0;
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (active[c] && rates_fixed[c] && last_burst_release[c] > first_release[c] &&
          release_count[c] >= 3) begin
        measured = real'(bytes_before_last_burst[c]) /
            real'(last_burst_release[c] - first_release[c]);
        expected = average_of(c);
        error = (measured - expected) / expected;
        if (error < 0) error = -error;
        if (error > worst_rate_error) worst_rate_error = error;
        if (check_rates && error > 0.001) begin
          fail($sformatf("connection %0d rate %0.6f, programmed %0.6f", c, measured, expected));
        end
        checked++;
      end
    end
    $display("RESULT rate: %0d connections measured, worst error %0.6f%%", checked,
             worst_rate_error * 100.0);
  endtask

  task automatic report_figures();
    $display("RESULT releases %0d, with notice %0d", total_releases, notice_releases);
    $display("RESULT lateness: max %0.3f cycles with notice, %0.3f overall", max_late_notice,
             max_late_all);
    $display("RESULT response: max %0.3f cycles from notice to a release already due",
             max_response);
    $display("RESULT wake-up wait: max %0d cycles at the port", max_wake_wait);
    $display("RESULT wake-up wait for the connection held for release: max %0d cycles",
             max_held_wait);
    if (ready_percent >= 100 && max_wake_wait > WAKE_WAIT_LIMIT)
      fail($sformatf("a wake-up waited %0d cycles at its port, limit %0d", max_wake_wait,
                     WAKE_WAIT_LIMIT));
    if (max_held_wait > HELD_WAIT_LIMIT)
      fail($sformatf("a wake-up of the held connection waited %0d cycles, limit %0d",
                     max_held_wait, HELD_WAIT_LIMIT));
    $display(
        "RESULT lateness bins (<=0, <=1, <=2, <=4, <=8, <=16, >16): %0d %0d %0d %0d %0d %0d %0d",
        late_bins[0], late_bins[1], late_bins[2], late_bins[3], late_bins[4], late_bins[5],
        late_bins[6]);
  endtask

  // SCENARIOS
  task automatic run_rates();
    integer count;
    integer packets;
    if (!$value$plusargs("conns=%d", count)) count = 1024;
    if (!$value$plusargs("packets=%d", packets)) packets = 20;
    setup_population(count, 0.9, packets, 0);
    wait_programmed();
    start_population(count, 0, 40000);
    drain(longint'(packets) * 400000 + 400000);
    check_rate_figures();
  endtask

  task automatic run_extremes();
    // 10 Mb/s, 100 Mb/s, 1 Gb/s, 10 Gb/s and 100 Gb/s
    real rates[5] = '{0.00375, 0.0375, 0.375, 3.75, 37.5};
    integer frames[5] = '{94, 1118, 4210, 4210, 4210};
    integer counts[5] = '{8, 10, 20, 200, 400};
    for (int k = 0; k < 5; k++) begin
      active[k] = 1;
      frame_bytes[k] = frames[k];
      packets_left[k] = counts[k];
      program_rate(k, rates[k], rates[k], 0);
    end
    // A burst of four frames at the line rate over an average of 1 Gb/s
    active[5] = 1;
    frame_bytes[5] = 4210;
    packets_left[5] = 24;
    program_rate(5, 0.375, 37.5, 4 * 4210);
    wait_programmed();
    for (int k = 0; k < 6; k++) send_wake(k, cycle + $urandom_range(100, 1));
    drain(600000);
    check_rate_figures();
  endtask

  task automatic run_respecify();
    integer burst;
    integer c;
    integer action;
    setup_population(64, 0.9, 100000, 0);
    wait_programmed();
    start_population(64, 0, 2000);
    for (int step = 0; step < 300; step++) begin
      repeat ($urandom_range(1500, 200)) @(posedge clk);
      c = $urandom_range(63, 0);
      rates_fixed[c] = 0;
      action = $urandom_range(9, 0);
      if (action < 5) begin
        real average;
        average = 0.9 * LINE_RATE / 64.0 * real'($urandom_range(150, 50)) / 100.0;
        // Some bursts saturate at 262,143 bytes
        burst = ($urandom_range(9, 0) == 0) ? $urandom_range(2000000, 262144) :
            $urandom_range(3, 0) * frame_bytes[c];
        program_rate(c, average, average * real'($urandom_range(4, 1)), burst);
      end else if (action < 9) begin
        rate_item_t item;
        item.conn = c;
        item.peak = (action == 8) ? 32'hFFFF_FFFF :
            32'(longint'(UNIT * 0.9 * LINE_RATE / 64.0 * real'($urandom_range(100, 20)) / 100.0));
        cap_queue.push_back(item);
      end else begin
        clear_queue.push_back(c);
        program_rate(c, 0.3, 0.6, frame_bytes[c]);
      end
    end
    for (int k = 0; k < 64; k++) packets_left[k] = 0;
    drain(400000);
  endtask

  task automatic run_race();
    setup_population(64, 0.8, 60, 0);
    wait_programmed();
    start_population(64, 0, 1000);
    // Stall one connection for a long time, as a closed window would
    repeat (60000) @(posedge clk);
    stalled[3] = 1;
    repeat (80000) @(posedge clk);
    stalled[3] = 0;
    send_wake(3, cycle + 1);
    // A report outside service is ignored. Only a build with idle
    // connections can take one.
    for (int k = 0; k < ((CONN_COUNT > 64) ? 20 : 0); k++) begin
      report_item_t item;
      item.conn  = CONN_COUNT - 1;
      item.bytes = 4210;
      item.more  = 1;
      item.due   = cycle;
      item.stray = 1;
      report_queue.push_back(item);
      repeat ($urandom_range(3000, 100)) @(posedge clk);
    end
    // Spurious wake-ups of every kind
    for (int k = 0; k < 2000; k++) begin
      send_wake($urandom_range(63, 0), cycle + $urandom_range(100000, 1));
    end
    drain(4000000);
  endtask

  task automatic run_backpressure();
    setup_population(64, 0.9, 100, 0);
    wait_programmed();
    start_population(64, 0, 2000);
    for (int k = 0; k < 4000; k++) begin
      send_wake($urandom_range(63, 0), cycle + $urandom_range(1000000, 1));
    end
    drain(6000000);
  endtask

  // Every connection at the line rate with full frames, against a builder
  // that holds eight reports at most. The schedule runs far behind, so every
  // report reschedules a connection that is already due.
  task automatic run_held_reports();
    for (int c = 0; c < 64; c++) begin
      active[c] = 1;
      frame_bytes[c] = 4210;
      packets_left[c] = 30;
      program_rate(c, LINE_RATE, LINE_RATE, 0);
    end
    wait_programmed();
    start_population(64, 0, 4);
    drain(2000000);
  endtask

  // Clears of connections in service, as at a destroy and re-create. A
  // report may come after the clear and before the new rate, and the
  // connection has no new work until the rate is written.
  task automatic run_clear_service();
    setup_population(64, 0.9, 100000, 0);
    wait_programmed();
    start_population(64, 0, 2000);
    for (int step = 0; step < 200; step++) begin
      integer c;
      repeat ($urandom_range(1500, 200)) @(posedge clk);
      c = $urandom_range(63, 0);
      if (stalled[c]) continue;
      rates_fixed[c] = 0;
      stalled[c] = 1;
      dead[c] = 1;
      clear_queue.push_back(c);
      fork
        begin
          integer conn;
          conn = c;
          repeat ($urandom_range(400, 100)) @(posedge clk);
          program_rate(conn, 0.3, 0.6, frame_bytes[conn]);
          repeat (100) @(posedge clk);
          dead[conn] = 0;
          stalled[conn] = 0;
          send_wake(conn, cycle + 1);
        end
      join_none
    end
    for (int k = 0; k < 64; k++) packets_left[k] = 0;
    drain(400000);
  endtask

  task automatic run_reset();
    setup_population(64, 0.9, 200, 0);
    wait_programmed();
    start_population(64, 0, 2000);
    repeat ($urandom_range(90000, 50000)) @(posedge clk);

    // Reset in mid-traffic, then offer every input in the first cycle after
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    force_valid = 1;
    clear_inputs();
    model_reset();
    force_valid = 1;
    forced_reg = 1;
    s_rate_valid = 1'b1;
    s_clear_valid = 1'b1;
    s_cap_valid = 1'b1;
    s_wake_valid = {WAKE_PORTS{1'b1}};
    s_report_valid = 1'b1;
    rst <= 1'b0;
    @(posedge clk);
    while (!init_done) @(posedge clk);
    force_valid = 0;
    repeat (3) @(posedge clk);

    // Traffic again from a clean start
    setup_population(64, 0.9, 40, 0);
    wait_programmed();
    start_population(64, 0, 2000);
    drain(4000000);
  endtask

  // One fine slot holds every connection's second departure, eight or more
  // for each of its cycles, so the releases measure the rate of the slot's
  // list walk. The schedule asks for more than one release a cycle and
  // the 48 ns bound is not checked. The rate is taken from the slot's last
  // cycle on, when every entry is due, because before it an entry that the
  // walk has not reached can leave a cycle with nothing due.
  task automatic run_walk();
    integer count;
    real rate;
    real whole_rate;
    if (!$value$plusargs("conns=%d", count)) count = 128;
    for (int c = 0; c < count; c++) begin
      active[c] = 1;
      frame_bytes[c] = 94;
      packets_left[c] = 2;
      program_rate(c, 1.0, 1.0, 0);
    end
    wait_programmed();
    // Wake-ups are offered by the pacer's time, not the bench's cycle count
    crowd_base = ((longint'(time_now) + 4000) / 8) * 8;
    for (int c = 0; c < count; c++) send_wake(c, time_now + $urandom_range(count / 2, 1));
    drain(100000);
    whole_rate = (crowd_count > 1) ? real'(crowd_count - 1) / real'(crowd_last - crowd_first) : 0.0;
    rate = (crowd_late_count > 1) ?
        real'(crowd_late_count - 1) / real'(crowd_last - crowd_late_first) : 0.0;
    $display(
        "RESULT walk: %0d releases from one fine slot in %0d cycles (%0.3f a cycle), %0d of them once all were due, %0.3f releases a cycle, the last %0.0f cycles after its departure",
        crowd_count, crowd_last - crowd_first + 1, whole_rate, crowd_late_count, rate,
        crowd_max_late);
    if (crowd_count != count)
      fail($sformatf("%0d of %0d crowded releases seen", crowd_count, count));
    if (rate < WALK_RATE_MIN)
      fail($sformatf("walk rate %0.3f releases a cycle, target %0.1f", rate, WALK_RATE_MIN));
  endtask

  // Enable is clear while the population is woken, then cleared in
  // mid-traffic for 500 to 40,000 cycles and once for 300,000, with clears
  // and rate writes that must complete meanwhile. The pacer's time must
  // stand still, so the model checks every release against the same
  // schedule in pacer time.
  task automatic disable_for(input integer cycles);
    longint time_before;
    enable <= 1'b0;
    repeat (2) @(posedge clk);
    time_before = time_now;
    for (int k = 0; k < 3; k++) begin
      integer c;
      c = $urandom_range(63, 0);
      rates_fixed[c] = 0;
      clear_queue.push_back(c);
      program_rate(c, 3.0, 6.0, frame_bytes[c]);
    end
    repeat (cycles) @(posedge clk);
    if (rate_queue.size() != 0 || clear_queue.size() != 0)
      fail("a clear or rate write waited for enable");
    if (time_now != time_before)
      fail($sformatf("pacer time moved by %0d with enable clear", time_now - time_before));
    enable <= 1'b1;
  endtask

  task automatic run_enable();
    enable <= 1'b0;
    weight_min = 50;
    setup_population(64, 0.9, 100, 0);
    wait_programmed();
    start_population(64, 0, 2000);
    repeat (20000) @(posedge clk);
    if (total_releases != 0) fail($sformatf("%0d releases before enable was set", total_releases));
    enable <= 1'b1;
    for (int k = 0; k < 12; k++) begin
      repeat ($urandom_range(20000, 3000)) @(posedge clk);
      disable_for((k == 6) ? 300000 : $urandom_range(40000, 500));
    end
    drain(6000000);
    $display("RESULT enable: %0d releases in the first cycle of a stop, %0d enabled cycles",
             disabled_releases, time_now);
  endtask

  // MAIN
  initial begin
    cycle = 0;
    errors = 0;
    total_releases = 0;
    notice_releases = 0;
    max_late_notice = 0.0;
    max_late_all = 0.0;
    max_response = 0.0;
    max_wake_wait = 0;
    max_held_wait = 0;
    max_cleared_wait = 0;
    for (int p = 0; p < WAKE_PORTS; p++) held_wait[p] = 0;
    worst_rate_error = 0.0;
    for (int k = 0; k < 7; k++) late_bins[k] = 0;
    crowd_base = -1;
    disabled_releases = 0;
    crowd_first = 0;
    crowd_last = 0;
    crowd_count = 0;
    crowd_late_count = 0;
    crowd_late_first = 0;
    crowd_max_late = 0.0;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    if (!$value$plusargs("trace=%d", trace_conn)) trace_conn = -1;
    if (!$value$plusargs("weight_min=%d", weight_min)) weight_min = 10;
    if (!$value$plusargs("frame_max=%d", frame_max)) frame_max = 4210;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rates";
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 20000000;
    void'($urandom(seed_value));
    check_tolerance = 1;
    check_rates = 1;
    report_limit = 0;
    ready_percent = 100;
    long_stall_percent = 0;
    report_delay_max = 30;
    more_percent = 100;
    echo_wake_percent = 0;
    force_valid = 0;
    forced_reg = 0;
    clear_inputs();
    model_reset();
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    wait_init();
    @(posedge clk);

    case (test_name)
      "rates": run_rates();
      "extremes": run_extremes();
      "respecify": run_respecify();
      "race": begin
        more_percent = 60;
        echo_wake_percent = 30;
        run_race();
      end
      "backpressure": begin
        check_tolerance = 0;
        ready_percent = 60;
        long_stall_percent = 5;
        more_percent = 80;
        echo_wake_percent = 30;
        run_backpressure();
      end
      "held_reports": begin
        check_tolerance = 0;
        report_limit = 8;
        report_delay_max = 70;
        run_held_reports();
      end
      "clear_service": begin
        report_delay_max = 300;
        run_clear_service();
      end
      "reset": run_reset();
      "walk": begin
        check_tolerance = 0;
        run_walk();
      end
      "enable": begin
        more_percent = 80;
        echo_wake_percent = 30;
        run_enable();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    report_figures();
    $display("RESULT wait after the report of a connection cleared in service: max %0d cycles",
             max_cleared_wait);
    if (max_cleared_wait > CLEARED_WAIT_LIMIT)
      fail($sformatf(
           "a connection cleared in service waited %0d cycles for its release, limit %0d",
           max_cleared_wait,
           CLEARED_WAIT_LIMIT
           ));
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $display("TEST PASSED");
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

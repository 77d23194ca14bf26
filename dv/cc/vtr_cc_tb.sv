// Unit testbench of congestion control against a reference model.
`include "vtr_defs.vh"

module vtr_cc_tb;

`ifdef CC_TB_FULL
  localparam CONN_COUNT = 4096;
  localparam TICK_CYCLES = 8;
`else
  localparam CONN_COUNT = 16;
  localparam TICK_CYCLES = 32;
`endif
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam RATE_W = `VTR_RATE_W;
  localparam longint RATE_FLOOR = 62915;
  localparam longint RATE_LINE = 64'd629145600;  // 37.5 bytes per cycle, 100 Gb/s
  localparam QUIET_BEFORE = 24;  // cycles kept free of commands before a sweep

  // DUT
  logic              clk;
  logic              rst;
  logic              s_rate_valid;
  logic              s_rate_ready;
  logic [CONN_W-1:0] s_rate_conn;
  logic [RATE_W-1:0] s_rate_peak;
  logic              s_ecn_valid;
  logic              s_ecn_ready;
  logic [CONN_W-1:0] s_ecn_conn;
  logic [       7:0] s_rate_gen;
  logic [       7:0] s_ecn_gen;
  logic [      15:0] cfg_decrease_factor;
  logic [      15:0] cfg_decrease_interval;
  logic [RATE_W-1:0] cfg_increase_step;
  logic [      15:0] cfg_increase_period;
  logic              m_cap_valid;
  logic              m_cap_ready;
  logic [CONN_W-1:0] m_cap_conn;
  logic [RATE_W-1:0] m_cap_rate;
  logic              init_done;
  logic              stat_decrease;

  vtr_cc #(
      .CONN_COUNT (CONN_COUNT),
      .TICK_CYCLES(TICK_CYCLES)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .s_rate_valid         (s_rate_valid),
      .s_rate_ready         (s_rate_ready),
      .s_rate_conn          (s_rate_conn),
      .s_rate_peak          (s_rate_peak),
      .s_rate_gen           (s_rate_gen),
      .s_ecn_valid          (s_ecn_valid),
      .s_ecn_ready          (s_ecn_ready),
      .s_ecn_conn           (s_ecn_conn),
      .s_ecn_gen            (s_ecn_gen),
      .cfg_decrease_factor  (cfg_decrease_factor),
      .cfg_decrease_interval(cfg_decrease_interval),
      .cfg_increase_step    (cfg_increase_step),
      .cfg_increase_period  (cfg_increase_period),
      .m_cap_valid          (m_cap_valid),
      .m_cap_ready          (m_cap_ready),
      .m_cap_conn           (m_cap_conn),
      .m_cap_rate           (m_cap_rate),
      .init_done            (init_done),
      .stat_decrease        (stat_decrease)
  );

  // REFERENCE MODEL
  longint rate              [CONN_COUNT];
  longint peak              [CONN_COUNT];
  bit     decreased         [CONN_COUNT];
  longint last_decrease     [CONN_COUNT];
  longint expected          [CONN_COUNT] [$];

  longint cycle;
  longint model_tick;
  int     tick_phase;
  int     ticks_to_sweep;
  longint sweep_quiet_until;
  int     errors;
  int     caps;
  int     decreases;
  int     gen               [CONN_COUNT];  // set by every rate command
  int     echo_count;
  int     stale_echoes;
  int     lowered;
  int     stat_pulses;
  int     suppressed;
  int     floor_hits;
  int     increases;
  int     peak_hits;
  int     sweeps;
  int     seed;
  int     ready_percent;
  bit     ready_forced;
  string  scenario;

  function automatic void fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  task automatic model_reset();
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      rate[conn]      = 0;
      peak[conn]      = 0;
      decreased[conn] = 1'b0;
      gen[conn]       = 0;
      expected[conn].delete();
    end
    model_tick     = 0;
    tick_phase     = 0;
    ticks_to_sweep = 0;
  endtask

  function automatic int period_ticks();
    return (cfg_increase_period == 0) ? 1 : int'(cfg_increase_period);
  endfunction

  task automatic model_echo(input int conn);
    if (!decreased[conn] || (model_tick - last_decrease[conn] >= longint'(cfg_decrease_interval))) begin
      longint reduced;
      longint floor_limit;
      longint next;
      reduced     = (rate[conn] * longint'(cfg_decrease_factor)) >> 16;
      floor_limit = (rate[conn] < RATE_FLOOR) ? rate[conn] : RATE_FLOOR;
      next        = (reduced < floor_limit) ? floor_limit : reduced;
      if (next == floor_limit && floor_limit == RATE_FLOOR) floor_hits++;
      decreased[conn]     = 1'b1;
      last_decrease[conn] = model_tick;
      decreases++;
      if (next != rate[conn]) begin
        lowered++;
        rate[conn] = next;
        expected[conn].push_back(next);
      end
    end else begin
      suppressed++;
    end
  endtask

  task automatic model_sweep();
    sweeps++;
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      if (rate[conn] < peak[conn]) begin
        longint raised;
        raised = rate[conn] + longint'(cfg_increase_step);
        if (raised >= peak[conn]) begin
          raised = peak[conn];
          peak_hits++;
        end
        rate[conn] = raised;
        expected[conn].push_back(raised);
        increases++;
      end
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      model_reset();
    end else begin
      if (m_cap_valid && m_cap_ready) begin
        int conn;
        conn = int'(m_cap_conn);
        caps++;
        if (expected[conn].size() == 0) begin
          fail($sformatf("unexpected cap %0d for conn %0d", m_cap_rate, conn));
        end else begin
          longint want;
          want = expected[conn].pop_front();
          if (longint'(m_cap_rate) != want) begin
            fail($sformatf("conn %0d cap %0d, expected %0d", conn, m_cap_rate, want));
          end
        end
      end
      if (s_rate_valid && s_rate_ready) begin
        int conn;
        conn = int'(s_rate_conn);
        if (!init_done) fail("rate accepted during initialization");
        if (cycle < sweep_quiet_until) fail("rate accepted inside a sweep window");
        gen[conn]       = int'(s_rate_gen);
        rate[conn]      = longint'(s_rate_peak);
        peak[conn]      = longint'(s_rate_peak);
        decreased[conn] = 1'b0;
        expected[conn].push_back(longint'(s_rate_peak));
      end
      if (s_ecn_valid && s_ecn_ready) begin
        if (!init_done) fail("echo accepted during initialization");
        if (cycle < sweep_quiet_until) fail("echo accepted inside a sweep window");
        // An echo of another generation changes nothing
        if (int'(s_ecn_gen) != gen[int'(s_ecn_conn)]) stale_echoes++;
        else model_echo(int'(s_ecn_conn));
      end

      // Tick and sweep schedule
      if (init_done) begin
        if (tick_phase == TICK_CYCLES - 1) begin
          tick_phase = 0;
          model_tick++;
          ticks_to_sweep++;
          if (ticks_to_sweep >= period_ticks()) begin
            ticks_to_sweep = 0;
            model_sweep();
            sweep_quiet_until = cycle + CONN_COUNT + 64;
          end
        end else begin
          tick_phase++;
        end
      end
    end
  end

  // Cycles until the next sweep starts, or a large number when none is near
  function automatic longint cycles_to_sweep();
    longint ticks_left;
    ticks_left = period_ticks() - ticks_to_sweep - 1;
    return ticks_left * TICK_CYCLES + (TICK_CYCLES - tick_phase);
  endfunction

  // DRIVERS
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Backpressure is lifted around each sweep, so stalled commands never
  // reach a sweep window.
  always @(posedge clk) begin
    ready_forced = (cycles_to_sweep() < 2 * QUIET_BEFORE) || (cycle < sweep_quiet_until);
    m_cap_ready <= ready_forced || ($urandom_range(99) < ready_percent);
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Commands are held back from the cycles around a sweep.
  task automatic wait_quiet();
    while ((cycles_to_sweep() < QUIET_BEFORE) || (cycle < sweep_quiet_until)) begin
      @(negedge clk);
    end
  endtask

  task automatic echo(input int conn);
    wait_quiet();
    s_ecn_valid = 1'b1;
    s_ecn_conn  = conn[CONN_W-1:0];
    // Every eleventh echo is stale, chosen without a random draw
    s_ecn_gen   = 8'(gen[conn] + (echo_count % 11 == 10));
    echo_count++;
    #1;
    while (!s_ecn_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_ecn_valid = 1'b0;
  endtask

  task automatic program_rate(input int conn, input longint value);
    wait_quiet();
    s_rate_valid = 1'b1;
    s_rate_conn  = conn[CONN_W-1:0];
    s_rate_peak  = value[RATE_W-1:0];
    s_rate_gen   = 8'(gen[conn] + 1);
    #1;
    while (!s_rate_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_rate_valid = 1'b0;
  endtask

  function automatic longint draw_peak();
    int pick;
    pick = $urandom_range(99);
    if (pick < 20) return RATE_LINE;
    if (pick < 40) return RATE_FLOOR + $urandom_range(200000);
    if (pick < 45) return RATE_FLOOR - $urandom_range(1000);
    return $urandom_range(32'd629145600, 32'd100000);
  endfunction

  task automatic program_all();
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      program_rate(conn, draw_peak());
    end
  endtask

  task automatic random_traffic(input int operations);
    int focus;
    focus = $urandom_range(CONN_COUNT - 1);
    for (int index = 0; index < operations; index++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 2) begin
        program_rate($urandom_range(CONN_COUNT - 1), draw_peak());
      end else if (pick < 40) begin
        // Back-to-back echoes on one connection
        echo(focus);
        echo(focus);
        if ($urandom_range(3) == 0) focus = $urandom_range(CONN_COUNT - 1);
      end else begin
        echo($urandom_range(CONN_COUNT - 1));
      end
      if ($urandom_range(1)) wait_cycles($urandom_range(TICK_CYCLES * 2));
    end
  endtask

  // Every cap still owed must come out once traffic stops.
  task automatic drain();
    bit busy;
    int rounds;
    rounds = 0;
    do begin
      wait_cycles(64);
      busy = 1'b0;
      for (int conn = 0; conn < CONN_COUNT; conn++) begin
        if (expected[conn].size() != 0) busy = 1'b1;
      end
      rounds++;
    end while (busy && (rounds < 1000));
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      if (expected[conn].size() != 0) begin
        fail($sformatf("conn %0d still owes %0d caps", conn, expected[conn].size()));
      end
    end
  endtask

  // MAIN
  initial begin
    int operations;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;
    void'($urandom(seed));
    cycle                 = 0;
    errors                = 0;
    caps                  = 0;
    decreases             = 0;
    echo_count            = 0;
    stale_echoes          = 0;
    s_rate_gen            = '0;
    s_ecn_gen             = '0;
    lowered               = 0;
    stat_pulses           = 0;
    suppressed            = 0;
    floor_hits            = 0;
    increases             = 0;
    peak_hits             = 0;
    sweeps                = 0;
    sweep_quiet_until     = 0;
    rst                   = 1'b1;
    s_rate_valid          = 1'b0;
    s_rate_conn           = '0;
    s_rate_peak           = '0;
    s_ecn_valid           = 1'b0;
    s_ecn_conn            = '0;
    cfg_decrease_factor   = 16'(32768 + $urandom_range(16384));
    cfg_decrease_interval = 16'($urandom_range(3));
    cfg_increase_step     = 32'($urandom_range(2000000, 20000));
    cfg_increase_period   = (CONN_COUNT > 64) ? 16'd1200 : 16'(8 + $urandom_range(8));
    m_cap_ready           = 1'b0;
    model_reset();
    wait_cycles(5);
    rst = 1'b0;

    // Offered in the first cycle after reset, taken only after the sweep
    program_rate(0, RATE_LINE);
    wait (init_done);
    wait_cycles(1);

    operations = (CONN_COUNT > 64) ? 6000 : 4000;
    case (scenario)
      "random": begin
        program_all();
        random_traffic(operations);
      end
      "reset": begin
        program_all();
        random_traffic(operations / 2);
        rst = 1'b1;
        wait_cycles(3);
        rst = 1'b0;
        program_rate(1, RATE_LINE);
        wait (init_done);
        program_all();
        random_traffic(operations / 2);
      end
      "floor": begin
        cfg_decrease_factor   = 16'd8192;
        cfg_decrease_interval = 16'd0;
        program_all();
        random_traffic(operations);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    // Stop traffic and let the sweeps lift every rate back to its peak
    repeat (8) begin
      wait_cycles(period_ticks() * TICK_CYCLES);
    end
    drain();

    $display("scenario %s: factor %0d interval %0d step %0d period %0d", scenario,
             cfg_decrease_factor, cfg_decrease_interval, cfg_increase_step, cfg_increase_period);
    $display(
        "%0d caps, %0d decreases, %0d suppressed, %0d at floor, %0d increases, %0d to peak, %0d sweeps",
        caps, decreases, suppressed, floor_hits, increases, peak_hits, sweeps);
    if (decreases == 0 || increases == 0 || peak_hits == 0) fail("a rule was never exercised");
    $display("%0d decrease pulses, %0d rate decreases in the model, %0d stale echoes", stat_pulses,
             lowered, stale_echoes);
    if (stale_echoes == 0) fail("no stale echo was sent");
    if (scenario != "reset" && stat_pulses != lowered)
      fail($sformatf("%0d decrease pulses, %0d decreases lowered the rate", stat_pulses, lowered));
    if (cfg_decrease_interval != 0 && suppressed == 0) fail("no echo was suppressed");
    if (scenario == "floor" && floor_hits == 0) fail("the floor was never reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (!rst && stat_decrease) stat_pulses++;
  end

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 64'd20000000;
    wait (cycle >= limit);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule

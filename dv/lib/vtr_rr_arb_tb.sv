// Arbiter testbench: multi-beat requesters against a reference model, and
// fairness with every requester busy.
module vtr_rr_arb_tb;

  localparam int N = 5;
  localparam int INDEX_WIDTH = $clog2(N);
  localparam int MAX_BEATS = 4;
  localparam int PHASE_CYCLES = 1000;
  localparam int PHASE_COUNT = 12;
  localparam int WATCHDOG_CYCLES = 14000;

  // PHASES
  localparam int PHASE_SATURATED = 0;
  localparam int PHASE_RANDOM = 1;
  localparam int PHASE_GAPS = 2;

  logic                          clk;
  logic                          rst;
  logic        [          N-1:0] request;
  logic                          accept;
  logic                          lock;
  logic        [          N-1:0] grant;
  logic        [INDEX_WIDTH-1:0] grant_index;
  logic                          grant_valid;

  int unsigned                   seed;
  logic        [           31:0] rng;
  int                            phase;
  int                            errors;
  int                            cycle;
  logic                          ready;
  int                            beats_left    [N];
  logic                          gap           [N];
  int                            packets_done  [N];
  int                            saturated_done[N];

  // Reference model state
  int                            model_last;
  logic                          model_locked;
  logic                          model_pending;
  int                            model_held;

  vtr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .accept     (accept),
      .lock       (lock),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL: %s", what);
    end
  endtask

  function automatic int expected_winner();
    if (model_locked) begin
      return request[model_held] ? model_held : -1;
    end
    if (model_pending && request[model_held]) begin
      return model_held;
    end
    for (int k = 1; k <= N; k++) begin
      int index = (model_last + k) % N;
      if (request[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  // REQUESTERS
  // A requester asks while it has beats left, except in the gap phase where
  // a packet already started can pause for a cycle.
  always @* begin
    for (int i = 0; i < N; i++) begin
      request[i] = (beats_left[i] != 0) && !gap[i];
    end
    accept = grant_valid && ready;
    lock   = grant_valid && (beats_left[grant_index] > 1);
  end

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // CHECK AND DRIVE
  always @(posedge clk) begin
    int expected;
    if (rst) begin
      model_last    = N - 1;
      model_locked  = 1'b0;
      model_pending = 1'b0;
      model_held    = 0;
      for (int i = 0; i < N; i++) begin
        beats_left[i] <= 0;
        gap[i]        <= 1'b0;
      end
      ready <= 1'b0;
    end else begin
      expected = expected_winner();
      if (expected < 0) begin
        if (grant_valid) begin
          fail($sformatf("grant %b, expected none", grant));
        end
      end else if (!grant_valid || int'(grant_index) != expected || grant != (N'(1) << expected)) begin
        fail($sformatf("grant %b index %0d, expected %0d", grant, grant_index, expected));
      end

      // Model update
      if (accept) begin
        if (lock) begin
          model_locked = 1'b1;
          model_held   = int'(grant_index);
        end else begin
          model_locked = 1'b0;
          model_last   = int'(grant_index);
        end
        model_pending = 1'b0;
      end else if (!model_locked) begin
        model_pending = grant_valid;
        model_held    = int'(grant_index);
      end

      // Requesters advance
      for (int i = 0; i < N; i++) begin
        int beats;
        beats = beats_left[i];
        if (accept && int'(grant_index) == i) begin
          beats = beats - 1;
          if (beats == 0) begin
            packets_done[i]++;
            if (phase == PHASE_SATURATED) begin
              saturated_done[i]++;
            end
          end
        end
        rng = xorshift(rng);
        if (beats == 0 && (phase == PHASE_SATURATED || rng % 100 < 30)) begin
          rng   = xorshift(rng);
          beats = 1 + rng % MAX_BEATS;
        end
        beats_left[i] <= beats;
        rng = xorshift(rng);
        gap[i] <= (phase == PHASE_GAPS) && (beats != 0) && (beats < MAX_BEATS) && (rng % 100 < 25);
      end
      rng = xorshift(rng);
      ready <= (phase == PHASE_SATURATED) ? (rng % 100 < 80) : (rng % 100 < 60);
    end
  end

  // SEQUENCE
  initial begin
    int low;
    int high;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("vtr_rr_arb_tb seed %0d", seed);
    rng    = 32'h7f4a7c15 ^ seed;
    errors = 0;
    for (int i = 0; i < N; i++) begin
      packets_done[i]   = 0;
      saturated_done[i] = 0;
      beats_left[i]     = 0;
      gap[i]            = 1'b0;
    end
    rst   = 1'b1;
    ready = 1'b0;
    phase = PHASE_SATURATED;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    for (int p = 0; p < PHASE_COUNT; p++) begin
      phase <= p % 3;
      if (p % 4 == 3) begin
        repeat ((seed + p) % 13) @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        rst <= 1'b0;
      end
      repeat (PHASE_CYCLES) @(posedge clk);
    end

    // VERDICT
    // With every requester busy the packet counts may differ by the one
    // round in progress at each phase boundary.
    low  = saturated_done[0];
    high = saturated_done[0];
    for (int i = 0; i < N; i++) begin
      $display("requester %0d: %0d packets, %0d while saturated", i, packets_done[i],
               saturated_done[i]);
      if (saturated_done[i] < low) low = saturated_done[i];
      if (saturated_done[i] > high) high = saturated_done[i];
    end
    if (high - low > PHASE_COUNT / 3 + 1) begin
      fail($sformatf("unfair shares while saturated: %0d to %0d", low, high));
    end
    if (low < 100) begin
      fail($sformatf("too few packets while saturated: %0d", low));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

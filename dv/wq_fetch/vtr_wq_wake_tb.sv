// Random bench of the wake-up queue against a reference model, with its rate and resets.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_wake_tb;

  localparam CONN_COUNT = 128;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam SEGMENT = 400;
  localparam SEGMENTS = 60;
  localparam RATE_CYCLES = 4000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5 clk = ~clk;

  int errors = 0;
  int checks = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                   wake_valid = 1'b0;
  logic                   wake_ready;
  logic [     CONN_W-1:0] wake_conn = '0;
  logic [`VTR_WAKE_W-1:0] wake_cause = '0;
  logic                   out_valid;
  logic                   out_ready = 1'b0;
  logic [     CONN_W-1:0] out_conn;
  logic [`VTR_WAKE_W-1:0] out_cause;

  vtr_wq_wake #(
      .CONN_COUNT(CONN_COUNT)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wake_valid),
      .s_ready(wake_ready),
      .s_conn (wake_conn),
      .s_cause(wake_cause),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_conn (out_conn),
      .m_cause(out_cause)
  );

  // ==========================================================================
  // REFERENCE
  // ==========================================================================

  // Each connection waits once, with the cause it was queued with. A
  // wake-up merges into an entry that leaves in the same cycle.
  bit wake_queued[CONN_COUNT];
  int wake_order[$];
  int wake_causes[$];

  function automatic void ref_clear();
    for (int c = 0; c < CONN_COUNT; c++) wake_queued[c] = 1'b0;
    wake_order.delete();
    wake_causes.delete();
  endfunction

  // ==========================================================================
  // STIMULUS CONTROL
  // ==========================================================================

  int wake_percent = 0;
  int pop_percent = 0;
  int hot_mode = 0;  // 0 any connection, 1 two connections of one row, 2 one connection
  int hot_conn = 0;

  int taken = 0;
  int pops = 0;
  int merged = 0;
  int same_conn = 0;
  int same_row = 0;
  int first_cycle_checks = 0;
  bit after_reset = 1'b0;
  int last_conn = -1;

  function automatic int pick_conn();
    case (hot_mode)
      1: return (hot_conn & ~1) | ($urandom % 2);
      2: return hot_conn;
      default: return $urandom % CONN_COUNT;
    endcase
  endfunction

  // ==========================================================================
  // MODEL AND CHECKS
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst) begin
      int c;
      c = int'(wake_conn);
      if (wake_valid && !wake_ready) fail("wake-up refused");
      if (out_valid && (wake_order.size() == 0 || int'(out_conn) != wake_order[0]))
        fail($sformatf(
             "conn %0d offered, model head %0d", out_conn, wake_order.size() ? wake_order[0] : -1));

      if (wake_valid && wake_ready) begin
        taken++;
        if (after_reset) first_cycle_checks++;
        if (c == last_conn) same_conn++;
        else if (last_conn >= 0 && (c / 32) == (last_conn / 32)) same_row++;
        last_conn = c;
        if (!wake_queued[c]) begin
          wake_queued[c] = 1'b1;
          wake_order.push_back(c);
          wake_causes.push_back(int'(wake_cause));
        end else begin
          merged++;
        end
      end else begin
        last_conn = -1;
      end
      after_reset = 1'b0;

      if (out_valid && out_ready) begin
        checks++;
        pops++;
        if (wake_order.size() != 0) begin
          int head;
          int cause;
          head  = wake_order.pop_front();
          cause = wake_causes.pop_front();
          if (out_cause != `VTR_WAKE_W'(cause))
            fail($sformatf("wake-up conn %0d cause %0d, expected %0d", out_conn, out_cause, cause));
          wake_queued[head] = 1'b0;
        end
      end

      wake_valid <= ($urandom % 100) < wake_percent;
      wake_conn  <= CONN_W'(pick_conn());
      wake_cause <= `VTR_WAKE_W'($urandom);
      out_ready  <= ($urandom % 100) < pop_percent;
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================

  task automatic reset_and_check(input int cycles);
    @(posedge clk);
    rst <= 1'b1;
    wake_percent = 0;
    pop_percent  = 0;
    wake_valid <= 1'b0;
    out_ready  <= 1'b0;
    repeat (cycles) @(posedge clk);
    ref_clear();
    rst <= 1'b0;
    wake_valid <= 1'b1;
    wake_conn <= CONN_W'($urandom % CONN_COUNT);
    wake_cause <= `VTR_WAKE_W'($urandom);
    after_reset = 1'b1;
    #0.1;
    if (out_valid) fail("wake-up offered in the first cycle after reset");
    if (!wake_ready) fail("wake-up refused in the first cycle after reset");
  endtask

  task automatic drain();
    wake_percent = 0;
    pop_percent  = 100;
    repeat (4 * CONN_COUNT) @(posedge clk);
    if (wake_order.size() != 0) fail($sformatf("%0d connections still waiting", wake_order.size()));
    if (out_valid) fail("wake-up offered with none waiting");
  endtask

  initial begin
    static int rates[3] = '{30, 70, 100};
    static int pop_rates[3] = '{10, 50, 100};
    int unsigned seed;
    int start_taken;
    int start_pops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset from an unknown RAM state
    repeat (4) @(posedge clk);
    reset_and_check(4);

    // Random traffic in segments, with two resets in mid-traffic
    for (int s = 0; s < SEGMENTS; s++) begin
      wake_percent = rates[$urandom%3];
      pop_percent = pop_rates[$urandom%3];
      hot_mode = $urandom % 3;
      hot_conn = $urandom % CONN_COUNT;
      if (s == SEGMENTS / 3 || s == 2 * SEGMENTS / 3) begin
        repeat ($urandom % SEGMENT) @(posedge clk);
        reset_and_check(1 + $urandom % 3);
        wake_percent = rates[$urandom%3];
        pop_percent  = pop_rates[$urandom%3];
      end
      repeat (SEGMENT) @(posedge clk);
    end
    drain();

    // Rate: a wake-up in every cycle to any connection
    hot_mode = 0;
    pop_percent = 100;
    wake_percent = 100;
    @(posedge clk);
    start_taken = taken;
    start_pops  = pops;
    repeat (RATE_CYCLES) @(posedge clk);
    wake_percent = 0;
    $display("wake-up rate: %0d taken in %0d cycles (%.3f per cycle), %0d pops meanwhile",
             taken - start_taken, RATE_CYCLES, real'(taken - start_taken) / RATE_CYCLES,
             pops - start_pops);
    if (taken - start_taken != RATE_CYCLES) fail("wake-ups were not taken one a cycle");
    drain();

    $display("checks %0d, wake-ups %0d, merged %0d, pops %0d", checks, taken, merged, pops);
    $display("back to back: %0d on one connection, %0d on one row", same_conn, same_row);
    $display("first-cycle operations after reset checked: %0d", first_cycle_checks);
    if (same_conn == 0 || same_row == 0 || merged == 0) fail("a hazard case was not reached");
    if (first_cycle_checks < 3) fail("first cycle after reset not exercised");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

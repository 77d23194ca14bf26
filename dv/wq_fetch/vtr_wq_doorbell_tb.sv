// Random bench of the doorbell capture against a reference model, with its rate and resets.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_doorbell_tb;

  localparam CONN_COUNT = 64;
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

  logic              db_valid = 1'b0;
  logic              db_ready;
  logic              db_recv = 1'b0;
  logic [CONN_W-1:0] db_conn = '0;
  logic [      15:0] db_index = '0;
  logic              pend_valid;
  logic              pend_ready = 1'b0;
  logic [CONN_W-1:0] pend_conn;
  logic              pend_send;
  logic              pend_recv;
  logic [      15:0] pend_send_index;
  logic [      15:0] pend_recv_index;
  logic              drop_valid = 1'b0;
  logic [CONN_W-1:0] drop_conn = '0;
  logic              drop_send;
  logic              drop_recv;

  vtr_wq_doorbell #(
      .CONN_COUNT(CONN_COUNT)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .s_db_valid  (db_valid),
      .s_db_ready  (db_ready),
      .s_db_recv   (db_recv),
      .s_db_conn   (db_conn),
      .s_db_index  (db_index),
      .m_valid     (pend_valid),
      .m_ready     (pend_ready),
      .m_conn      (pend_conn),
      .m_send      (pend_send),
      .m_recv      (pend_recv),
      .m_send_index(pend_send_index),
      .m_recv_index(pend_recv_index),
      .drop_valid  (drop_valid),
      .drop_conn   (drop_conn),
      .drop_send   (drop_send),
      .drop_recv   (drop_recv)
  );

  // ==========================================================================
  // REFERENCE
  // ==========================================================================

  // The latest index of each ring not yet acted on, and the connections
  // waiting, each once, in the order of their first doorbell.
  bit        ref_pending       [CONN_COUNT] [2];
  bit [15:0] ref_index         [CONN_COUNT] [2];
  bit        ref_queued        [CONN_COUNT];
  int        ref_order         [         $];
  bit        popped_reg = 1'b0;
  int        popped_conn;
  bit        popped_flags      [         2];
  bit [15:0] popped_index      [         2];

  function automatic void ref_clear();
    for (int c = 0; c < CONN_COUNT; c++) begin
      ref_pending[c][0] = 1'b0;
      ref_pending[c][1] = 1'b0;
      ref_queued[c] = 1'b0;
    end
    ref_order.delete();
    popped_reg = 1'b0;
  endfunction

  // ==========================================================================
  // STIMULUS CONTROL
  // ==========================================================================

  int db_percent = 0;  // doorbell offered in this share of cycles
  int pop_percent = 0;
  int hot_mode = 0;  // 0 any connection, 1 two connections of one row, 2 one connection
  bit drops_on = 1'b0;
  int hot_conn = 0;

  int taken = 0;
  int offered_cycles = 0;
  int pops = 0;
  int drops = 0;
  int drops_set = 0;
  int same_conn = 0;
  int same_row = 0;
  int collisions = 0;
  int first_cycle_checks = 0;

  bit drop_armed = 1'b0;
  bit quiet_since_drop = 1'b1;
  int last_drop_row = -1;
  int merged_drops = 0;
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
    if (rst) begin
      popped_reg = 1'b0;
    end else begin
      bit pop;
      bit capture;
      int c;
      bit r;
      pop = pend_valid && pend_ready;
      capture = db_valid && db_ready;
      c = int'(db_conn);
      r = db_recv;

      if (db_valid) offered_cycles++;
      if (db_valid && !db_ready) fail("doorbell refused");
      if (capture) begin
        taken++;
        if (c == last_conn) same_conn++;
        else if (last_conn >= 0 && (c / 16) == (last_conn / 16)) same_row++;
        last_conn = c;
      end else begin
        last_conn = -1;
      end

      // Indices of the last pop, one cycle on
      if (popped_reg) begin
        checks++;
        if (popped_flags[0] && pend_send_index != popped_index[0])
          fail($sformatf(
               "conn %0d send index %h, expected %h", popped_conn, pend_send_index, popped_index[0]
               ));
        if (popped_flags[1] && pend_recv_index != popped_index[1])
          fail($sformatf(
               "conn %0d receive index %h, expected %h",
               popped_conn,
               pend_recv_index,
               popped_index[1]
               ));
      end
      popped_reg = 1'b0;

      // The head is offered only while the model has a connection waiting.
      if (pend_valid && (ref_order.size() == 0 || int'(pend_conn) != ref_order[0]))
        fail($sformatf(
             "conn %0d offered, model head %0d", pend_conn, ref_order.size() ? ref_order[0] : -1));

      if (drop_valid) begin
        checks++;
        drops++;
        if (drop_send || drop_recv) drops_set++;
        if (after_reset) first_cycle_checks++;
        if (drop_send != ref_pending[drop_conn][0] || drop_recv != ref_pending[drop_conn][1])
          fail($sformatf(
               "drop of conn %0d shows %b%b, expected %b%b",
               drop_conn,
               drop_send,
               drop_recv,
               ref_pending[drop_conn][0],
               ref_pending[drop_conn][1]
               ));
        ref_pending[drop_conn][0] = 1'b0;
        ref_pending[drop_conn][1] = 1'b0;
      end

      if (pop) begin
        int head;
        checks++;
        pops++;
        if (ref_order.size() != 0) begin
          head = ref_order.pop_front();
          if (capture && c == head) begin
            collisions++;
            ref_pending[head][r] = 1'b1;
            ref_index[head][r] = db_index;
            capture = 1'b0;
          end
          if (pend_send != ref_pending[head][0] || pend_recv != ref_pending[head][1])
            fail($sformatf(
                 "conn %0d flags %b%b, expected %b%b",
                 head,
                 pend_send,
                 pend_recv,
                 ref_pending[head][0],
                 ref_pending[head][1]
                 ));
          popped_reg = 1'b1;
          popped_conn = head;
          popped_flags[0] = ref_pending[head][0];
          popped_flags[1] = ref_pending[head][1];
          popped_index[0] = ref_index[head][0];
          popped_index[1] = ref_index[head][1];
          ref_pending[head][0] = 1'b0;
          ref_pending[head][1] = 1'b0;
          ref_queued[head] = 1'b0;
        end
      end

      if (capture) begin
        if (after_reset) first_cycle_checks++;
        ref_pending[c][r] = 1'b1;
        ref_index[c][r]   = db_index;
        if (!ref_queued[c]) begin
          ref_queued[c] = 1'b1;
          ref_order.push_back(c);
        end
      end
      after_reset = 1'b0;

      // Doorbells
      if (!db_valid) quiet_since_drop = 1'b1;
      if (drop_valid) quiet_since_drop = 1'b0;
      db_valid <= ($urandom % 100) < db_percent;
      db_recv  <= 1'($urandom % 2);
      db_conn  <= CONN_W'(pick_conn());
      db_index <= 16'($urandom);

      // The engine never drops in the cycle it pops, holds the connection in
      // the cycle before a drop, and leaves a cycle with no doorbell between
      // two drops of different rows.
      begin
        bit take;
        bit drop;
        bit same_row_drop;
        take = ($urandom % 100) < pop_percent;
        same_row_drop = (int'(drop_conn) / 16) == last_drop_row;
        drop = drops_on && !take && !drop_valid && drop_armed &&
            (quiet_since_drop || same_row_drop) && ($urandom % 20) == 0;
        pend_ready <= take;
        drop_valid <= drop;
        drop_armed = 1'b0;
        if (drop) begin
          if (!quiet_since_drop) merged_drops++;
          quiet_since_drop = 1'b0;
          last_drop_row = int'(drop_conn) / 16;
        end else if (($urandom % 2) == 0) begin
          drop_conn <= CONN_W'(pick_conn());
        end else begin
          drop_armed = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================

  // Reset, then offer a doorbell and a drop in the first cycle after it.
  task automatic reset_and_check(input int cycles);
    @(posedge clk);
    rst <= 1'b1;
    db_percent = 0;
    pop_percent = 0;
    drops_on = 1'b0;
    db_valid   <= 1'b0;
    pend_ready <= 1'b0;
    drop_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    ref_clear();
    drop_armed = 1'b0;
    quiet_since_drop = 1'b1;
    rst <= 1'b0;
    db_valid <= 1'b1;
    db_recv <= 1'b0;
    db_conn <= CONN_W'($urandom % CONN_COUNT);
    db_index <= 16'($urandom);
    drop_valid <= 1'b1;
    drop_conn <= drop_conn;
    after_reset = 1'b1;
    #0.1;
    if (pend_valid) fail("connection offered in the first cycle after reset");
    if (!db_ready) fail("doorbell refused in the first cycle after reset");
  endtask

  task automatic drain();
    db_percent = 0;
    drops_on = 1'b0;
    pop_percent = 100;
    repeat (8 * CONN_COUNT) @(posedge clk);
    if (ref_order.size() != 0) fail($sformatf("%0d connections still waiting", ref_order.size()));
    if (pend_valid) fail("connection offered with none waiting");
  endtask

  initial begin
    static int rates[3] = '{30, 70, 100};
    static int pop_rates[3] = '{10, 50, 100};
    int unsigned seed;
    int start_taken;
    int start_cycle;
    int rate_pops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset from an unknown RAM state
    repeat (4) @(posedge clk);
    reset_and_check(4);

    // Random traffic in segments, with two resets in mid-traffic
    for (int s = 0; s < SEGMENTS; s++) begin
      db_percent = rates[$urandom%3];
      pop_percent = pop_rates[$urandom%3];
      hot_mode = $urandom % 3;
      hot_conn = $urandom % CONN_COUNT;
      drops_on = 1'b1;
      if (s == SEGMENTS / 3 || s == 2 * SEGMENTS / 3) begin
        repeat ($urandom % SEGMENT) @(posedge clk);
        reset_and_check(1 + $urandom % 3);
        db_percent = rates[$urandom%3];
        pop_percent = pop_rates[$urandom%3];
        drops_on = 1'b1;
      end
      repeat (SEGMENT) @(posedge clk);
    end
    drain();

    // Rate: a doorbell in every cycle to any connection
    hot_mode = 0;
    pop_percent = 15;
    drops_on = 1'b0;
    db_percent = 100;
    @(posedge clk);
    start_taken = taken;
    start_cycle = pops;
    repeat (RATE_CYCLES) @(posedge clk);
    db_percent = 0;
    rate_pops  = pops - start_cycle;
    $display("doorbell rate: %0d taken in %0d cycles (%.3f per cycle), %0d pops meanwhile",
             taken - start_taken, RATE_CYCLES, real'(taken - start_taken) / RATE_CYCLES, rate_pops);
    if (taken - start_taken != RATE_CYCLES) fail("doorbells were not taken one a cycle");
    drain();

    $display("checks %0d, doorbells %0d, pops %0d, drops %0d (%0d with a flag set)", checks, taken,
             pops, drops, drops_set);
    $display("back to back: %0d on one connection, %0d on one row; %0d in the cycle of their pop",
             same_conn, same_row, collisions);
    $display("first-cycle operations after reset checked: %0d", first_cycle_checks);
    $display("drops of one row with no doorbell-free cycle between: %0d", merged_drops);
    if (same_conn == 0 || same_row == 0 || collisions == 0 || drops_set == 0 || merged_drops == 0)
      fail("a hazard case was not reached");
    if (first_cycle_checks < 6) fail("first cycle after reset not exercised");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Random bench of the doorbell capture and the wake-up queue against reference models.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_queues_tb;

  localparam CONN_COUNT = 8;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam CYCLES = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int collisions = 0;
  int merges = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // ==========================================================================
  // DOORBELL CAPTURE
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
  ) u_doorbell (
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

  // Reference: the latest index of each ring not yet acted on, and the
  // connections waiting, each once, in order.
  bit        ref_pending [CONN_COUNT][2];
  bit [15:0] ref_index   [CONN_COUNT][2];
  bit        ref_queued  [CONN_COUNT];
  int        ref_order   [$];
  bit        popped_reg = 1'b0;
  int        popped_conn;
  bit        popped_flags[2];
  bit [15:0] popped_index[2];
  bit        drop_armed = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      db_valid   <= 1'b0;
      pend_ready <= 1'b0;
      drop_valid <= 1'b0;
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

      // Indices of the last pop, one cycle on
      if (popped_reg) begin
        checks++;
        if (popped_flags[0] && pend_send_index != popped_index[0])
          fail($sformatf("conn %0d send index %h, expected %h", popped_conn, pend_send_index,
                         popped_index[0]));
        if (popped_flags[1] && pend_recv_index != popped_index[1])
          fail($sformatf("conn %0d receive index %h, expected %h", popped_conn, pend_recv_index,
                         popped_index[1]));
      end
      popped_reg = 1'b0;

      if (drop_valid) begin
        checks++;
        if (drop_send != ref_pending[drop_conn][0] || drop_recv != ref_pending[drop_conn][1])
          fail($sformatf("drop of conn %0d shows %b%b", drop_conn, drop_send, drop_recv));
        ref_pending[drop_conn][0] = 1'b0;
        ref_pending[drop_conn][1] = 1'b0;
      end

      if (pop) begin
        int head;
        checks++;
        if (ref_order.size() == 0) begin
          fail("pop with no connection waiting");
        end else begin
          head = ref_order.pop_front();
          // A doorbell for the connection in the cycle of its pop goes with
          // the pop.
          if (capture && c == head) begin
            collisions++;
            ref_pending[head][r] = 1'b1;
            ref_index[head][r] = db_index;
            capture = 1'b0;
          end
          if (pend_conn != CONN_W'(head)) fail($sformatf("pop conn %0d, expected %0d", pend_conn, head));
          if (pend_send != ref_pending[head][0] || pend_recv != ref_pending[head][1])
            fail($sformatf("conn %0d flags %b%b, expected %b%b", head, pend_send, pend_recv,
                           ref_pending[head][0], ref_pending[head][1]));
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
        if (ref_pending[c][r]) merges++;
        ref_pending[c][r] = 1'b1;
        ref_index[c][r] = db_index;
        if (!ref_queued[c]) begin
          ref_queued[c] = 1'b1;
          ref_order.push_back(c);
        end
      end

      // Stimulus
      if (!db_valid || db_ready) begin
        db_valid <= ($urandom % 3) != 0;
        db_recv  <= 1'($urandom % 2);
        db_conn  <= CONN_W'($urandom % CONN_COUNT);
        db_index <= 16'($urandom);
      end
      // The engine never drops in the cycle it pops, holds the connection
      // in the cycle before a drop and drops at most once per command.
      begin
        bit take;
        bit drop;
        take = ($urandom % 4) == 0;
        drop = !take && drop_armed && ($urandom % 50) == 0;
        pend_ready <= take;
        drop_valid <= drop;
        drop_armed = 1'b0;
        if (!drop && ($urandom % 2) == 0) drop_conn <= CONN_W'($urandom % CONN_COUNT);
        else if (!drop) drop_armed = 1'b1;
      end
    end
  end

  // ==========================================================================
  // WAKE-UP QUEUE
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
  ) u_wake (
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

  // Reference: each connection waits once, with the cause it was queued with.
  bit wake_queued[CONN_COUNT];
  int wake_order [$];
  int wake_causes[$];
  int wakes_in = 0;
  int wakes_out = 0;

  always @(posedge clk) begin
    if (rst) begin
      wake_valid <= 1'b0;
      out_ready  <= 1'b0;
    end else begin
      if (wake_valid && !wake_ready) fail("wake-up queue refused a wake-up");
      // A wake-up merges into an entry that leaves in the same cycle.
      if (wake_valid) begin
        wakes_in++;
        if (!wake_queued[wake_conn]) begin
          wake_queued[wake_conn] = 1'b1;
          wake_order.push_back(int'(wake_conn));
          wake_causes.push_back(int'(wake_cause));
        end
      end
      if (out_valid && out_ready) begin
        checks++;
        wakes_out++;
        if (wake_order.size() == 0) begin
          fail("wake-up with none queued");
        end else begin
          int head;
          int cause;
          head  = wake_order.pop_front();
          cause = wake_causes.pop_front();
          if (out_conn != CONN_W'(head) || out_cause != 3'(cause))
            fail($sformatf("wake-up conn %0d cause %0d, expected %0d cause %0d", out_conn,
                           out_cause, head, cause));
          wake_queued[head] = 1'b0;
        end
      end
      // The queue is always ready once the sweep of its owner is over, so
      // wake-ups are offered one cycle at a time, as the engine does.
      wake_valid <= ($urandom % 2) == 0;
      wake_conn  <= CONN_W'($urandom % CONN_COUNT);
      wake_cause <= 3'($urandom % 2);
      out_ready  <= ($urandom % 5) == 0;
    end
  end

  // ==========================================================================
  // MAIN
  // ==========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (CYCLES) @(posedge clk);
    $display("checks %0d, doorbells merged %0d, taken in the cycle of their pop %0d", checks,
             merges, collisions);
    $display("wake-ups offered %0d, passed on %0d", wakes_in, wakes_out);
    if (collisions == 0) fail("no doorbell met the pop of its connection");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

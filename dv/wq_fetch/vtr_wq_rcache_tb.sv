// Random bench of the receive descriptor store against a reference model, with the store filled and own entries crossed.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_rcache_tb;

  localparam CONN_W = 6;
  localparam CONN_COUNT = 1 << CONN_W;
  localparam ENTRIES = 32;
  localparam PAGE = 4;
  localparam PAGES = 4;
  localparam int SPAN = (PAGES - 1) * PAGE + 1;
  localparam DATA_W = 40;
  localparam CONTEXT_W = 8;
  localparam RANDOM_OPS = 40000;

  localparam [1:0] CODE_LOOK = 2'd0;
  localparam [1:0] CODE_INSERT = 2'd1;
  localparam [1:0] CODE_REMOVE = 2'd2;
  localparam [1:0] CODE_PASS = 2'd3;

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

  logic                      clear_valid = 1'b0;
  logic [        CONN_W-1:0] clear_conn = '0;
  logic                      op_valid = 1'b0;
  logic [               1:0] op_code = '0;
  logic [        CONN_W-1:0] op_conn = '0;
  logic [    `VTR_GEN_W-1:0] op_gen = '0;
  logic [`VTR_MSG_SEQ_W-1:0] op_seq = '0;
  logic [        DATA_W-1:0] op_data = '0;
  logic [     CONTEXT_W-1:0] op_context = '0;
  logic                      res_valid;
  logic                      res_hit;
  logic                      res_own;
  logic                      res_full;
  logic [        DATA_W-1:0] res_data;
  logic [     CONTEXT_W-1:0] res_context;

  vtr_wq_rcache #(
      .CONN_W   (CONN_W),
      .ENTRIES  (ENTRIES),
      .PAGE     (PAGE),
      .PAGES    (PAGES),
      .DATA_W   (DATA_W),
      .CONTEXT_W(CONTEXT_W)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .clear_valid(clear_valid),
      .clear_conn (clear_conn),
      .s_valid    (op_valid),
      .s_code     (op_code),
      .s_conn     (op_conn),
      .s_gen      (op_gen),
      .s_seq      (op_seq),
      .s_data     (op_data),
      .s_context  (op_context),
      .m_valid    (res_valid),
      .m_hit      (res_hit),
      .m_own      (res_own),
      .m_full     (res_full),
      .m_data     (res_data),
      .m_context  (res_context)
  );

  // ==========================================================================
  // REFERENCE
  // ==========================================================================

  // Each connection caches a run of consecutive sequences of one
  // generation. An insert extends the run at its end and takes a shared
  // entry while any is free, else the connection's own entry, else it is
  // refused. It is also refused out of ring order, for another generation
  // while a run is cached, past SPAN descriptors, and in the three cycles
  // after a refused insert of its connection. A removal takes the oldest.
  typedef struct {
    int gen;
    int low;
    int high;
    bit own;
    int own_seq;
  } run_t;

  run_t run[CONN_COUNT];
  bit [DATA_W-1:0] stored[bit [CONN_W+16-1:0]];
  int live = 0;  // shared entries in use
  int refused_conn[3] = '{-1, -1, -1};

  typedef struct {
    bit [1:0] code;
    bit hit;
    bit own;
    bit full;
    bit [DATA_W-1:0] data;
    bit [CONTEXT_W-1:0] label;
  } result_t;

  result_t expected[$];
  result_t last_result;

  int inserts = 0;
  int own_inserts = 0;
  int refusals = 0;
  int refusals_full = 0;
  int refusals_span = 0;
  int own_hits = 0;
  int lookups_hit = 0;
  int store_full = 0;  // inserts that met every shared entry in use

  function automatic int dist16(input int a, input int b);
    return (a - b) & 16'hFFFF;
  endfunction

  function automatic bit busy(input int conn);
    return run[conn].low != run[conn].high;
  endfunction

  function automatic void ref_clear();
    for (int c = 0; c < CONN_COUNT; c++) run[c] = '{gen: 0, low: 0, high: 0, own: 0, own_seq: 0};
    stored.delete();
    live = 0;
    refused_conn = '{-1, -1, -1};
    expected.delete();
  endfunction

  // Applies one operation, or none, in the cycle it is offered.
  function automatic void ref_cycle(input bit valid, input bit [1:0] code, input int conn,
                                    input int gen, input int seq, input bit [DATA_W-1:0] data,
                                    input bit [CONTEXT_W-1:0] label);
    result_t r;
    int refused;
    bit [CONN_W+16-1:0] key;
    refused = -1;
    seq = seq & 16'hFFFF;
    if (valid) begin
      key = {CONN_W'(conn), 16'(seq)};
      r.code = code;
      r.label = label;
      r.hit = 1'b0;
      r.own = 1'b0;
      r.full = 1'b0;
      r.data = data;
      case (code)
        CODE_LOOK: begin
          if (busy(conn) && run[conn].gen == gen &&
              dist16(seq, run[conn].low) < dist16(run[conn].high, run[conn].low)) begin
            r.hit = 1'b1;
            r.own = run[conn].own && run[conn].own_seq == seq;
            r.data = stored[key];
            lookups_hit++;
            if (r.own) own_hits++;
          end
        end
        CODE_REMOVE: begin
          if (busy(conn) && run[conn].gen == gen && seq == run[conn].low) begin
            r.hit = 1'b1;
            r.own = run[conn].own && run[conn].own_seq == seq;
            r.data = stored[key];
            stored.delete(key);
            if (r.own) begin
              run[conn].own = 1'b0;
              own_hits++;
            end else begin
              live--;
            end
            run[conn].low = (seq + 1) & 16'hFFFF;
          end
        end
        CODE_INSERT: begin
          inserts++;
          if (live == ENTRIES) store_full++;
          if (refused_conn[0] == conn || refused_conn[1] == conn || refused_conn[2] == conn) begin
            r.full = 1'b1;
          end else if (busy(conn) && (run[conn].gen != gen || seq != run[conn].high)) begin
            r.full = 1'b1;
          end else if (busy(conn) && dist16(seq, run[conn].low) >= SPAN) begin
            r.full = 1'b1;
            refusals_span++;
          end else if (live == ENTRIES && run[conn].own) begin
            r.full = 1'b1;
            refusals_full++;
          end else begin
            if (!busy(conn)) begin
              run[conn].gen = gen;
              run[conn].low = seq;
            end
            run[conn].high = (seq + 1) & 16'hFFFF;
            stored[key] = data;
            if (live < ENTRIES) begin
              live++;
            end else begin
              run[conn].own = 1'b1;
              run[conn].own_seq = seq;
              own_inserts++;
            end
          end
          if (r.full) begin
            refusals++;
            refused = conn;
          end
        end
        default: begin
        end
      endcase
      expected.push_back(r);
    end
    refused_conn[2] = refused_conn[1];
    refused_conn[1] = refused_conn[0];
    refused_conn[0] = refused;
  endfunction

  always @(posedge clk) begin
    if (!rst && res_valid) begin
      checks++;
      if (expected.size() == 0) begin
        fail("result with no operation");
      end else begin
        result_t r;
        r = expected.pop_front();
        last_result.code = r.code;
        last_result.hit = res_hit;
        last_result.own = res_own;
        last_result.full = res_full;
        if (res_context != r.label)
          fail($sformatf("context %h, expected %h", res_context, r.label));
        if (r.code != CODE_PASS && r.code != CODE_INSERT && res_hit != r.hit)
          fail($sformatf("code %0d context %h hit %b, expected %b", r.code, r.label, res_hit, r.hit
               ));
        if (r.code != CODE_PASS && r.hit && res_own != r.own)
          fail($sformatf("code %0d context %h own %b, expected %b", r.code, r.label, res_own, r.own
               ));
        if (r.code == CODE_INSERT && res_full != r.full)
          fail($sformatf("insert context %h full %b, expected %b", r.label, res_full, r.full));
        if ((r.hit || r.code == CODE_PASS) && res_data != r.data)
          fail($sformatf(
               "code %0d context %h data %h, expected %h", r.code, r.label, res_data, r.data));
      end
    end
  end

  // ==========================================================================
  // DRIVER
  // ==========================================================================

  int context_count = 0;

  task automatic issue(input bit [1:0] code, input int conn, input int gen, input int seq,
                       input bit [DATA_W-1:0] data);
    op_valid   <= 1'b1;
    op_code    <= code;
    op_conn    <= CONN_W'(conn);
    op_gen     <= `VTR_GEN_W'(gen);
    op_seq     <= `VTR_MSG_SEQ_W'(seq);
    op_data    <= data;
    op_context <= CONTEXT_W'(context_count);
    ref_cycle(1'b1, code, conn, gen, seq, data, CONTEXT_W'(context_count));
    context_count++;
    @(posedge clk);
  endtask

  // Only idle cycles and resets lower op_valid, so that operations issued
  // back to back never meet a lowering in the same time step.
  task automatic idle(input int cycles);
    repeat (cycles) begin
      op_valid <= 1'b0;
      ref_cycle(1'b0, 0, 0, 0, 0, '0, '0);
      @(posedge clk);
    end
  endtask

  task automatic expect_result(input bit hit, input bit own, input bit full, input string what);
    result_t r;
    idle(4);
    // The check above compares every result with the model. This one also
    // pins the outcome that the directed case is about.
    r = last_result;
    if (r.hit != hit || (r.hit && r.own != own) || (r.code == CODE_INSERT && r.full != full))
      fail($sformatf("%s: hit %b own %b full %b, expected %b %b %b", what, r.hit, r.own, r.full,
                     hit, own, full));
  endtask

  task automatic reset_and_sweep();
    @(posedge clk);
    rst <= 1'b1;
    op_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    ref_clear();
    for (int c = 0; c < CONN_COUNT; c++) begin
      clear_valid <= 1'b1;
      clear_conn  <= CONN_W'(c);
      @(posedge clk);
    end
    clear_valid <= 1'b0;
  endtask

  // ==========================================================================
  // PHASES
  // ==========================================================================

  int gen_of[CONN_COUNT];
  int next_seq[CONN_COUNT];
  int oldest_seq[CONN_COUNT];

  task automatic insert_next(input int conn);
    int refusals_before;
    refusals_before = refusals;
    issue(CODE_INSERT, conn, gen_of[conn], next_seq[conn], DATA_W'({$urandom, $urandom}));
    if (refusals == refusals_before) next_seq[conn] = (next_seq[conn] + 1) & 16'hFFFF;
  endtask

  task automatic remove_oldest(input int conn);
    issue(CODE_REMOVE, conn, gen_of[conn], oldest_seq[conn], '0);
    if (oldest_seq[conn] != next_seq[conn]) oldest_seq[conn] = (oldest_seq[conn] + 1) & 16'hFFFF;
  endtask

  initial begin
    int unsigned seed;
    int a;
    int b;
    int seq_a;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < CONN_COUNT; c++) begin
      gen_of[c] = $urandom % 256;
      next_seq[c] = $urandom % 65536;
      oldest_seq[c] = next_seq[c];
    end

    reset_and_sweep();

    // One connection takes every shared entry in pages of its own, up to
    // its span, and the rest go to other connections. Connection a then
    // finds the store full and is taken into its own entry, its next
    // descriptor is refused, and it is taken into the shared entry that a
    // consume of another connection frees.
    a = $urandom % CONN_COUNT;
    b = (a + 1) % CONN_COUNT;
    for (int k = 0; k < SPAN; k++) insert_next(b);
    issue(CODE_INSERT, b, gen_of[b], next_seq[b], '0);
    expect_result(1'b0, 1'b0, 1'b1, "insert past the span");
    for (int k = 0; live < ENTRIES; k++) insert_next((a + 2 + k % 5) % CONN_COUNT);
    seq_a = next_seq[a];
    insert_next(a);
    expect_result(1'b0, 1'b0, 1'b0, "insert with the store full and the own entry free");
    issue(CODE_LOOK, a, gen_of[a], seq_a, '0);
    expect_result(1'b1, 1'b1, 1'b0, "lookup of the own entry");
    issue(CODE_INSERT, a, gen_of[a], next_seq[a], '0);
    expect_result(1'b0, 1'b0, 1'b1, "insert with the store full and the own entry busy");
    remove_oldest(b);
    expect_result(1'b1, 1'b0, 1'b0, "consume of a shared entry");
    insert_next(a);
    expect_result(1'b0, 1'b0, 1'b0, "insert into the freed shared entry");
    issue(CODE_LOOK, a, gen_of[a], next_seq[a] - 1, '0);
    expect_result(1'b1, 1'b0, 1'b0, "lookup of the shared entry behind the own one");
    remove_oldest(a);
    expect_result(1'b1, 1'b1, 1'b0, "consume of the own entry");
    idle(4);

    // Random operations, back to back, on few connections so that the store
    // fills and operations on one connection and one page follow each
    // other. Stretches on two connections reach the span.
    reset_and_sweep();
    for (int c = 0; c < CONN_COUNT; c++) oldest_seq[c] = next_seq[c];
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int c;
      int pick;
      if (n == RANDOM_OPS / 2) begin
        idle(4);
        reset_and_sweep();
        for (int k = 0; k < CONN_COUNT; k++) oldest_seq[k] = next_seq[k];
      end
      if ((n / 1000) % 3 == 0) c = $urandom % 2;
      else c = ($urandom % 4 == 0) ? $urandom % CONN_COUNT : $urandom % 8;
      pick = $urandom % 100;
      if ($urandom % 5 == 0) begin
        idle(1);
      end else if (pick < ((n / 1000) % 3 == 2 ? 25 : 40)) begin
        insert_next(c);
      end else if (pick < 65) begin
        remove_oldest(c);
      end else if (pick < 92) begin
        issue(CODE_LOOK, c, gen_of[c], oldest_seq[c] + $urandom % 6 - 1, '0);
      end else if (pick < 95 && busy(c)) begin
        // Another generation while a run is cached
        issue(pick < 94 ? CODE_INSERT : CODE_LOOK, c, gen_of[c] + 1, next_seq[c], '0);
      end else begin
        issue(CODE_PASS, c, gen_of[c], next_seq[c], DATA_W'($urandom));
      end
    end
    idle(5);

    $display("checks %0d, inserts %0d, into own entries %0d, with the store full %0d", checks,
             inserts, own_inserts, store_full);
    $display("refused %0d, of them for the store %0d and the span %0d", refusals, refusals_full,
             refusals_span);
    $display("lookups that hit %0d, hits on own entries %0d", lookups_hit, own_hits);
    if (expected.size() != 0) fail($sformatf("%0d results missing", expected.size()));
    if (own_inserts < 10 || refusals_full < 10 || own_hits < 10 || refusals_span < 10)
      fail("the full store and the span were not crossed often enough");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

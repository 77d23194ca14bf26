// Random bench of the receive descriptor cache against a reference model, with full sets crossed by owned entries.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_rcache_tb;

  localparam CONN_W = 6;
  localparam CONN_COUNT = 1 << CONN_W;
  localparam SETS = 16;
  localparam SET_W = $clog2(SETS);
  localparam WAYS = 2;
  localparam DATA_W = 40;
  localparam CONTEXT_W = 8;
  localparam KEY_W = `VTR_GEN_W + `VTR_MSG_SEQ_W;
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
  logic [         SET_W-1:0] clear_set = '0;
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
      .SETS     (SETS),
      .WAYS     (WAYS),
      .DATA_W   (DATA_W),
      .CONTEXT_W(CONTEXT_W)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .clear_valid(clear_valid),
      .clear_set  (clear_set),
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

  // The set of a descriptor is the low sequence bits XORed with the
  // connection index folded onto them bit-reversed. A set holds WAYS
  // descriptors and every connection one more of its own, used when its set
  // is full. An insert within two cycles of a refused insert of its
  // connection is refused too.
  typedef struct {
    bit [DATA_W-1:0] data;
    bit owned;
    int set;
  } entry_t;

  entry_t cached[bit [CONN_W+KEY_W-1:0]];
  int set_count[SETS];
  bit owned_busy[CONN_COUNT];
  int refused_conn[2] = '{-1, -1};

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
  int owned_inserts = 0;
  int refusals = 0;
  int owned_hits = 0;
  int lookups_hit = 0;

  function automatic int set_of(input int conn, input int seq);
    int spread;
    spread = 0;
    for (int i = 0; i < CONN_W; i++) begin
      if ((conn >> i) & 1) spread ^= 1 << (SET_W - 1 - (i % SET_W));
    end
    return (seq ^ spread) & (SETS - 1);
  endfunction

  function automatic void ref_clear();
    cached.delete();
    for (int s = 0; s < SETS; s++) set_count[s] = 0;
    for (int c = 0; c < CONN_COUNT; c++) owned_busy[c] = 1'b0;
    refused_conn = '{-1, -1};
    expected.delete();
  endfunction

  // Applies one operation, or none, in the cycle it is offered.
  function automatic void ref_cycle(input bit valid, input bit [1:0] code, input int conn,
                                    input int gen, input int seq, input bit [DATA_W-1:0] data,
                                    input bit [CONTEXT_W-1:0] label);
    result_t r;
    bit [CONN_W+KEY_W-1:0] key;
    int refused;
    refused = -1;
    if (valid) begin
      key = {CONN_W'(conn), `VTR_GEN_W'(gen), `VTR_MSG_SEQ_W'(seq)};
      r.code = code;
      r.label = label;
      r.hit = 1'b0;
      r.own = 1'b0;
      r.full = 1'b0;
      r.data = data;
      case (code)
        CODE_LOOK, CODE_REMOVE: begin
          if (cached.exists(key)) begin
            r.hit  = 1'b1;
            r.own  = cached[key].owned;
            r.data = cached[key].data;
            if (code == CODE_LOOK) lookups_hit++;
            if (cached[key].owned) owned_hits++;
            if (code == CODE_REMOVE) begin
              if (cached[key].owned) owned_busy[conn] = 1'b0;
              else set_count[cached[key].set]--;
              cached.delete(key);
            end
          end
        end
        CODE_INSERT: begin
          int s;
          s = set_of(conn, seq);
          inserts++;
          if (refused_conn[0] == conn || refused_conn[1] == conn) begin
            r.full  = 1'b1;
            refused = conn;
          end else if (set_count[s] < WAYS) begin
            set_count[s]++;
            cached[key] = '{data: data, owned: 1'b0, set: s};
          end else if (!owned_busy[conn]) begin
            owned_busy[conn] = 1'b1;
            owned_inserts++;
            cached[key] = '{data: data, owned: 1'b1, set: s};
          end else begin
            r.full  = 1'b1;
            refused = conn;
          end
          if (r.full) refusals++;
        end
        default: begin
        end
      endcase
      expected.push_back(r);
    end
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
        last_result.full = res_full;
        if (res_context != r.label)
          fail($sformatf("context %h, expected %h", res_context, r.label));
        if (r.code != CODE_PASS && res_hit != r.hit)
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

  task automatic expect_result(input bit hit, input bit full, input string what);
    result_t r;
    idle(3);
    // The check above compares every result with the model. This one also
    // pins the outcome that the directed case is about.
    r = last_result;
    if (r.hit != hit || (r.code == CODE_INSERT && r.full != full))
      fail($sformatf("%s: hit %b full %b, expected %b %b", what, r.hit, r.full, hit, full));
  endtask

  task automatic reset_and_sweep();
    @(posedge clk);
    rst <= 1'b1;
    op_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    ref_clear();
    for (int s = 0; s < SETS; s++) begin
      clear_valid <= 1'b1;
      clear_set   <= SET_W'(s);
      @(posedge clk);
    end
    clear_valid <= 1'b0;
  endtask

  // Picks a sequence of the connection that falls in the set.
  function automatic int seq_in_set(input int conn, input int set, input int from);
    for (int seq = from; seq < from + SETS; seq++) begin
      if (set_of(conn, seq) == set) return seq;
    end
    return from;
  endfunction

  // ==========================================================================
  // PHASES
  // ==========================================================================

  int gen_of[CONN_COUNT];
  int next_seq[CONN_COUNT];
  int oldest_seq[CONN_COUNT];

  initial begin
    int unsigned seed;
    int a;
    int full_set;
    int other_set;
    int seq_a;
    int seq_b;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < CONN_COUNT; c++) begin
      gen_of[c] = $urandom % 256;
      next_seq[c] = $urandom % 65536;
      oldest_seq[c] = next_seq[c];
    end

    reset_and_sweep();

    // Crossing a full set: connection a finds its set full of two other
    // connections' descriptors and is taken into its own entry. A second
    // descriptor into another full set is refused, because a holds its own
    // entry, and is taken once a consumes the first.
    a = $urandom % CONN_COUNT;
    full_set = $urandom % SETS;
    other_set = (full_set + 1) % SETS;
    for (int w = 0; w < WAYS; w++) begin
      int c;
      c = (a + 1 + w) % CONN_COUNT;
      issue(CODE_INSERT, c, gen_of[c], seq_in_set(c, full_set, 0), DATA_W'($urandom));
      c = (a + 1 + WAYS + w) % CONN_COUNT;
      issue(CODE_INSERT, c, gen_of[c], seq_in_set(c, other_set, 0), DATA_W'($urandom));
    end
    seq_a = seq_in_set(a, full_set, 100);
    seq_b = seq_in_set(a, other_set, 200);
    issue(CODE_INSERT, a, gen_of[a], seq_a, DATA_W'($urandom));
    expect_result(1'b0, 1'b0, "insert into a full set with the own entry free");
    issue(CODE_LOOK, a, gen_of[a], seq_a, '0);
    expect_result(1'b1, 1'b0, "lookup of the own entry");
    issue(CODE_INSERT, a, gen_of[a], seq_b, DATA_W'($urandom));
    expect_result(1'b0, 1'b1, "insert into a full set with the own entry busy");
    issue(CODE_REMOVE, a, gen_of[a], seq_a, '0);
    expect_result(1'b1, 1'b0, "consume of the own entry");
    issue(CODE_INSERT, a, gen_of[a], seq_b, DATA_W'($urandom));
    expect_result(1'b0, 1'b0, "insert again after the consume");
    issue(CODE_LOOK, a, gen_of[a], seq_b, '0);
    expect_result(1'b1, 1'b0, "lookup after the insert again");
    issue(CODE_REMOVE, a, gen_of[a], seq_b, '0);
    idle(3);

    // Random operations, back to back, on few connections so that sets fill
    // and operations on one set and one owned-entry row follow each other.
    reset_and_sweep();
    for (int c = 0; c < CONN_COUNT; c++) oldest_seq[c] = next_seq[c];
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int c;
      int pick;
      if (n == RANDOM_OPS / 2) begin
        idle(3);
        reset_and_sweep();
        for (int k = 0; k < CONN_COUNT; k++) oldest_seq[k] = next_seq[k];
      end
      c = ($urandom % 4 == 0) ? $urandom % CONN_COUNT : $urandom % 8;
      pick = $urandom % 100;
      if ($urandom % 5 == 0) begin
        idle(1);
      end else if (pick < 40) begin
        // Inserts in ring order; a refused one is offered again later.
        bit [CONN_W+KEY_W-1:0] key;
        int refusals_before;
        refusals_before = refusals;
        issue(CODE_INSERT, c, gen_of[c], next_seq[c], DATA_W'({$urandom, $urandom}));
        if (refusals == refusals_before) next_seq[c]++;
      end else if (pick < 65) begin
        // Consume the oldest descriptor, or a sequence not cached
        issue(CODE_REMOVE, c, gen_of[c], oldest_seq[c], '0);
        if (oldest_seq[c] != next_seq[c]) oldest_seq[c]++;
      end else if (pick < 95) begin
        int seq;
        seq = oldest_seq[c] + $urandom % 4;
        issue(CODE_LOOK, c, gen_of[c], seq, '0);
      end else begin
        issue(CODE_PASS, c, gen_of[c], next_seq[c], DATA_W'($urandom));
      end
    end
    idle(4);

    $display("checks %0d, inserts %0d, into own entries %0d, refused %0d", checks, inserts,
             owned_inserts, refusals);
    $display("lookups that hit %0d, hits on own entries %0d", lookups_hit, owned_hits);
    if (expected.size() != 0) fail($sformatf("%0d results missing", expected.size()));
    if (owned_inserts < 10 || refusals < 10 || owned_hits < 10)
      fail("full sets were not crossed often enough");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

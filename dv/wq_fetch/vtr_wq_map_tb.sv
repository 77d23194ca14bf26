// Random bench of the message map against a reference model of its sets.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_map_tb;

  localparam CONN_W = 4;
  localparam SETS = 16;
  localparam WAYS = 4;
  localparam PTR_W = 8;
  localparam SET_W = $clog2(SETS);
  localparam TAG_W = 26 + CONN_W;
  localparam OPERATIONS = 40000;

  localparam KIND_MSG = 2'd0;
  localparam KIND_SQ = 2'd1;
  localparam OP_FIND = 2'd0;
  localparam OP_INSERT = 2'd1;
  localparam OP_REMOVE = 2'd2;
  localparam OP_RETIRE = 2'd3;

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

  logic                  clear_valid = 1'b0;
  logic [     SET_W-1:0] clear_set = '0;
  logic                  op_valid = 1'b0;
  logic                  op_ready;
  logic [           1:0] op_code = '0;
  logic [           1:0] op_kind = '0;
  logic [    CONN_W-1:0] op_conn = '0;
  logic [`VTR_GEN_W-1:0] op_gen = '0;
  logic [          15:0] op_key = '0;
  logic [     PTR_W-1:0] op_ptr = '0;
  logic                  op_flag = 1'b0;
  logic                  op_hold = 1'b0;
  logic                  op_cancel = 1'b0;
  logic                  compare_hold = 1'b0;
  logic                  compare_cancel = 1'b0;
  logic                  compare_read;
  logic                  compare_held;
  logic                  done;
  logic                  hit;
  logic                  full;
  logic                  hit_flag;
  logic                  removed;
  logic [     PTR_W-1:0] hit_ptr;

  vtr_wq_map #(
      .CONN_W(CONN_W),
      .SETS  (SETS),
      .WAYS  (WAYS),
      .PTR_W (PTR_W)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .clear_valid(clear_valid),
      .clear_set  (clear_set),
      .s_op_valid (op_valid),
      .s_op_ready (op_ready),
      .s_op_code  (op_code),
      .s_op_kind  (op_kind),
      .s_op_conn  (op_conn),
      .s_op_gen   (op_gen),
      .s_op_key   (op_key),
      .s_op_ptr   (op_ptr),
      .s_op_flag     (op_flag),
      .compare_hold  (compare_hold),
      .compare_cancel(compare_cancel),
      .compare_read  (compare_read),
      .compare_held  (compare_held),
      .m_done        (done),
      .m_hit         (hit),
      .m_full        (full),
      .m_flag        (hit_flag),
      .m_removed     (removed),
      .m_ptr         (hit_ptr)
  );

  // The retire decision inputs belong to the operation taken in the cycle
  // before.
  logic compare_read_q;
  logic compare_held_q;

  always @(posedge clk) begin
    compare_hold   <= op_valid && op_ready && op_hold;
    compare_cancel <= op_valid && op_ready && op_cancel;
    compare_read_q <= compare_read;
    compare_held_q <= compare_held;
  end

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================

  typedef struct {
    bit [PTR_W-1:0] ptr;
    bit flag;
  } entry_t;

  entry_t held[bit [TAG_W-1:0]];
  int set_count[SETS];
  int set_messages[SETS];

  // The set is the low key bits XORed with the connection bit-reversed and
  // with the kind in the top bits.
  function automatic int set_of(input bit [1:0] kind, input bit [CONN_W-1:0] conn,
                                input bit [15:0] key);
    bit [SET_W-1:0] spread;
    spread = '0;
    for (int i = 0; i < CONN_W; i++) spread[SET_W-1-(i%SET_W)] ^= conn[i];
    return int'(key[SET_W-1:0] ^ spread ^ (SET_W'(kind) << (SET_W - 4)));
  endfunction

  function automatic bit [TAG_W-1:0] tag_of(input bit [1:0] kind, input bit [CONN_W-1:0] conn,
                                            input bit [7:0] gen, input bit [15:0] key);
    return {kind, conn, gen, key};
  endfunction

  function automatic bit [7:0] gen_of(input int conn);
    return 8'(conn * 7 + 1);
  endfunction

  // Coverage of the room rule
  int sq_refused_spare = 0;  // fetched descriptor refused with one way free
  int msg_last_way = 0;  // message placed in the last free way
  int msg_refused = 0;
  int holds = 0;

  typedef struct {
    bit [1:0] code;
    int set;
    bit present;
    bit room;
    bit removed;
    bit held;
    entry_t old;
  } expect_t;

  expect_t expected[$];

  // One operation, offered until taken. The model moves when the operation
  // is taken, and the answer is checked when it comes.
  task automatic operate(input bit [1:0] code, input bit [1:0] kind, input int conn,
                         input bit [7:0] gen, input int key, input bit [PTR_W-1:0] ptr,
                         input bit flag, input bit hold, input bit cancel = 1'b0);
    bit [TAG_W-1:0] tag;
    expect_t e;
    tag = tag_of(kind, CONN_W'(conn), gen, 16'(key));
    e.code = code;
    e.set = set_of(kind, CONN_W'(conn), 16'(key));
    e.present = held.exists(tag);
    if (e.present) e.old = held[tag];
    e.room = (kind == KIND_MSG) ? (set_count[e.set] < WAYS) : (set_count[e.set] < WAYS - 1);
    e.held = e.present && code == OP_RETIRE && !cancel && e.old.flag && hold;
    e.removed = e.present && (code == OP_REMOVE ||
                              (code == OP_RETIRE && !cancel && !(e.old.flag && hold)));

    op_valid  <= 1'b1;
    op_code   <= code;
    op_kind   <= kind;
    op_conn   <= CONN_W'(conn);
    op_gen    <= gen;
    op_key    <= 16'(key);
    op_ptr    <= ptr;
    op_flag   <= flag;
    op_hold   <= hold;
    op_cancel <= cancel;
    do @(posedge clk); while (!(op_valid && op_ready));
    expected.push_back(e);

    case (code)
      OP_INSERT: begin
        if (e.room && !e.present) begin
          if (kind == KIND_MSG && set_count[e.set] == WAYS - 1) msg_last_way++;
          held[tag] = '{ptr: ptr, flag: flag};
          set_count[e.set]++;
          if (kind == KIND_MSG) set_messages[e.set]++;
        end else if (kind != KIND_MSG && set_count[e.set] == WAYS - 1) begin
          sq_refused_spare++;
        end else if (kind == KIND_MSG) begin
          msg_refused++;
        end
      end
      OP_REMOVE, OP_RETIRE: begin
        if (e.held) holds++;
        if (e.removed) begin
          held.delete(tag);
          set_count[e.set]--;
          if (kind == KIND_MSG) set_messages[e.set]--;
        end
      end
      default: ;
    endcase

    // A full set must hold a message, so that it empties by retirement.
    if (set_count[e.set] == WAYS && set_messages[e.set] == 0) begin
      fail($sformatf("set %0d full of fetched descriptors", e.set));
    end
  endtask

  task automatic idle(input int cycles);
    if (cycles == 0) return;
    op_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst && done) begin
      expect_t e;
      checks++;
      if (expected.size() == 0) begin
        fail("answer with no operation");
      end else begin
        e = expected.pop_front();
        if (hit !== e.present) begin
          fail($sformatf("op %0d set %0d hit %0b, expected %0b", e.code, e.set, hit, e.present));
        end
        if (full !== !e.room) begin
          fail($sformatf("op %0d set %0d full %0b, expected %0b", e.code, e.set, full, !e.room));
        end
        if (e.present && (hit_ptr !== e.old.ptr || hit_flag !== e.old.flag)) begin
          fail($sformatf("set %0d ptr %0d flag %0b, expected %0d %0b", e.set, hit_ptr, hit_flag,
                         e.old.ptr, e.old.flag));
        end
        if (removed !== e.removed || compare_held_q !== e.held ||
            compare_read_q !== (e.removed && e.code == OP_RETIRE && e.old.flag)) begin
          fail($sformatf("op %0d set %0d removed %0b held %0b read %0b, expected %0b %0b",
                         e.code, e.set, removed, compare_held_q, compare_read_q, e.removed,
                         e.held));
        end
      end
    end
  end

  // A random entry of the model, or none.
  function automatic bit pick_held(output bit [1:0] kind, output int conn, output bit [7:0] gen,
                                   output int key);
    int n;
    int k;
    if (held.num() == 0) return 1'b0;
    n = $urandom_range(held.num() - 1);
    k = 0;
    foreach (held[tag]) begin
      if (k == n) begin
        kind = tag[TAG_W-1-:2];
        conn = int'(tag[TAG_W-3-:CONN_W]);
        gen  = tag[23:16];
        key  = int'(tag[15:0]);
        return 1'b1;
      end
      k++;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================

  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    for (int s = 0; s < SETS; s++) begin
      clear_valid <= 1'b1;
      clear_set   <= SET_W'(s);
      @(posedge clk);
    end
    clear_valid <= 1'b0;
    @(posedge clk);

    // Two connections whose fetched descriptors fill each other's message
    // sets: each set takes WAYS - 1 of them, and then the message still
    // finds its way.
    for (int n = 0; n < WAYS; n++) begin
      operate(OP_INSERT, KIND_SQ, 1, gen_of(1),
              n * SETS + (set_of(KIND_MSG, 2, 0) ^ set_of(KIND_SQ, 1, 0)), PTR_W'(n), 1'b0, 1'b0);
      operate(OP_INSERT, KIND_SQ, 2, gen_of(2),
              n * SETS + (set_of(KIND_MSG, 1, 0) ^ set_of(KIND_SQ, 2, 0)), PTR_W'(n + 8), 1'b0,
              1'b0);
    end
    operate(OP_INSERT, KIND_MSG, 1, gen_of(1), 0, 8'd100, 1'b0, 1'b0);
    operate(OP_INSERT, KIND_MSG, 2, gen_of(2), 0, 8'd101, 1'b0, 1'b0);
    operate(OP_FIND, KIND_MSG, 1, gen_of(1), 0, '0, 1'b0, 1'b0);
    operate(OP_FIND, KIND_MSG, 2, gen_of(2), 0, '0, 1'b0, 1'b0);
    idle(4);
    if (held.num() != 2 * WAYS) fail($sformatf("%0d entries after the crossing", held.num()));

    // Random operations on a key space about twice the map
    for (int n = 0; n < OPERATIONS; n++) begin
      bit [1:0] kind;
      int conn;
      bit [7:0] gen;
      int key;
      int choice;
      choice = $urandom_range(99);
      kind   = ($urandom_range(1) == 0) ? KIND_MSG : KIND_SQ;
      conn   = $urandom_range(3);
      gen    = gen_of(conn);
      key    = $urandom_range(15);
      if (choice < 40) begin
        if (!held.exists(tag_of(kind, CONN_W'(conn), gen, 16'(key)))) begin
          operate(OP_INSERT, kind, conn, gen, key, PTR_W'($urandom), 1'($urandom), 1'b0);
        end
      end else if (choice < 75) begin
        if ($urandom_range(9) != 0) void'(pick_held(kind, conn, gen, key));
        operate(($urandom_range(1) == 0) ? OP_REMOVE : OP_RETIRE, kind, conn, gen, key, '0, 1'b0,
                1'($urandom), $urandom_range(7) == 0);
      end else begin
        if ($urandom_range(3) != 0) void'(pick_held(kind, conn, gen, key));
        if ($urandom_range(9) == 0) gen = gen ^ 8'h80;
        operate(OP_FIND, kind, conn, gen, key, '0, 1'b0, 1'b0);
      end
      if ($urandom_range(7) == 0) idle($urandom_range(3));
    end
    idle(4);
    if (expected.size() != 0) fail($sformatf("%0d answers missing", expected.size()));

    $display("checks %0d, fetched descriptors refused with one way free %0d", checks,
             sq_refused_spare);
    $display("messages in the last way %0d, refused %0d, READs held %0d", msg_last_way,
             msg_refused, holds);
    if (sq_refused_spare < 100 || msg_last_way < 100 || msg_refused < 10 || holds < 100) begin
      fail("a case of the room rule was not reached");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

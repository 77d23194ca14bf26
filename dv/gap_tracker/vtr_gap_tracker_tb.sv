// Gap tracker testbench: lossy, reordered traffic against a range model.
`ifndef GAP_TB_CONNS
`define GAP_TB_CONNS 64
`endif
`ifndef GAP_TB_RANGES
`define GAP_TB_RANGES 8
`endif

module vtr_gap_tracker_tb;

  localparam int CONN_COUNT = `GAP_TB_CONNS;
  localparam int GAP_RANGES = `GAP_TB_RANGES;
  localparam int PSN_W = 24;
  localparam int WINDOW = 64;
  localparam int CONN_W = $clog2(CONN_COUNT);
  localparam int BANKS = 8;
  localparam int BANK_DEPTH = CONN_COUNT / BANKS;
  localparam int unsigned PSN_MASK = (1 << PSN_W) - 1;
  localparam int unsigned PSN_HALF = 1 << (PSN_W - 1);
  localparam int VERDICT_ACCEPT = 0;
  localparam int VERDICT_DUPLICATE = 1;
  localparam int VERDICT_WINDOW = 2;
  localparam int VERDICT_NO_RANGE = 3;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int STALL_CYCLES = 4000;

  // CLOCK AND DUT
  logic              clk = 1'b0;
  logic              rst;
  logic              init_done;
  logic              s_lookup_valid;
  logic              s_lookup_ready;
  logic [CONN_W-1:0] s_lookup_conn;
  logic [ PSN_W-1:0] s_lookup_psn;
  logic              m_verdict_valid;
  logic              m_verdict_ready;
  logic [CONN_W-1:0] m_verdict_conn;
  logic [ PSN_W-1:0] m_verdict_psn;
  logic [       1:0] m_verdict_code;
  logic [ PSN_W-1:0] m_verdict_expected;
  logic [WINDOW-1:0] m_verdict_bitmap;
  logic              m_verdict_gap_opened;
  logic              m_verdict_gap_closed;
  logic              m_verdict_stale;
  logic              m_verdict_barred;
  logic [       7:0] s_lookup_gen;
  logic [       7:0] s_cmd_gen;
  logic              s_decide_valid;
  logic              s_decide_ready;
  logic              s_decide_commit;
  logic              s_cmd_valid;
  logic              s_cmd_ready;
  logic              s_cmd_destroy;
  logic [CONN_W-1:0] s_cmd_conn;
  logic [ PSN_W-1:0] s_cmd_psn;
  logic              s_query_valid;
  logic              s_query_ready;
  logic [CONN_W-1:0] s_query_conn;
  logic              m_query_valid;
  logic [ PSN_W-1:0] m_query_expected;

  always #5 clk = !clk;

  vtr_gap_tracker #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .PSN_W     (PSN_W),
      .WINDOW    (WINDOW)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (init_done),
      .s_lookup_valid      (s_lookup_valid),
      .s_lookup_ready      (s_lookup_ready),
      .s_lookup_conn       (s_lookup_conn),
      .s_lookup_psn        (s_lookup_psn),
      .s_lookup_gen        (s_lookup_gen),
      .m_verdict_valid     (m_verdict_valid),
      .m_verdict_ready     (m_verdict_ready),
      .m_verdict_conn      (m_verdict_conn),
      .m_verdict_psn       (m_verdict_psn),
      .m_verdict_code      (m_verdict_code),
      .m_verdict_expected  (m_verdict_expected),
      .m_verdict_bitmap    (m_verdict_bitmap),
      .m_verdict_gap_opened(m_verdict_gap_opened),
      .m_verdict_gap_closed(m_verdict_gap_closed),
      .m_verdict_stale     (m_verdict_stale),
      .m_verdict_barred    (m_verdict_barred),
      .s_decide_valid      (s_decide_valid),
      .s_decide_ready      (s_decide_ready),
      .s_decide_commit     (s_decide_commit),
      .s_decide_mark       (1'b0),
      .s_cmd_valid         (s_cmd_valid),
      .s_cmd_ready         (s_cmd_ready),
      .s_cmd_destroy       (s_cmd_destroy),
      .s_cmd_conn          (s_cmd_conn),
      .s_cmd_psn           (s_cmd_psn),
      .s_cmd_gen           (s_cmd_gen),
      .s_query_valid       (s_query_valid),
      .s_query_ready       (s_query_ready),
      .s_query_conn        (s_query_conn),
      .m_query_valid       (m_query_valid),
      .m_query_expected    (m_query_expected)
  );

  // KNOBS
  int unsigned              seed;
  int                       op_count;
  int                       loss_percent;
  int                       reset_count;
  int                       command_permille;
  int                       active_count;
  int                       abort_percent;
  bit                       rate_mode;
  int                       errors;
  int                       cycle;

  // REFERENCE MODEL
  // Received bits are kept relative to the expected PSN. Ranges live in slots
  // with their absolute start PSN and length; each slot draws from bank
  // (slot + connection) mod 8.
  int unsigned              model_expected   [CONN_COUNT];
  int                       model_top        [CONN_COUNT];
  logic        [WINDOW-1:0] model_received   [CONN_COUNT];
  bit                       model_valid      [CONN_COUNT] [GAP_RANGES];
  int unsigned              model_start      [CONN_COUNT] [GAP_RANGES];
  int                       model_length     [CONN_COUNT] [GAP_RANGES];
  int                       model_free       [     BANKS];

  // Prediction for the verdict in hand
  int                       predict_code;
  int unsigned              predict_expected;
  int                       predict_top;
  logic        [WINDOW-1:0] predict_received;
  bit                       predict_valid    [GAP_RANGES];
  int unsigned              predict_start    [GAP_RANGES];
  int                       predict_length   [GAP_RANGES];
  bit                       predict_opened;
  bit                       predict_closed;
  int                       predict_alloc;
  int                       predict_free;

  function automatic int bank_of(input int conn, input int slot);
    return (slot + conn) % BANKS;
  endfunction

  function automatic void model_reset();
    for (int conn = 0; conn < CONN_COUNT; conn++) model_gen[conn] = 0;
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      model_expected[conn] = 0;
      model_top[conn] = 0;
      model_received[conn] = '0;
      for (int slot = 0; slot < GAP_RANGES; slot++) model_valid[conn][slot] = 1'b0;
    end
    for (int bank = 0; bank < BANKS; bank++) model_free[bank] = BANK_DEPTH;
  endfunction

  function automatic void model_release(input int conn);
    for (int slot = 0; slot < GAP_RANGES; slot++) begin
      if (model_valid[conn][slot]) model_free[bank_of(conn, slot)]++;
      model_valid[conn][slot] = 1'b0;
    end
    model_expected[conn] = 0;
    model_top[conn] = 0;
    model_received[conn] = '0;
  endfunction

  function automatic void model_create(input int conn, input int unsigned psn);
    model_release(conn);
    model_expected[conn] = psn;
  endfunction

  // Every missing PSN below the top lies in exactly one range, and nothing
  // at or above the top is received.
  function automatic void model_self_check(input int conn);
    for (int offset = 0; offset < WINDOW; offset++) begin
      int covering = 0;
      for (int slot = 0; slot < GAP_RANGES; slot++) begin
        if (predict_valid[slot] &&
            ((predict_expected + offset - predict_start[slot]) & PSN_MASK) <
            predict_length[slot]) begin
          covering++;
        end
      end
      if (offset < predict_top && !predict_received[offset] && covering != 1 ||
          (predict_received[offset] || offset >= predict_top) && covering != 0) begin
        $display("FAIL model: connection %0d offset %0d covered %0d times", conn, offset, covering);
        errors++;
      end
    end
    if (predict_top == 0 && predict_received != '0) begin
      $display("FAIL model: connection %0d has received bits with no top", conn);
      errors++;
    end
  endfunction

  function automatic void model_predict(input int conn, input int unsigned psn);
    int unsigned distance;
    int          offset;
    int          hit;
    int          advance;
    bit          need_new;
    predict_expected = model_expected[conn];
    predict_top      = model_top[conn];
    predict_received = model_received[conn];
    for (int slot = 0; slot < GAP_RANGES; slot++) begin
      predict_valid[slot]  = model_valid[conn][slot];
      predict_start[slot]  = model_start[conn][slot];
      predict_length[slot] = model_length[conn][slot];
    end
    predict_opened = 1'b0;
    predict_closed = 1'b0;
    predict_alloc = -1;
    predict_free = -1;

    distance = (psn - model_expected[conn]) & PSN_MASK;
    if (distance >= WINDOW) begin
      predict_code = (distance >= PSN_HALF) ? VERDICT_DUPLICATE : VERDICT_WINDOW;
      return;
    end
    offset = int'(distance);
    if (predict_received[offset]) begin
      predict_code = VERDICT_DUPLICATE;
      return;
    end

    // Which range changes, and whether a new one is needed
    need_new = 1'b0;
    hit = -1;
    if (offset < predict_top) begin
      for (int slot = 0; slot < GAP_RANGES; slot++) begin
        if (predict_valid[slot] && ((psn - predict_start[slot]) & PSN_MASK) < predict_length[slot])
          hit = slot;
      end
      if (hit < 0) begin
        $display("FAIL model: missing PSN %0h of connection %0d is in no range", psn, conn);
        errors++;
        predict_code = VERDICT_DUPLICATE;
        return;
      end
      need_new = predict_length[hit] > 2 && psn != predict_start[hit] &&
          psn != ((predict_start[hit] + predict_length[hit] - 1) & PSN_MASK);
    end else begin
      need_new = offset > predict_top;
    end
    if (need_new) begin
      for (int slot = 0; slot < GAP_RANGES; slot++) begin
        if (predict_alloc < 0 && !predict_valid[slot] && model_free[bank_of(conn, slot)] > 0)
          predict_alloc = slot;
      end
      if (predict_alloc < 0) begin
        predict_code = VERDICT_NO_RANGE;
        return;
      end
    end
    predict_code   = VERDICT_ACCEPT;
    predict_opened = need_new;

    // Range update: a split keeps the lower part in its slot
    if (hit >= 0) begin
      int unsigned range_end = (predict_start[hit] + predict_length[hit]) & PSN_MASK;
      if (predict_length[hit] == 1) begin
        predict_valid[hit] = 1'b0;
        predict_free = hit;
        predict_closed = 1'b1;
      end else if (psn == predict_start[hit]) begin
        predict_start[hit] = (predict_start[hit] + 1) & PSN_MASK;
        predict_length[hit]--;
      end else if (psn == ((range_end - 1) & PSN_MASK)) begin
        predict_length[hit]--;
      end else begin
        predict_length[hit] = int'((psn - predict_start[hit]) & PSN_MASK);
        predict_valid[predict_alloc] = 1'b1;
        predict_start[predict_alloc] = (psn + 1) & PSN_MASK;
        predict_length[predict_alloc] = int'((range_end - psn - 1) & PSN_MASK);
      end
    end else if (need_new) begin
      predict_valid[predict_alloc]  = 1'b1;
      predict_start[predict_alloc]  = (predict_expected + predict_top) & PSN_MASK;
      predict_length[predict_alloc] = offset - predict_top;
    end

    // Received set, top and the new expected PSN
    predict_received[offset] = 1'b1;
    if (offset + 1 > predict_top) predict_top = offset + 1;
    advance = 0;
    while (advance < WINDOW && predict_received[advance]) advance++;
    predict_received = predict_received >> advance;
    predict_top -= advance;
    predict_expected = (predict_expected + advance) & PSN_MASK;
    model_self_check(conn);
  endfunction

  function automatic void model_commit(input int conn);
    model_expected[conn] = predict_expected;
    model_top[conn] = predict_top;
    model_received[conn] = predict_received;
    for (int slot = 0; slot < GAP_RANGES; slot++) begin
      model_valid[conn][slot]  = predict_valid[slot];
      model_start[conn][slot]  = predict_start[slot];
      model_length[conn][slot] = predict_length[slot];
    end
    if (predict_alloc >= 0) model_free[bank_of(conn, predict_alloc)]--;
    if (predict_free >= 0) model_free[bank_of(conn, predict_free)]++;
  endfunction

  // SENDER STATE
  int unsigned next_psn [CONN_COUNT];
  int unsigned resend   [CONN_COUNT] [$];
  int          hot_conn;

  typedef struct packed {
    logic [CONN_W-1:0] conn;
    logic [PSN_W-1:0]  psn;
    logic              stale;
  } lookup_t;

  // Generation of each connection. Every 37th lookup and every third
  // destroy carry a stale one, chosen without random draws so that a seed's
  // traffic stays as it was.
  int model_gen[CONN_COUNT];
  int count_stale;
  int count_stale_destroy;

  lookup_t issued           [$];
  int      lookup_count;

  // Statistics
  int      count_code       [4];
  int      count_opened;
  int      count_closed;
  int      count_commit;
  int      count_abort;
  int      count_wrap;
  int      count_pool_empty;
  int      count_same_conn;
  int      count_stall;
  int      count_commands;
  int      count_queries;
  int      count_resets;
  int      last_lookup_conn;
  int      verdict_idle;

  function automatic int unsigned initial_psn();
    if ($urandom_range(0, 1) == 0) return PSN_MASK - $urandom_range(0, 150);
    return $urandom() & PSN_MASK;
  endfunction

  function automatic void sender_reset(input int conn, input int unsigned psn);
    next_psn[conn] = psn;
    resend[conn].delete();
  endfunction

  // Next PSN to offer for a connection: new data with loss, a resend,
  // a duplicate or a stray PSN.
  function automatic int unsigned pick_psn(input int conn);
    int          choice = $urandom_range(0, 99);
    int unsigned ahead = (next_psn[conn] - model_expected[conn]) & PSN_MASK;
    int unsigned psn;
    if (resend[conn].size() > 0 && (choice < 30 || (ahead >= WINDOW - 4 && ahead < PSN_HALF))) begin
      int index = $urandom_range(0, resend[conn].size() - 1);
      psn = resend[conn][index];
      resend[conn].delete(index);
      return psn;
    end
    if (choice < 38) return (next_psn[conn] - 1 - $urandom_range(0, 80)) & PSN_MASK;
    if (choice < 40) return $urandom() & PSN_MASK;
    psn = next_psn[conn];
    next_psn[conn] = (next_psn[conn] + 1) & PSN_MASK;
    while (($urandom_range(
        0, 99
    ) < loss_percent) && (((next_psn[conn] - model_expected[conn]) & PSN_MASK) < WINDOW + 8)) begin
      resend[conn].push_back(psn);
      psn = next_psn[conn];
      next_psn[conn] = (next_psn[conn] + 1) & PSN_MASK;
    end
    return psn;
  endfunction

  // RESPONDER
  // Runs on the falling edge: it reads the verdict, sets ready and the
  // decision for the coming rising edge, and moves the model at that point.
  int          decide_countdown;
  bit          decide_pending;
  bit          decide_value;
  int          decide_conn;
  int unsigned decide_psn;

  task automatic check_verdict();
    lookup_t expect_lookup;
    if (issued.size() == 0) begin
      $display("FAIL verdict with no lookup outstanding");
      errors++;
      return;
    end
    expect_lookup = issued.pop_front();
    if (m_verdict_conn !== expect_lookup.conn || m_verdict_psn !== expect_lookup.psn) begin
      $display("FAIL verdict for %0d/%0h, lookup was %0d/%0h", m_verdict_conn, m_verdict_psn,
               expect_lookup.conn, expect_lookup.psn);
      errors++;
    end
    model_predict(int'(expect_lookup.conn), expect_lookup.psn);
    if (expect_lookup.stale) begin
      predict_code = VERDICT_WINDOW;
      count_stale++;
    end
    // No refusal is marked here, so no verdict is barred
    if (m_verdict_barred !== 1'b0) begin
      $display("FAIL connection %0d PSN %0h: barred with no refusal marked", expect_lookup.conn,
               expect_lookup.psn);
      errors++;
    end
    if (m_verdict_stale !== expect_lookup.stale) begin
      $display("FAIL connection %0d PSN %0h: stale flag %b, lookup stale %b", expect_lookup.conn,
               expect_lookup.psn, m_verdict_stale, expect_lookup.stale);
      errors++;
    end
    if (int'(m_verdict_code) != predict_code) begin
      $display("FAIL connection %0d PSN %0h: verdict %0d, model %0d", expect_lookup.conn,
               expect_lookup.psn, m_verdict_code, predict_code);
      errors++;
    end else if ((m_verdict_expected !== predict_expected[PSN_W-1:0] ||
                  m_verdict_bitmap !== predict_received ||
                  m_verdict_gap_opened !== predict_opened ||
                  m_verdict_gap_closed !== predict_closed)) begin
      $display("FAIL connection %0d PSN %0h: snapshot %0h %016h %b%b, model %0h %016h %b%b",
               expect_lookup.conn, expect_lookup.psn, m_verdict_expected, m_verdict_bitmap,
               m_verdict_gap_opened, m_verdict_gap_closed, predict_expected, predict_received,
               predict_opened, predict_closed);
      errors++;
    end
    count_code[predict_code]++;
    if (predict_code == VERDICT_NO_RANGE) begin
      int used = 0;
      foreach (predict_valid[slot]) used += predict_valid[slot];
      if (used < GAP_RANGES) count_pool_empty++;
    end
    if (predict_code == VERDICT_ACCEPT) begin
      count_opened += predict_opened;
      count_closed += predict_closed;
      if (predict_expected < model_expected[expect_lookup.conn]) count_wrap++;
    end
    decide_conn  = int'(expect_lookup.conn);
    decide_psn   = expect_lookup.psn;
    decide_value = (predict_code == VERDICT_ACCEPT) && ($urandom_range(0, 99) >= abort_percent);
  endtask

  task automatic finish_decision();
    int unsigned psn = decide_psn;
    if (decide_value) begin
      model_commit(decide_conn);
      count_commit++;
    end else begin
      count_abort += (predict_code == VERDICT_ACCEPT);
      if (predict_code != VERDICT_DUPLICATE &&
          ((next_psn[decide_conn] - psn) & PSN_MASK) - 1 < PSN_HALF / 2) begin
        resend[decide_conn].push_back(psn);
      end
    end
    s_decide_valid  = 1'b1;
    s_decide_commit = decide_value;
  endtask

  initial begin
    m_verdict_ready = 1'b0;
    s_decide_valid  = 1'b0;
    s_decide_commit = 1'b0;
    decide_pending  = 1'b0;
    forever begin
      @(negedge clk);
      s_decide_valid  = 1'b0;
      s_decide_commit = 1'b0;
      if (rst !== 1'b0) begin
        decide_pending  = 1'b0;
        m_verdict_ready = $urandom_range(0, 1);
      end else if (decide_pending) begin
        m_verdict_ready = $urandom_range(0, 1);
        decide_countdown--;
        if (decide_countdown == 0) begin
          finish_decision();
          decide_pending = 1'b0;
        end
      end else begin
        m_verdict_ready = rate_mode ? 1'b1 : ($urandom_range(0, 99) < 70);
        if (m_verdict_valid && m_verdict_ready) begin
          check_verdict();
          decide_countdown = rate_mode ? 2 : $urandom_range(0, 2);
          if (decide_countdown == 0) begin
            finish_decision();
          end else begin
            decide_pending = 1'b1;
          end
        end
      end
    end
  end

  // DRIVER
  // Called on a falling edge; returns on the falling edge after the handshake.
  task automatic send_lookup(input int conn, input int unsigned psn);
    lookup_t entry;
    s_lookup_valid = 1'b1;
    s_lookup_conn  = conn[CONN_W-1:0];
    s_lookup_psn   = psn[PSN_W-1:0];
    entry.stale    = (lookup_count % 37 == 36);
    s_lookup_gen   = 8'(model_gen[conn] + entry.stale);
    #1;
    while (!s_lookup_ready) begin
      count_stall++;
      @(negedge clk);
      #1;
    end
    entry.conn = conn[CONN_W-1:0];
    entry.psn  = psn[PSN_W-1:0];
    issued.push_back(entry);
    lookup_count++;
    if (conn == last_lookup_conn) count_same_conn++;
    last_lookup_conn = conn;
    @(negedge clk);
    s_lookup_valid = 1'b0;
  endtask

  task automatic send_command(input bit destroy, input int conn, input int unsigned psn,
                              input bit stale = 0);
    s_cmd_valid   = 1'b1;
    s_cmd_destroy = destroy;
    s_cmd_conn    = conn[CONN_W-1:0];
    s_cmd_psn     = psn[PSN_W-1:0];
    s_cmd_gen     = 8'(destroy ? model_gen[conn] + stale : model_gen[conn] + 1);
    #1;
    while (!s_cmd_ready) begin
      @(negedge clk);
      #1;
    end
    if (destroy && !stale) begin
      model_release(conn);
    end else if (!destroy) begin
      model_gen[conn] = (model_gen[conn] + 1) % 256;
      model_create(conn, psn);
    end
    count_stale_destroy += stale;
    count_commands++;
    @(negedge clk);
    s_cmd_valid = 1'b0;
  endtask

  // The answer is valid in the cycle after the handshake.
  task automatic send_query(input int conn);
    int unsigned expected;
    s_query_valid = 1'b1;
    s_query_conn  = conn[CONN_W-1:0];
    #1;
    while (!s_query_ready) begin
      @(negedge clk);
      #1;
    end
    expected = model_expected[conn];
    @(negedge clk);
    s_query_valid = 1'b0;
    if (m_query_valid !== 1'b1) begin
      $display("FAIL query of connection %0d got no answer", conn);
      errors++;
    end else if (m_query_expected !== expected[PSN_W-1:0]) begin
      $display("FAIL query of connection %0d: expected PSN %h, model %h", conn, m_query_expected,
               expected);
      errors++;
    end
    count_queries++;
  endtask

  task automatic create_all();
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      int unsigned psn = initial_psn();
      send_command(1'b0, conn, psn);
      sender_reset(conn, psn);
    end
  endtask

  task automatic wait_drained();
    int waited = 0;
    while ((issued.size() != 0 || decide_pending) && waited < STALL_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= STALL_CYCLES) begin
      $display("FAIL %0d lookups never got a verdict", issued.size());
      errors++;
    end
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it ends:
  // both ports must hold ready low until the sweep is over.
  task automatic reset_now(input int cycles);
    rst = 1'b1;
    s_lookup_valid = 1'b0;
    s_cmd_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    issued.delete();
    model_reset();
    for (int conn = 0; conn < CONN_COUNT; conn++) sender_reset(conn, 0);
    count_resets++;
    s_lookup_valid = 1'b1;
    s_lookup_conn  = '0;
    s_lookup_psn   = '0;
    s_cmd_valid    = 1'b0;
    #1;
    if (s_lookup_ready || s_cmd_ready || s_query_ready || s_decide_ready || m_verdict_valid) begin
      $display("FAIL a port is open in the first cycle after reset");
      errors++;
    end
    send_lookup(0, 0);
    wait_drained();
  endtask

  function automatic int pick_conn();
    if ($urandom_range(0, 99) < 40) return hot_conn;
    hot_conn = $urandom_range(0, active_count - 1);
    return hot_conn;
  endfunction

  task automatic run_traffic(input int count);
    int reset_at[$];
    for (int index = 0; index < reset_count; index++)
      reset_at.push_back($urandom_range(1, count - 1));
    for (int op = 0; op < count; op++) begin
      int conn = pick_conn();
      bit reset_here = 1'b0;
      foreach (reset_at[index]) begin
        if (reset_at[index] == op) reset_here = 1'b1;
      end
      if (reset_here) begin
        // Verdicts and decisions are in flight when reset hits
        reset_now($urandom_range(1, 4));
        create_all();
      end
      if ($urandom_range(0, 999) < command_permille) begin
        int unsigned psn = initial_psn();
        // A destroy of another generation leaves the connection as it is
        if (count_commands % 3 == 0) send_command(1'b1, conn, 0, 1'b1);
        send_command(1'b1, conn, 0);
        send_command(1'b0, conn, psn);
        sender_reset(conn, psn);
      end
      send_lookup(conn, pick_psn(conn));
      // Queries draw no random numbers, so the traffic of a seed stays as it was
      if (op % 50 == 49) send_query(conn);
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 8)) @(negedge clk);
      end
    end
    wait_drained();
  endtask

  // PSN WRAP
  // Random traffic crosses the wrap only where a connection starts close to it
  // and then gets enough of its packets through, which two ranges often
  // prevent. One connection is created a few PSNs short of the wrap and driven
  // across it with the same loss, duplicates and aborts.
  task automatic run_wrap();
    int          conn = $urandom_range(0, active_count - 1);
    int unsigned psn = PSN_MASK - $urandom_range(0, 7);
    int          wraps_before = count_wrap;
    send_command(1'b1, conn, 0);
    send_command(1'b0, conn, psn);
    sender_reset(conn, psn);
    for (int op = 0; op < 1000 && count_wrap == wraps_before; op++) begin
      send_lookup(conn, pick_psn(conn));
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 8)) @(negedge clk);
      end
    end
    wait_drained();
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // MAIN
  initial begin
    errors = 0;
    cycle = 0;
    lookup_count = 0;
    hot_conn = 0;
    last_lookup_conn = -1;
    rst = 1'b1;
    s_lookup_valid = 1'b0;
    s_lookup_conn = '0;
    s_lookup_psn = '0;
    s_cmd_valid = 1'b0;
    s_cmd_destroy = 1'b0;
    s_cmd_conn = '0;
    s_cmd_psn = '0;
    s_query_valid = 1'b0;
    s_query_conn = '0;
    s_lookup_gen = '0;
    s_cmd_gen = '0;
    count_queries = 0;
    count_stale = 0;
    count_stale_destroy = 0;
    foreach (count_code[index]) count_code[index] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", op_count)) op_count = 3000;
    if (!$value$plusargs("loss=%d", loss_percent)) loss_percent = 6;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 2;
    if (!$value$plusargs("commands=%d", command_permille)) command_permille = 8;
    if (!$value$plusargs("active=%d", active_count)) active_count = CONN_COUNT;
    if (!$value$plusargs("abort=%d", abort_percent)) abort_percent = 12;
    rate_mode = $test$plusargs("rate");
    if (active_count > CONN_COUNT) active_count = CONN_COUNT;
    void'($urandom(seed));
    $display("gap tracker bench: %0d connections, %0d ranges, seed %0d", CONN_COUNT, GAP_RANGES,
             seed);

    repeat (3) @(negedge clk);
    reset_now(2);
    create_all();

    if (rate_mode) begin
      run_rate_check();
    end else begin
      run_traffic(op_count);
      run_wrap();
    end

    $display("verdicts: accept %0d duplicate %0d window %0d no-range %0d", count_code[0],
             count_code[1], count_code[2], count_code[3]);
    $display("commits %0d aborts %0d opened %0d closed %0d wraps %0d same-connection %0d",
             count_commit, count_abort, count_opened, count_closed, count_wrap, count_same_conn);
    $display("commands %0d resets %0d no-range with a free slot %0d", count_commands, count_resets,
             count_pool_empty);
    $display("queries %0d, stale lookups %0d, stale destroys %0d", count_queries, count_stale,
             count_stale_destroy);
    check_coverage();
    if (errors == 0) begin
      $display("PASS gap tracker, seed %0d", seed);
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Scenario coverage that the knobs are meant to reach
  task automatic check_coverage();
    if (rate_mode) return;
    if (count_code[VERDICT_ACCEPT] == 0 || count_code[VERDICT_DUPLICATE] == 0 ||
        count_opened == 0 || count_closed == 0 || count_abort == 0 || count_wrap == 0 ||
        count_queries == 0 || count_stale == 0) begin
      $display("FAIL traffic missed a basic case");
      errors++;
    end
    if (loss_percent >= 30 && count_pool_empty == 0) begin
      $display("FAIL lossy traffic never exhausted a connection or the pool");
      errors++;
    end
  endtask

  // THROUGHPUT
  // One lookup every six cycles with the decision two cycles after each
  // verdict: first one connection back to back, then a random mix. The
  // unit must never hold a lookup back.
  task automatic run_rate_check();
    int stalls_before;
    for (int round = 0; round < 2; round++) begin
      repeat (8) @(negedge clk);
      stalls_before = count_stall;
      for (int op = 0; op < op_count; op++) begin
        int conn = (round == 0) ? 5 % CONN_COUNT : $urandom_range(0, CONN_COUNT - 1);
        send_lookup(conn, pick_psn(conn));
        repeat (5) @(negedge clk);
      end
      wait_drained();
      if (count_stall != stalls_before) begin
        $display("FAIL round %0d: %0d lookups held back at one per six cycles", round,
                 count_stall - stalls_before);
        errors++;
      end else begin
        $display("PASS round %0d: %0d lookups at one per six cycles, none held back", round,
                 op_count);
      end
    end
  endtask

endmodule

// Unit testbench of the retransmission timers against a reference model.
`include "vtr_defs.vh"

module vtr_rto_timer_tb;

`ifdef RTO_TB_SMALL
  localparam CONN_COUNT = 16;
  localparam NEAR_SLOTS = 16;
  localparam FAR_SLOTS = 8;
  localparam TICK_CYCLES = 32;
  localparam RTO_MIN = 1;
  localparam RTO_MAX = 40;
  localparam RTO_DRAW = 40;
`elsif RTO_TB_PRODUCT_TICK
  localparam CONN_COUNT = 4096;
  localparam NEAR_SLOTS = 2048;
  localparam FAR_SLOTS = 1024;
  localparam TICK_CYCLES = `VTR_TICK_CYCLES;
  localparam RTO_MIN = 8;
  localparam RTO_MAX = 1001001;
  localparam RTO_DRAW = 6000;
`else
  localparam CONN_COUNT = 4096;
  localparam NEAR_SLOTS = 2048;
  localparam FAR_SLOTS = 1024;
  localparam TICK_CYCLES = 64;
  localparam RTO_MIN = 8;
  localparam RTO_MAX = 1001001;
  localparam RTO_DRAW = 6000;
`endif
`ifdef RTO_TB_PROBE
  localparam PROBE_SHIFT = `VTR_PROBE_SHIFT;
`else
  localparam PROBE_SHIFT = 0;
`endif
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam TICK_W = $clog2(NEAR_SLOTS) + $clog2(FAR_SLOTS);
  localparam RTO_W = `VTR_RTO_W;
  localparam COUNT_W = `VTR_ARM_COUNT_W;
  localparam RETRY_W = 4;
  localparam RETRY_SATURATE = 31;
  localparam TICK_MASK = (1 << TICK_W) - 1;
  localparam SPLICE_SLACK = 9;  // one cycle of command latency and eight of splice latency
  localparam SPLICE_TURN = 8;  // cycles a splice takes from the pop stream

  // DUT
  logic               clk;
  logic               rst;
  logic               s_arm_valid;
  logic               s_arm_ready;
  logic [ CONN_W-1:0] s_arm_conn;
  logic               s_arm_cancel;
  logic               s_arm_reset_backoff;
  logic               s_setup_valid;
  logic               s_setup_ready;
  logic [ CONN_W-1:0] s_setup_conn;
  logic               s_setup_destroy;
  logic               s_setup_modify;
  logic [  RTO_W-1:0] s_setup_rto;
  logic               s_query_valid;
  logic               s_query_ready;
  logic [ CONN_W-1:0] s_query_conn;
  logic               m_query_valid;
  logic [  RTO_W-1:0] m_query_rto;
  logic [RETRY_W-1:0] retry_limit;
  logic               m_expiry_valid;
  logic               m_expiry_ready;
  logic [ CONN_W-1:0] m_expiry_conn;
  logic [COUNT_W-1:0] m_expiry_count;
  logic               m_expiry_retry_exceeded;
  logic [ TICK_W-1:0] m_expiry_deadline;
  logic               m_expiry_probe;
  logic               init_done;
  logic [ TICK_W-1:0] tick_now;
  logic               fire_valid;
  logic [ TICK_W-1:0] fire_tick;

  vtr_rto_timer #(
      .CONN_COUNT (CONN_COUNT),
      .NEAR_SLOTS (NEAR_SLOTS),
      .FAR_SLOTS  (FAR_SLOTS),
      .TICK_CYCLES(TICK_CYCLES),
      .RTO_MIN    (RTO_MIN),
      .RTO_MAX    (RTO_MAX),
      .PROBE_SHIFT(PROBE_SHIFT),
      .RETRY_W    (RETRY_W)
  ) dut (
      .clk                    (clk),
      .rst                    (rst),
      .s_arm_valid            (s_arm_valid),
      .s_arm_ready            (s_arm_ready),
      .s_arm_conn             (s_arm_conn),
      .s_arm_cancel           (s_arm_cancel),
      .s_arm_reset_backoff    (s_arm_reset_backoff),
      .s_setup_valid          (s_setup_valid),
      .s_setup_ready          (s_setup_ready),
      .s_setup_conn           (s_setup_conn),
      .s_setup_destroy        (s_setup_destroy),
      .s_setup_modify         (s_setup_modify),
      .s_setup_rto            (s_setup_rto),
      .s_query_valid          (s_query_valid),
      .s_query_ready          (s_query_ready),
      .s_query_conn           (s_query_conn),
      .m_query_valid          (m_query_valid),
      .m_query_rto            (m_query_rto),
      .retry_limit            (retry_limit),
      .m_expiry_valid         (m_expiry_valid),
      .m_expiry_ready         (m_expiry_ready),
      .m_expiry_conn          (m_expiry_conn),
      .m_expiry_count         (m_expiry_count),
      .m_expiry_retry_exceeded(m_expiry_retry_exceeded),
      .m_expiry_deadline      (m_expiry_deadline),
      .m_expiry_probe         (m_expiry_probe),
      .init_done              (init_done),
      .tick_now               (tick_now),
      .fire_valid             (fire_valid),
      .fire_tick              (fire_tick)
  );

  // REFERENCE MODEL
  bit created[CONN_COUNT];
  int rto_init[CONN_COUNT];
  int rto[CONN_COUNT];
  int retry[CONN_COUNT];
  int arm_count[CONN_COUNT];
  bit live[CONN_COUNT];
  bit live_fired[CONN_COUNT];
  bit live_resolved[CONN_COUNT];
  longint live_cycle[CONN_COUNT];
  int live_rto[CONN_COUNT];
  int live_deadline[CONN_COUNT];
  int live_number[CONN_COUNT];
  bit live_probe[CONN_COUNT];  // the next firing is the probe
  int live_span[CONN_COUNT];  // ticks from the arming to this firing's deadline
  bit live_clamped[CONN_COUNT];  // resumed two ticks on after a late probe
  longint live_limit[CONN_COUNT];  // last cycle the firing may come

  longint cycle;

  // Expiries taken into the output queue and not yet offered
  typedef struct {
    int conn;
    int count;
    bit exceeded;
    int deadline;
    bit probe;
    bit timed;  // not resumed two ticks on after a late probe
    longint due;
  } expected_t;
  expected_t expected_out[$];
  bit offer_check;  // every expiry offered in the tick after its deadline's tick, at the latest
  int offers_timed;
  int offers_late;
  longint max_offer_late;  // cycles after RTO x TICK_CYCLES from the command
  longint max_offer_tick_late;  // cycles after the start of the deadline tick
  int last_tick;
  longint tick_start_cycle;
  longint offers_first;
  longint offers_last;
  int errors;
  int expiries;
  int exceeded_count;
  int withdrawn;
  int probes;
  int late_resumes;
  int firings;
  int max_fire_late;
  int max_group;
  int cascades;
  int tails_forwarded;
  bit offered_before;
  bit arm_pending;
  int arm_pending_conn;
  string scenario;
  int seed;
  int ready_percent;
  int queries;
  int modifies;
  bit query_pending;
  bit query_created;
  int query_expected;
  int query_conn;

  function automatic int clamp_rto(input int value);
    if (value < RTO_MIN) return RTO_MIN;
    if (value > RTO_MAX) return RTO_MAX;
    return value;
  endfunction

  task automatic model_reset();
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      created[conn]   = 1'b0;
      live[conn]      = 1'b0;
      arm_count[conn] = 0;
    end
    arm_pending    = 1'b0;
    offered_before = 1'b0;
    expected_out.delete();
    query_pending  = 1'b0;
  endtask

  function automatic void fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle++;

    // Far entries moved to the near wheel, and probes linked by the pop
    // stream behind the probe just linked, counted only to show coverage
    if (!rst && dut.engine_reg == 3'd2 && dut.op_reg == 3'd5) cascades++;
    if (!rst && dut.u_pop.p3_valid_reg && dut.u_pop.tail_fwd_valid_reg &&
        dut.u_pop.tail_fwd_slot_reg == dut.u_pop.p3_slot_reg)
      tails_forwarded++;
    if (int'(tick_now) != last_tick) begin
      last_tick = int'(tick_now);
      tick_start_cycle = cycle;
    end
    if (rst) begin
      model_reset();
    end else begin
      // Deadline of the arming accepted in the previous cycle
      if (arm_pending) begin
        live_deadline[arm_pending_conn] = (int'(tick_now) + live_span[arm_pending_conn] + 1) & TICK_MASK;
        live_resolved[arm_pending_conn] = 1'b1;
        arm_pending = 1'b0;
      end

      // Firing of one tick
      if (fire_valid) begin
        int group;
        group = 0;
        for (int conn = 0; conn < CONN_COUNT; conn++) begin
          if (live[conn] && live_resolved[conn] && !live_fired[conn] &&
              (live_deadline[conn] == int'(fire_tick))) begin
            longint due;
            longint late;
            due = live_cycle[conn] + longint'(live_span[conn]) * TICK_CYCLES;
            late = cycle - due;
            live_fired[conn] = 1'b1;
            group++;
            if (live_clamped[conn]) begin
              late = 0;
            end else if (cycle < due) begin
              fail($sformatf("conn %0d fired %0d cycles before its deadline", conn, due - cycle));
            end else if (late > TICK_CYCLES + SPLICE_SLACK) begin
              fail($sformatf("conn %0d fired %0d cycles after its deadline", conn, late));
            end
            if (late > max_fire_late) max_fire_late = int'(late);
          end
        end
        firings += group;
        if (group > max_group) max_group = group;
      end

      // Expiry taken into the output queue, where the arming is settled:
      // a later command no longer withdraws it.
      if (dut.u_pop.out_push) begin
        int conn;
        int q_count;
        bit q_exceeded;
        int q_deadline;
        bit q_probe;
        logic [CONN_W-1:0] q_conn_bits;
        logic [COUNT_W-1:0] q_count_bits;
        logic [TICK_W-1:0] q_deadline_bits;
        expected_t entry;
        {q_conn_bits, q_count_bits, q_exceeded, q_deadline_bits, q_probe} = dut.u_pop.out_push_data;
        conn = int'(q_conn_bits);
        q_count = int'(q_count_bits);
        q_deadline = int'(q_deadline_bits);
        entry.conn = conn;
        entry.count = q_count;
        entry.exceeded = q_exceeded;
        entry.deadline = q_deadline;
        entry.probe = q_probe;
        entry.timed = 1'b0;
        if (!live[conn]) begin
          fail($sformatf("expiry of conn %0d with no live arming", conn));
        end else begin
          if (!live_fired[conn]) begin
            fail($sformatf("expiry of conn %0d before its tick fired", conn));
          end
          if (q_count != live_number[conn]) begin
            fail($sformatf("conn %0d arming count %0d, expected %0d", conn, q_count,
                           live_number[conn]));
          end
          if (q_deadline != live_deadline[conn]) begin
            fail($sformatf("conn %0d deadline %0d, expected %0d", conn, q_deadline,
                           live_deadline[conn]));
          end
          if (q_probe != live_probe[conn]) begin
            fail($sformatf("conn %0d probe flag %0b, expected %0b", conn, q_probe,
                           live_probe[conn]));
          end
          entry.timed = !live_clamped[conn];
          entry.due   = live_cycle[conn] + longint'(live_span[conn]) * TICK_CYCLES;
        end
        if (live[conn] && live_probe[conn]) begin
          // The arming goes on to the rest of its RTO, or two ticks on when
          // that deadline has passed.
          int rest;
          int resumed;
          int lead;
          rest = rto[conn] - (rto[conn] >> PROBE_SHIFT);
          resumed = (live_deadline[conn] + rest) & TICK_MASK;
          lead = (resumed - int'(tick_now) - 1) & TICK_MASK;
          if (q_exceeded) fail($sformatf("conn %0d probe flagged retry exceeded", conn));
          live_probe[conn] = 1'b0;
          live_fired[conn] = 1'b0;
          live_span[conn] += rest;
          if ((lead == 0) || (lead >= (TICK_MASK + 1) / 2)) begin
            live_clamped[conn]  = 1'b1;
            live_deadline[conn] = (int'(tick_now) + 2) & TICK_MASK;
            late_resumes++;
            live_limit[conn] = cycle + 3 * TICK_CYCLES + SPLICE_SLACK;
          end else begin
            live_deadline[conn] = resumed;
            live_limit[conn]    = live_cycle[conn] + longint'(live_span[conn] + 1) * TICK_CYCLES +
                SPLICE_SLACK;
          end
          probes++;
        end else if (live[conn]) begin
          rto[conn]   = (2 * rto[conn] > RTO_MAX) ? RTO_MAX : 2 * rto[conn];
          retry[conn] = (retry[conn] < RETRY_SATURATE) ? retry[conn] + 1 : retry[conn];
          if (q_exceeded != (retry[conn] > int'(retry_limit))) begin
            fail($sformatf("conn %0d retry exceeded %0b after %0d retries", conn, q_exceeded,
                           retry[conn]));
          end
          if (q_exceeded) exceeded_count++;
          live[conn] = 1'b0;
          expiries++;
        end
        expected_out.push_back(entry);
      end

      // Expiry offered, in the order taken, and timed at the port
      if (m_expiry_valid && !offered_before) begin
        expected_t entry;
        if (expected_out.size() == 0) begin
          fail($sformatf("expiry of conn %0d offered but never taken", m_expiry_conn));
        end else begin
          entry = expected_out.pop_front();
          if (int'(m_expiry_conn) != entry.conn || int'(m_expiry_count) != entry.count ||
              m_expiry_retry_exceeded != entry.exceeded ||
              int'(m_expiry_deadline) != entry.deadline || m_expiry_probe != entry.probe) begin
            fail($sformatf("expiry of conn %0d offered, conn %0d taken", m_expiry_conn,
                           entry.conn));
          end
          if (entry.timed) begin
            longint late;
            longint tick_late;
            int ticks_after;
            late = cycle - entry.due;
            ticks_after = (int'(tick_now) - entry.deadline) & TICK_MASK;
            tick_late = cycle - tick_start_cycle + longint'(ticks_after) * TICK_CYCLES;
            if (tick_late > max_offer_tick_late) max_offer_tick_late = tick_late;
            offers_timed++;
            if (cycle < entry.due) begin
              fail($sformatf("conn %0d offered %0d cycles before its deadline", entry.conn,
                             entry.due - cycle));
            end
            if (late > max_offer_late) max_offer_late = late;
            if (ticks_after != 0) offers_late++;
            if (offer_check && ticks_after != 0) begin
              fail($sformatf("conn %0d offered %0d cycles after its deadline, %0d ticks after its firing",
                             entry.conn, late, ticks_after));
            end
          end
          if (offers_first == 0) offers_first = cycle;
          offers_last = cycle;
        end
      end
      offered_before = m_expiry_valid && !m_expiry_ready;

      // Commands
      if (s_arm_valid && s_arm_ready) begin
        int conn;
        conn = int'(s_arm_conn);
        if (!init_done) fail("arm accepted during initialization");
        if (live[conn] && live_fired[conn]) withdrawn++;
        if (s_arm_cancel) begin
          live[conn] = 1'b0;
          if (created[conn] && s_arm_reset_backoff) begin
            rto[conn]   = rto_init[conn];
            retry[conn] = 0;
          end
        end else if (created[conn]) begin
          if (s_arm_reset_backoff) begin
            rto[conn]   = rto_init[conn];
            retry[conn] = 0;
          end
          arm_count[conn] = (arm_count[conn] + 1) % (1 << COUNT_W);
          live[conn] = 1'b1;
          live_fired[conn] = 1'b0;
          live_resolved[conn] = 1'b0;
          live_cycle[conn] = cycle;
          live_rto[conn] = rto[conn];
          live_probe[conn]    = (PROBE_SHIFT != 0) && (retry[conn] == 0) &&
              ((rto[conn] >> PROBE_SHIFT) != 0);
          live_span[conn] = live_probe[conn] ? (rto[conn] >> PROBE_SHIFT) : rto[conn];
          live_clamped[conn] = 1'b0;
          live_limit[conn] = cycle + longint'(live_span[conn] + 1) * TICK_CYCLES + SPLICE_SLACK;
          live_number[conn] = arm_count[conn];
          arm_pending = 1'b1;
          arm_pending_conn = conn;
        end
      end
      if (s_setup_valid && s_setup_ready) begin
        int conn;
        conn = int'(s_setup_conn);
        if (!init_done) fail("setup accepted during initialization");
        if (s_setup_modify && !s_setup_destroy) begin
          // A modify keeps the arming and its deadline
          modifies++;
          if (created[conn]) begin
            rto_init[conn] = clamp_rto(int'(s_setup_rto));
            rto[conn]      = rto_init[conn];
          end
        end else begin
          if (live[conn] && live_fired[conn]) withdrawn++;
          live[conn] = 1'b0;
        end
        if (s_setup_modify && !s_setup_destroy) begin
        end else if (s_setup_destroy) begin
          created[conn] = 1'b0;
        end else begin
          created[conn]   = 1'b1;
          rto_init[conn]  = clamp_rto(int'(s_setup_rto));
          rto[conn]       = rto_init[conn];
          retry[conn]     = 0;
          arm_count[conn] = 0;
        end
      end

      // Query answers, exactly two cycles after acceptance
      if (m_query_valid) begin
        if (!query_pending) begin
          fail("query answer with no query");
        end else if (query_created && int'(m_query_rto) != query_expected) begin
          fail($sformatf(
               "conn %0d query RTO %0d, expected %0d", query_conn, m_query_rto, query_expected));
        end
        query_pending = 1'b0;
      end
      if (s_query_valid && s_query_ready) begin
        if (!init_done) fail("query accepted during initialization");
        if (query_pending) fail("query accepted before the previous answer");
        query_conn     = int'(s_query_conn);
        query_pending  = 1'b1;
        query_created  = created[query_conn];
        query_expected = rto[query_conn];
        queries++;
      end

      // Armings whose tick passed without a firing
      if (cycle % TICK_CYCLES == 0) begin
        for (int conn = 0; conn < CONN_COUNT; conn++) begin
          if (live[conn] && !live_fired[conn] && (cycle > live_limit[conn])) begin
            fail($sformatf("conn %0d missed its firing", conn));
            live[conn] = 1'b0;
          end
        end
      end
    end
  end

  // DRIVERS
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    m_expiry_ready <= ($urandom_range(99) < ready_percent);
  end

  // The drivers change inputs at the falling edge, so the monitor and the DUT
  // sample them settled at the rising edge.
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic arm(input int conn, input bit cancel, input bit reset_backoff);
    s_arm_valid         = 1'b1;
    s_arm_conn          = conn[CONN_W-1:0];
    s_arm_cancel        = cancel;
    s_arm_reset_backoff = reset_backoff;
    #1;
    while (!s_arm_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_arm_valid = 1'b0;
  endtask

  task automatic setup(input int conn, input bit destroy, input int value);
    s_setup_valid   = 1'b1;
    s_setup_conn    = conn[CONN_W-1:0];
    s_setup_destroy = destroy;
    s_setup_modify  = 1'b0;
    s_setup_rto     = value[RTO_W-1:0];
    #1;
    while (!s_setup_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_setup_valid = 1'b0;
  endtask

  task automatic modify(input int conn, input int value);
    s_setup_valid   = 1'b1;
    s_setup_conn    = conn[CONN_W-1:0];
    s_setup_destroy = 1'b0;
    s_setup_modify  = 1'b1;
    s_setup_rto     = value[RTO_W-1:0];
    #1;
    while (!s_setup_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_setup_valid  = 1'b0;
    s_setup_modify = 1'b0;
  endtask

  // The answer comes two cycles after acceptance, and the monitor checks it.
  task automatic query(input int conn);
    s_query_valid = 1'b1;
    s_query_conn  = conn[CONN_W-1:0];
    #1;
    while (!s_query_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_query_valid = 1'b0;
    wait_cycles(2);
  endtask

  task automatic pulse_reset(input int length);
    rst = 1'b1;
    wait_cycles(length);
    rst = 1'b0;
  endtask

  // Every arming must reach the output before the drain ends.
  task automatic drain(input longint limit);
    longint start;
    bit     busy;
    start = cycle;
    do begin
      wait_cycles(64);
      busy = 1'b0;
      for (int conn = 0; conn < CONN_COUNT; conn++) begin
        if (live[conn]) busy = 1'b1;
      end
    end while (busy && (cycle - start < limit));
    if (busy) fail("armings still live at the end of the drain");
    wait_cycles(4 * TICK_CYCLES);
  endtask

  function automatic int draw_rto();
    int pick;
    pick = $urandom_range(99);
    if (pick < 3) return $urandom_range(RTO_MIN);
    if (pick < 10) return RTO_MIN;
    if (pick < 20) return $urandom_range(RTO_DRAW, RTO_MIN);
    return $urandom_range(RTO_DRAW / 4, RTO_MIN);
  endfunction

  // SCENARIOS
  task automatic random_arms(input int operations);
    for (int index = 0; index < operations; index++) begin
      int conn;
      int pick;
      conn = $urandom_range(CONN_COUNT - 1);
      pick = $urandom_range(99);
      if (pick < 50) arm(conn, 1'b0, $urandom_range(1));
      else if (pick < 68) arm(conn, 1'b1, 1'b0);
      else arm(conn, 1'b0, 1'b0);
      wait_cycles($urandom_range(4));
    end
  endtask

  // Creates and destroys run on their own port beside the arms.
  task automatic random_setups(input int operations);
    for (int index = 0; index < operations; index++) begin
      int conn;
      int pick;
      conn = $urandom_range(CONN_COUNT - 1);
      pick = $urandom_range(99);
      if (pick < 25) setup(conn, 1'b1, 0);
      else if (pick < 50) setup(conn, 1'b0, draw_rto());
      else if (pick < 70) modify(conn, draw_rto());
      else query(conn);
      wait_cycles($urandom_range(60));
    end
  endtask

  task automatic random_traffic(input int operations);
    fork
      random_arms(operations);
      random_setups(operations / 16);
    join
  endtask

  task automatic create_and_arm_all();
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      setup(conn, 1'b0, draw_rto());
    end
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      arm(conn, 1'b0, 1'b1);
    end
  endtask

  task automatic run_spread(input bit with_reset);
    int operations;
    operations = (CONN_COUNT > 64) ? 20000 : 100000;
    create_and_arm_all();
    random_traffic(operations / 2);
    if (with_reset) begin
      pulse_reset(3);
      // Offered in the first cycle after reset, taken only after the sweep
      setup(1, 1'b0, draw_rto());
      arm(1, 1'b0, 1'b1);
      create_and_arm_all();
    end
    random_traffic(operations / 2);
    drain(longint'(RTO_DRAW + 8) * TICK_CYCLES * 4);
  endtask

  // Every connection is armed to expire in the same tick.
  task automatic run_one_tick();
    int target;
    target = (int'(tick_now) + ((CONN_COUNT * 12) / TICK_CYCLES) + 64) & TICK_MASK;
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      int tries;
      tries = 0;
      do begin
        int lead;
        lead = ((target - int'(tick_now)) & TICK_MASK) - 1;
        setup(conn, 1'b0, lead);
        arm(conn, 1'b0, 1'b1);
        wait_cycles(1);
        tries++;
      end while ((live_deadline[conn] != target) && (tries < 4));
      if (live_deadline[conn] != target) fail($sformatf("conn %0d could not be aimed", conn));
    end
    drain(longint'(CONN_COUNT) * 16 + 4096 * TICK_CYCLES);
    if (max_group != CONN_COUNT) begin
      fail($sformatf("largest firing held %0d armings, expected %0d", max_group, CONN_COUNT));
    end

    // With ready always high the port offers one expiry a cycle, apart from
    // the splice of every tick the stream crosses.
    if (ready_percent >= 100) begin
      longint span;
      longint limit;
      span  = offers_last - offers_first + 1;
      limit = CONN_COUNT + SPLICE_TURN * (span / TICK_CYCLES + 2);
      $display("MEASURE %0d expiries offered in %0d cycles (at most %0d allowed)", CONN_COUNT,
               span, limit);
      if (span > limit) fail($sformatf("%0d expiries took %0d cycles at the port", CONN_COUNT, span));
    end
  endtask

  // Every connection armed, with deadlines spread so that each tick has
  // SPREAD_PER_TICK expiries due, fewer than its cycles.
  localparam SPREAD_PER_TICK = TICK_CYCLES * 9 / 10;

  task automatic run_expiry_spread();
    int base;
    base = (int'(tick_now) + ((CONN_COUNT * 12) / TICK_CYCLES) + 64) & TICK_MASK;
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      int target;
      int tries;
      target = (base + conn / SPREAD_PER_TICK) & TICK_MASK;
      tries  = 0;
      do begin
        int lead;
        lead = ((target - int'(tick_now)) & TICK_MASK) - 1;
        setup(conn, 1'b0, lead);
        arm(conn, 1'b0, 1'b1);
        wait_cycles(1);
        tries++;
      end while ((live_deadline[conn] != target) && (tries < 4));
      if (live_deadline[conn] != target) fail($sformatf("conn %0d could not be aimed", conn));
    end
    drain(longint'(CONN_COUNT) * 16 + 4096 * TICK_CYCLES);
    if (max_group > SPREAD_PER_TICK) begin
      fail($sformatf("largest firing held %0d armings, expected at most %0d", max_group,
                     SPREAD_PER_TICK));
    end
    if (offers_timed != CONN_COUNT) begin
      fail($sformatf("%0d expiries timed at the port, expected %0d", offers_timed, CONN_COUNT));
    end
  endtask

  // Backoff doubling up to the cap, retry limit, and reset of backoff
  task automatic run_backoff();
    int conns;
    conns = 4;
    retry_limit = 4'd3;
    setup(0, 1'b0, 1);
    setup(1, 1'b0, 3);
    setup(2, 1'b0, RTO_MAX / 2 + 1);
    setup(3, 1'b0, RTO_MAX + 100);
    for (int round = 0; round < 7; round++) begin
      for (int conn = 0; conn < conns; conn++) begin
        arm(conn, 1'b0, (round == 0) || (round == 5));
      end
      drain(longint'(RTO_MAX + 8) * TICK_CYCLES * 2);
    end
    if (exceeded_count == 0) fail("no expiry reported the retry limit");
    // The retry count saturates
    for (int round = 0; round < 36; round++) begin
      arm(0, 1'b0, 1'b0);
      drain(longint'(RTO_MAX + 8) * TICK_CYCLES * 2);
    end
    // A restart in the tick of the deadline withdraws or beats the expiry
    for (int round = 0; round < 40; round++) begin
      arm(0, 1'b0, 1'b1);
      wait_cycles(TICK_CYCLES + $urandom_range(2 * TICK_CYCLES));
    end
    drain(longint'(RTO_MAX + 8) * TICK_CYCLES * 2);
  endtask

  // A modify during a running arming keeps its deadline, and the next arming
  // takes the new RTO.
  task automatic run_modify();
    for (int round = 0; round < 40; round++) begin
      int conn;
      conn = $urandom_range(CONN_COUNT - 1);
      setup(conn, 1'b0, draw_rto());
      arm(conn, 1'b0, 1'b1);
      wait_cycles($urandom_range(3 * TICK_CYCLES));
      query(conn);
      modify(conn, draw_rto());
      query(conn);
      drain(longint'(RTO_MAX + 8) * TICK_CYCLES * 2);
      query(conn);
      arm(conn, 1'b0, 1'b0);
      query(conn);
      drain(longint'(RTO_MAX + 8) * TICK_CYCLES * 2);
      query(conn);
      arm(conn, 1'b1, 1'b1);
      query(conn);
    end
    if (modifies == 0 || queries == 0) fail("no modify or query was made");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "spread";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    void'($urandom(seed));
    cycle               = 0;
    errors              = 0;
    expiries            = 0;
    exceeded_count      = 0;
    withdrawn           = 0;
    probes              = 0;
    late_resumes        = 0;
    firings             = 0;
    max_fire_late       = 0;
    offers_timed        = 0;
    offers_late         = 0;
    max_offer_late      = 0;
    max_offer_tick_late = 0;
    last_tick           = -1;
    tick_start_cycle    = 0;
    offers_first        = 0;
    offers_last         = 0;
    offer_check         = $test$plusargs("offer_check");
    max_group           = 0;
    cascades            = 0;
    tails_forwarded     = 0;
    rst                 = 1'b1;
    s_arm_valid         = 1'b0;
    s_arm_conn          = '0;
    s_arm_cancel        = 1'b0;
    s_arm_reset_backoff = 1'b0;
    s_setup_valid       = 1'b0;
    s_setup_conn        = '0;
    s_setup_destroy     = 1'b0;
    s_setup_modify      = 1'b0;
    s_setup_rto         = '0;
    s_query_valid       = 1'b0;
    s_query_conn        = '0;
    queries             = 0;
    modifies            = 0;
    retry_limit         = 4'd7;
    m_expiry_ready      = 1'b0;
    model_reset();
    wait_cycles(5);
    rst = 1'b0;

    // Offered in the first cycle after reset, taken only after the sweep
    setup(0, 1'b0, RTO_MIN);
    wait (init_done);
    wait_cycles(1);

    case (scenario)
      "spread":   run_spread(1'b0);
      "reset":    run_spread(1'b1);
      "one_tick": run_one_tick();
      "expiry_spread": run_expiry_spread();
      "backoff":  run_backoff();
      "modify":   run_modify();
      default:    fail($sformatf("unknown scenario %s", scenario));
    endcase

    $display("scenario %s: %0d firings, %0d expiries, %0d withdrawn, %0d retry exceeded", scenario,
             firings, expiries, withdrawn, exceeded_count);
    $display("%0d queries, %0d modifies, %0d probes, %0d resumed late, %0d linked behind the probe before",
             queries, modifies, probes, late_resumes, tails_forwarded);
    if (PROBE_SHIFT != 0 && probes == 0) fail("no probe seen");
    $display(
        "largest firing %0d armings, latest firing %0d cycles after its deadline, %0d cascaded",
        max_group, max_fire_late, cascades);
    $display("MEASURE %0d expiries timed at m_expiry with %0d-cycle ticks: %0d offered after the end of their deadline tick, the latest %0d cycles (%0.1f ticks) after its deadline tick started and %0d cycles (%0.1f ticks) after RTO ticks from its command",
             offers_timed, TICK_CYCLES, offers_late, max_offer_tick_late,
             real'(max_offer_tick_late) / TICK_CYCLES, max_offer_late,
             real'(max_offer_late) / TICK_CYCLES);
    $display("first expiry offered at cycle %0d, last at %0d", offers_first, offers_last);
    if (expected_out.size() != 0) fail($sformatf("%0d expiries taken and never offered", expected_out.size()));
    if (scenario == "spread" && cascades == 0) fail("no far entry was cascaded");
    if (expiries == 0) fail("no expiry seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 64'd40000000;
    wait (cycle >= limit);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule

// Formal harness for the timer wheel at 2 connections, 8 near slots, 4 far slots and a 10-cycle tick.
module vtr_rto_timer_formal (
    input logic        clk,
    input logic        rst,
    input logic        s_arm_valid,
    input logic [ 0:0] s_arm_conn,
    input logic        s_arm_cancel,
    input logic        s_arm_reset_backoff,
    input logic        s_setup_valid,
    input logic [ 0:0] s_setup_conn,
    input logic        s_setup_destroy,
    input logic        s_setup_modify,
    input logic [19:0] s_setup_rto,
    input logic [ 3:0] retry_limit
);

  localparam int CONN_COUNT = 2;
  localparam int NEAR_SLOTS = 8;
  localparam int FAR_SLOTS = 4;
  localparam int TICK_CYCLES = 10;
  localparam int RTO_MIN = 1;
  localparam int RTO_MAX = 7;
  localparam int TICK_W = 5;
  localparam int COMMAND_GAP = 12;  // cycles between two accepted commands
  localparam int DELIVERY_BOUND = 24;  // cycles from a firing to its expiry, ready held high

  logic              s_arm_ready;
  logic              s_setup_ready;
  logic              m_expiry_valid;
  logic              m_expiry_ready;
  logic [       0:0] m_expiry_conn;
  logic [       3:0] m_expiry_count;
  logic              m_expiry_retry_exceeded;
  logic [TICK_W-1:0] m_expiry_deadline;
  logic              init_done;
  logic [TICK_W-1:0] tick_now;
  logic              fire_valid;
  logic [TICK_W-1:0] fire_tick;

  vtr_rto_timer #(
      .CONN_COUNT (CONN_COUNT),
      .NEAR_SLOTS (NEAR_SLOTS),
      .FAR_SLOTS  (FAR_SLOTS),
      .TICK_CYCLES(TICK_CYCLES),
      .RTO_MIN    (RTO_MIN),
      .RTO_MAX    (RTO_MAX),
      .PROBE_SHIFT(0),
      .RETRY_W    (4)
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
      .s_query_valid          (1'b0),
      .s_query_ready          (),
      .s_query_conn           (1'b0),
      .m_query_valid          (),
      .m_query_rto            (),
      .retry_limit            (retry_limit),
      .m_expiry_valid         (m_expiry_valid),
      .m_expiry_ready         (m_expiry_ready),
      .m_expiry_conn          (m_expiry_conn),
      .m_expiry_count         (m_expiry_count),
      .m_expiry_retry_exceeded(m_expiry_retry_exceeded),
      .m_expiry_deadline      (m_expiry_deadline),
      .m_expiry_probe         (),
      .init_done              (init_done),
      .tick_now               (tick_now),
      .fire_valid             (fire_valid),
      .fire_tick              (fire_tick)
  );

  assign m_expiry_ready = 1'b1;

  // ENVIRONMENT
  // Reset in the first cycle only, and commands no closer than the gap, which
  // keeps the small wheel's far periods long enough for their cascades.
  logic       first_cycle = 1'b1;
  logic [3:0] gap_count;
  logic [3:0] limit_reg;
  logic       arm_take;
  logic       setup_take;

  assign arm_take   = s_arm_valid && s_arm_ready;
  assign setup_take = s_setup_valid && s_setup_ready;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    limit_reg   <= retry_limit;
    if (rst) begin
      gap_count <= 4'd0;
    end else if (arm_take || setup_take) begin
      gap_count <= COMMAND_GAP[3:0];
    end else if (gap_count != 4'd0) begin
      gap_count <= gap_count - 4'd1;
    end
  end

  always @* begin
    if (first_cycle)
      assume (rst);
      else assume (!rst);
    if (gap_count != 4'd0) assume (!s_arm_valid && !s_setup_valid);
    if (s_arm_valid && s_setup_valid) assume (1'b0);
    if (!first_cycle) assume (retry_limit == limit_reg);
  end

  // WHEEL STATE
  localparam logic [2:0] ENG_UNLINK = 3'd2;
  localparam logic [2:0] ENG_PLACE = 3'd3;
  localparam logic [2:0] ENG_LINK = 3'd4;
  localparam logic [2:0] ENG_STREAM = 3'd7;
  localparam logic [2:0] OP_CASCADE = 3'd5;
  localparam logic [1:0] STATE_FAR = 2'd3;

  logic [TICK_W-1:0] near_lead;
  logic [       1:0] far_lead;

  assign near_lead = dut.placed_info_reg[dut.DEADLINE_LO+:TICK_W] - dut.spliced_tick_reg;
  assign far_lead  = dut.placed_deadline[3:2] - dut.now_reg[3:2];

  // SHADOW MODEL
  logic              created        [CONN_COUNT];
  logic [       2:0] rto_init       [CONN_COUNT];
  logic [       2:0] rto            [CONN_COUNT];
  logic [       4:0] retry          [CONN_COUNT];
  logic [       3:0] arm_count      [CONN_COUNT];
  logic              armed          [CONN_COUNT];
  logic              fired          [CONN_COUNT];
  logic [TICK_W-1:0] deadline       [CONN_COUNT];
  logic [       4:0] waited         [CONN_COUNT];
  logic              resolve;
  logic [       0:0] resolve_conn;
  logic [       2:0] resolve_rto;
  logic [TICK_W-1:0] shadow_tick;
  logic [       3:0] shadow_phase;
  logic              offered_before;
  logic              offer;
  logic [       2:0] clamped;

  assign offer = m_expiry_valid && !offered_before;

  // RTO and retry count with the expiry offered this cycle already applied
  logic [2:0] rto_now  [CONN_COUNT];
  logic [4:0] retry_now[CONN_COUNT];
  always @* begin
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      rto_now[conn]   = rto[conn];
      retry_now[conn] = retry[conn];
      if (offer && m_expiry_conn == conn) begin
        rto_now[conn]   = (rto[conn] > 3'(RTO_MAX / 2)) ? 3'(RTO_MAX) : {rto[conn][1:0], 1'b0};
        retry_now[conn] = (retry[conn] == 5'd31) ? retry[conn] : retry[conn] + 1'b1;
      end
    end
  end
  assign clamped = (s_setup_rto < RTO_MIN) ? 3'(RTO_MIN) :
      ((s_setup_rto > RTO_MAX) ? 3'(RTO_MAX) : s_setup_rto[2:0]);

  always @(posedge clk) begin
    if (rst) begin
      for (int conn = 0; conn < CONN_COUNT; conn++) begin
        created[conn] <= 1'b0;
        armed[conn]   <= 1'b0;
      end
      resolve        <= 1'b0;
      shadow_tick    <= '0;
      shadow_phase   <= '0;
      offered_before <= 1'b0;
    end else begin
      offered_before <= m_expiry_valid && !m_expiry_ready;

      // Tick, counted from the end of initialization
      if (init_done) begin
        if (shadow_phase == 4'(TICK_CYCLES - 1)) begin
          shadow_phase <= '0;
          shadow_tick  <= shadow_tick + 1'b1;
        end else begin
          shadow_phase <= shadow_phase + 1'b1;
        end
      end

      // Deadline of the arming accepted in the previous cycle
      resolve <= 1'b0;
      if (resolve) deadline[resolve_conn] <= tick_now + TICK_W'(resolve_rto) + 1'b1;

      // Firings and waiting time
      for (int conn = 0; conn < CONN_COUNT; conn++) begin
        if (armed[conn] && fired[conn] && waited[conn] != 5'd31)
          waited[conn] <= waited[conn] + 1'b1;
        if (fire_valid && armed[conn] && !fired[conn] && !(resolve && resolve_conn == conn) &&
            deadline[conn] == fire_tick) begin
          fired[conn]  <= 1'b1;
          waited[conn] <= '0;
        end
      end

      // Expiry offered
      if (offer) begin
        armed[m_expiry_conn] <= 1'b0;
        rto[m_expiry_conn]   <= rto_now[m_expiry_conn];
        retry[m_expiry_conn] <= retry_now[m_expiry_conn];
      end

      // Commands
      if (arm_take) begin
        armed[s_arm_conn] <= 1'b0;
        if (s_arm_cancel && s_arm_reset_backoff && created[s_arm_conn]) begin
          rto[s_arm_conn]   <= rto_init[s_arm_conn];
          retry[s_arm_conn] <= '0;
        end
        if (!s_arm_cancel && created[s_arm_conn]) begin
          armed[s_arm_conn]     <= 1'b1;
          fired[s_arm_conn]     <= 1'b0;
          arm_count[s_arm_conn] <= arm_count[s_arm_conn] + 1'b1;
          resolve               <= 1'b1;
          resolve_conn          <= s_arm_conn;
          resolve_rto           <= s_arm_reset_backoff ? rto_init[s_arm_conn] : rto_now[s_arm_conn];
          if (s_arm_reset_backoff) begin
            rto[s_arm_conn]   <= rto_init[s_arm_conn];
            retry[s_arm_conn] <= '0;
          end
        end
      end
      if (setup_take && s_setup_modify && !s_setup_destroy) begin
        if (created[s_setup_conn]) begin
          rto_init[s_setup_conn] <= clamped;
          rto[s_setup_conn]      <= clamped;
        end
      end else if (setup_take) begin
        armed[s_setup_conn]   <= 1'b0;
        created[s_setup_conn] <= !s_setup_destroy;
        if (!s_setup_destroy) begin
          rto_init[s_setup_conn]  <= clamped;
          rto[s_setup_conn]       <= clamped;
          retry[s_setup_conn]     <= '0;
          arm_count[s_setup_conn] <= '0;
        end
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (!rst && !first_cycle) begin
      // The tick counter keeps time
      if (init_done) assert (tick_now == shadow_tick);

      // No early firing and at most one firing per arming
      if (offer) begin
        assert (armed[m_expiry_conn]);
        assert (fired[m_expiry_conn]);
        assert (m_expiry_deadline == deadline[m_expiry_conn]);
        assert (m_expiry_count == arm_count[m_expiry_conn]);
        assert (m_expiry_retry_exceeded == (retry_now[m_expiry_conn] > {1'b0, retry_limit}));
      end

      // List integrity, the bound checker's wheel rules on the internal state
      if (dut.engine_reg == ENG_LINK && dut.slot_reg < NEAR_SLOTS) begin
        assert (dut.slot_reg[2:0] == dut.placed_deadline[2:0]);
        assert (near_lead != '0 && near_lead <= NEAR_SLOTS);
      end
      if (dut.engine_reg == ENG_LINK && dut.slot_reg >= NEAR_SLOTS)
        assert (dut.slot_reg[1:0] == dut.placed_deadline[3:2]);
      if (dut.engine_reg == ENG_PLACE && !dut.placed_near) assert (far_lead >= 2);
      if (dut.engine_reg == ENG_STREAM && dut.u_pop.p1_valid_reg) assert (dut.entry_queued);
      if (dut.engine_reg == ENG_UNLINK && dut.op_reg == OP_CASCADE)
        assert (dut.entry_state == STATE_FAR && !dut.prev_rdata[1]);
      assert (dut.expiry_head_reg[1] == dut.expiry_tail_reg[1]);
      if (dut.tick_step) assert (!dut.splice_pending_reg);
      if (dut.tick_step && dut.period_step) assert (!dut.cascade_pending_reg);

      // Reachability
      cover (offer);
      cover (offer && m_expiry_retry_exceeded);
      cover (fire_valid && armed[0] && armed[1] && deadline[0] == fire_tick && deadline[1] == fire_tick);

      // Every arming fires at its own deadline tick and is then delivered,
      // which holds only when each entry sits in the slot of its deadline
      for (int conn = 0; conn < CONN_COUNT; conn++) begin
        if (armed[conn] && fired[conn]) assert (waited[conn] < DELIVERY_BOUND);
        if (armed[conn] && !fired[conn] && !(resolve && resolve_conn == conn))
          assert (deadline[conn] != tick_now || shadow_phase < 4'd7);
      end
    end
  end

endmodule

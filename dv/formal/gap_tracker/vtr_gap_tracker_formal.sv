// Formal harness for the gap tracker at 16 connections, 2 ranges and 5-bit PSNs.
module vtr_gap_tracker_formal #(
    parameter int TRACKED = 5
) (
    input logic       clk,
    input logic       rst,
    input logic       s_lookup_valid,
    input logic [3:0] s_lookup_conn,
    input logic [4:0] s_lookup_psn,
    input logic       m_verdict_ready,
    input logic       s_decide_valid,
    input logic       s_decide_commit,
    input logic       s_decide_mark,
    input logic       s_cmd_valid,
    input logic       s_cmd_destroy,
    input logic [3:0] s_cmd_conn,
    input logic [4:0] s_cmd_psn
);

  localparam int CONN_COUNT = 16;
  localparam int GAP_RANGES = 2;
  localparam int PSN_W = 5;
  localparam int WINDOW = 8;
  localparam int BANKS = 8;
  localparam int BANK_DEPTH = CONN_COUNT / BANKS;
  localparam int TOP_W = 4;
  localparam int SLOT_BASE = PSN_W + TOP_W;
  localparam int GAP_W = SLOT_BASE + GAP_RANGES * 2;
  localparam logic [1:0] ACCEPT = 2'd0;
  localparam logic [1:0] DUPLICATE = 2'd1;
  localparam logic [1:0] OUT_OF_WINDOW = 2'd2;
  localparam logic [1:0] NO_RANGE = 2'd3;

  logic              init_done;
  logic              s_lookup_ready;
  logic              m_verdict_valid;
  logic [       3:0] m_verdict_conn;
  logic [ PSN_W-1:0] m_verdict_psn;
  logic [       1:0] m_verdict_code;
  logic [ PSN_W-1:0] m_verdict_expected;
  logic [WINDOW-1:0] m_verdict_bitmap;
  logic              m_verdict_gap_opened;
  logic              m_verdict_gap_closed;
  logic              s_decide_ready;
  logic              s_cmd_ready;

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
      .s_lookup_gen        (8'd0),
      .m_verdict_valid     (m_verdict_valid),
      .m_verdict_ready     (m_verdict_ready),
      .m_verdict_conn      (m_verdict_conn),
      .m_verdict_psn       (m_verdict_psn),
      .m_verdict_code      (m_verdict_code),
      .m_verdict_expected  (m_verdict_expected),
      .m_verdict_bitmap    (m_verdict_bitmap),
      .m_verdict_gap_opened(m_verdict_gap_opened),
      .m_verdict_gap_closed(m_verdict_gap_closed),
      .m_verdict_stale     (),
      .m_verdict_barred    (),
      .s_decide_valid      (s_decide_valid),
      .s_decide_ready      (s_decide_ready),
      .s_decide_commit     (s_decide_commit),
      .s_decide_mark       (s_decide_mark),
      .s_cmd_valid         (s_cmd_valid),
      .s_cmd_ready         (s_cmd_ready),
      .s_cmd_destroy       (s_cmd_destroy),
      .s_cmd_conn          (s_cmd_conn),
      .s_cmd_psn           (s_cmd_psn),
      .s_cmd_gen           (8'd0),
      .s_query_valid       (1'b0),
      .s_query_ready       (),
      .s_query_conn        (4'd0),
      .m_query_valid       (),
      .m_query_expected    ()
  );

  // ENVIRONMENT
  // Reset in the first cycle. Admission decides only a verdict already
  // handed over (or being handed over) and commits only an accept.
  logic first_cycle = 1'b1;
  logic handed;
  logic verdict_fire;
  logic decide_fire;
  logic cmd_fire;

  assign verdict_fire = m_verdict_valid && m_verdict_ready;
  assign decide_fire  = s_decide_valid && s_decide_ready;
  assign cmd_fire     = s_cmd_valid && s_cmd_ready;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      handed <= 1'b0;
    end else if (decide_fire) begin
      handed <= 1'b0;
    end else if (verdict_fire) begin
      handed <= 1'b1;
    end
  end

  always @* begin
    if (first_cycle) assume (rst);
    if (s_decide_valid) assume (handed || verdict_fire);
    if (s_decide_valid && s_decide_commit) assume (m_verdict_code == ACCEPT);
  end

  // ABSTRACT MODEL OF ONE CONNECTION
  // The tracked connection is kept as its expected PSN and a received bitmap
  // above it, with no ranges. A range is needed exactly when a packet adds a
  // run of missing PSNs below the highest received one.
  logic [ PSN_W-1:0] model_expected;
  logic [WINDOW-1:0] model_received;

  function automatic int missing_runs(input logic [WINDOW-1:0] received);
    int top;
    int runs;
    top  = 0;
    runs = 0;
    for (int index = 0; index < WINDOW; index++) begin
      if (received[index]) top = index + 1;
    end
    for (int index = 0; index < WINDOW; index++) begin
      if (index < top && !received[index] && (index == 0 || received[index-1])) runs++;
    end
    return runs;
  endfunction

  function automatic int leading_received(input logic [WINDOW-1:0] received);
    int count;
    count = 0;
    for (int index = 0; index < WINDOW; index++) begin
      if (received[index] && count == index) count = index + 1;
    end
    return count;
  endfunction

  logic [ PSN_W-1:0] distance;
  logic              late;
  logic              outside;
  logic              seen;
  logic [WINDOW-1:0] after_received;
  logic              needs_range;
  int                advance;
  logic [ PSN_W-1:0] after_expected;
  logic [WINDOW-1:0] after_bitmap;

  always @* begin
    distance = m_verdict_psn - model_expected;
    late = distance[PSN_W-1];
    outside = !late && (distance >= WINDOW);
    seen = !late && !outside && model_received[distance[2:0]];
    after_received = model_received;
    if (!late && !outside) after_received[distance[2:0]] = 1'b1;
    needs_range = missing_runs(after_received) > missing_runs(model_received);
    advance = leading_received(after_received);
    after_expected = model_expected + advance[PSN_W-1:0];
    after_bitmap = after_received >> advance;
  end

  always @(posedge clk) begin
    if (rst) begin
      model_expected <= '0;
      model_received <= '0;
    end else if (cmd_fire && s_cmd_conn == TRACKED) begin
      model_expected <= s_cmd_destroy ? '0 : s_cmd_psn;
      model_received <= '0;
    end else if (decide_fire && s_decide_commit && m_verdict_conn == TRACKED) begin
      model_expected <= after_expected;
      model_received <= after_bitmap;
    end
  end

  // VERDICT PROPERTIES
  always @(posedge clk) begin
    if (!rst && m_verdict_valid && m_verdict_conn == TRACKED) begin
      if (late || seen) assert (m_verdict_code == DUPLICATE);
      if (outside) assert (m_verdict_code == OUT_OF_WINDOW);
      if (!late && !outside && !seen && !needs_range) assert (m_verdict_code == ACCEPT);
      if (m_verdict_code == NO_RANGE) assert (!late && !outside && !seen && needs_range);
      if (!late && !outside && !seen && needs_range && missing_runs(model_received) == GAP_RANGES)
        assert (m_verdict_code == NO_RANGE);
      if (m_verdict_code == ACCEPT) begin
        assert (m_verdict_expected == after_expected);
        assert (m_verdict_bitmap == after_bitmap);
        assert (m_verdict_gap_opened == needs_range);
      end else begin
        assert (m_verdict_expected == model_expected);
        assert (m_verdict_bitmap == model_received);
      end
    end
  end

  // POOL CONSERVATION
  // After the sweep every entry of every bank is either on its free list or
  // pointed at by exactly one slot. A word waiting in the write stage counts
  // in place of the word in memory.
  logic [GAP_W-1:0] word[CONN_COUNT];

  genvar conn;
  generate
    for (conn = 0; conn < CONN_COUNT; conn++) begin : g_word
      assign word[conn] = (dut.w_valid_reg && dut.w_conn_reg == conn) ? dut.w_word_reg :
          dut.u_gap_ram.g_flop.mem[conn];
    end
  endgenerate

  genvar bank;
  genvar entry;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank
      for (entry = 0; entry < BANK_DEPTH; entry++) begin : g_entry
        int holders;
        always @* begin
          holders = 0;
          for (int owner = 0; owner < CONN_COUNT; owner++) begin
            for (int slot = 0; slot < GAP_RANGES; slot++) begin
              if (((slot + owner) % BANKS) == bank && word[owner][SLOT_BASE+slot*2+1] &&
                  word[owner][SLOT_BASE+slot*2] == entry) begin
                holders++;
              end
            end
          end
          for (int position = 0; position < BANK_DEPTH; position++) begin
            if (position < dut.g_bank[bank].u_free_list.count_reg &&
                dut.g_bank[bank].u_free_list.g_flop.mem[
                (dut.g_bank[bank].u_free_list.rd_ptr_reg + position) % BANK_DEPTH] == entry) begin
              holders++;
            end
          end
        end

        always @(posedge clk) begin
          if (!rst && init_done) assert (holders == 1);
        end
      end
    end
  endgenerate

  // REACHABILITY
  always @(posedge clk) begin
    if (!rst) begin
      cover (m_verdict_valid && m_verdict_conn == TRACKED && m_verdict_code == ACCEPT &&
             m_verdict_gap_opened);
      cover (m_verdict_valid && m_verdict_code == NO_RANGE);
    end
  end

endmodule

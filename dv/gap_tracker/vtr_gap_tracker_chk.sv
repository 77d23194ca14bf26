// Bound checker for the gap tracker: handshakes, forwarding and range pool ownership.
module vtr_gap_tracker_chk #(
    parameter int CONN_COUNT = 4096,
    parameter int GAP_RANGES = 8,
    parameter int PSN_W      = 24,
    parameter int WINDOW     = 64,
    parameter int CONN_W     = 12,
    parameter int DECIDE_MAX = 4,
    parameter int TRACKED    = 5
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    input logic              s_lookup_valid,
    input logic              s_lookup_ready,
    input logic [CONN_W-1:0] s_lookup_conn,
    input logic [ PSN_W-1:0] s_lookup_psn,

    input logic              m_verdict_valid,
    input logic              m_verdict_ready,
    input logic [CONN_W-1:0] m_verdict_conn,
    input logic [ PSN_W-1:0] m_verdict_psn,
    input logic [       1:0] m_verdict_code,
    input logic [ PSN_W-1:0] m_verdict_expected,
    input logic [WINDOW-1:0] m_verdict_bitmap,
    input logic              m_verdict_gap_opened,
    input logic              m_verdict_gap_closed,
    input logic              m_verdict_stale,
    input logic              m_verdict_barred,

    input logic s_decide_valid,
    input logic s_decide_ready,
    input logic s_decide_commit,
    input logic s_decide_mark,

    input logic              s_cmd_valid,
    input logic              s_cmd_ready,
    input logic              s_cmd_destroy,
    input logic [CONN_W-1:0] s_cmd_conn,
    input logic [ PSN_W-1:0] s_cmd_psn,
    input logic [       7:0] s_cmd_gen,

    // Internal state
    input logic                                                                  lookup_fire,
    input logic                                                                  h_take,
    input logic [                                                    CONN_W-1:0] h_conn_reg,
    input logic                                                                  use_fwd,
    input logic                                                                  f1_issue,
    input logic                                                                  w_valid_reg,
    input logic                                                                  wait_reg,
    input logic                                                                  out_valid_reg,
    input logic                                                                  commit,
    input logic                                                                  cmd_busy_reg,
    input logic [                                                    CONN_W-1:0] cmd_conn_reg,
    input logic                                                                  gap_en,
    input logic                                                                  gap_we,
    input logic [                                                    CONN_W-1:0] gap_addr,
    input logic [PSN_W+$clog2(WINDOW)+1+GAP_RANGES*(1+$clog2(CONN_COUNT/8))-1:0] gap_wdata,
    input logic [                                                           7:0] fifo_push,
    input logic [                                                           7:0] fifo_pop,
    input logic [                                                           7:0] fifo_s_ready,
    input logic [                                                           7:0] fifo_head_valid,
    input logic [                                    8*$clog2(CONN_COUNT/8)-1:0] fifo_push_data,
    input logic [                                    8*$clog2(CONN_COUNT/8)-1:0] fifo_head,
    input logic [                                  8*$clog2(CONN_COUNT/8+1)-1:0] fifo_count
);

  localparam int BANKS = 8;
  localparam int BANK_DEPTH = CONN_COUNT / BANKS;
  localparam int IDX_W = $clog2(BANK_DEPTH);
  localparam int COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int TOP_W = $clog2(WINDOW) + 1;
  localparam int SLOT_BASE = PSN_W + TOP_W;
  localparam int SLOT_W = 1 + IDX_W;
  localparam logic [1:0] VERDICT_ACCEPT = 2'd0;

  // STREAM RULES
  vtr_handshake_chk #(
      .WIDTH(CONN_W + PSN_W)
  ) u_lookup_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(s_lookup_valid),
      .ready(s_lookup_ready),
      .data ({s_lookup_conn, s_lookup_psn})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + 2 * PSN_W + 2 + WINDOW + 2)
  ) u_verdict_chk (
      .clk(clk),
      .rst(rst),
      .valid(m_verdict_valid),
      .ready(m_verdict_ready),
      .data({
        m_verdict_conn,
        m_verdict_psn,
        m_verdict_code,
        m_verdict_expected,
        m_verdict_bitmap,
        m_verdict_gap_opened,
        m_verdict_gap_closed
      })
  );

  vtr_handshake_chk #(
      .WIDTH(1 + CONN_W + PSN_W)
  ) u_cmd_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(s_cmd_valid),
      .ready(s_cmd_ready),
      .data ({s_cmd_destroy, s_cmd_conn, s_cmd_psn})
  );

  // NO WORK BEFORE THE SWEEP ENDS
  a_lookup_after_init :
  assert property (@(posedge clk) disable iff (rst) s_lookup_ready |-> init_done)
  else $error("%m: lookup taken before the initialization sweep ended");

  a_cmd_after_init :
  assert property (@(posedge clk) disable iff (rst) s_cmd_ready |-> init_done)
  else $error("%m: command taken before the initialization sweep ended");

  a_decide_after_init :
  assert property (@(posedge clk) disable iff (rst) s_decide_ready |-> init_done)
  else $error("%m: decision port ready before the initialization sweep ended");

  // DECISION RULES
  // Admission answers every verdict once, in the handshake cycle or within
  // DECIDE_MAX cycles after it, and commits only an accepted packet.
  a_decide_has_verdict :
  assert property (@(posedge clk) disable iff (rst)
      s_decide_valid |-> wait_reg || (out_valid_reg && m_verdict_ready))
  else $error("%m: decision with no verdict handed over");

  a_decide_bound :
  assert property (@(posedge clk) disable iff (rst)
      m_verdict_valid && m_verdict_ready |-> ##[0:DECIDE_MAX] s_decide_valid)
  else $error("%m: no decision within %0d cycles of the verdict", DECIDE_MAX);

  a_commit_accept_only :
  assert property (@(posedge clk) disable iff (rst)
      s_decide_valid && s_decide_commit |-> m_verdict_code == VERDICT_ACCEPT)
  else $error("%m: commit of a packet that was not accepted");

  // A barred packet lies above a refused PSN and is never admitted, and only
  // an accepted packet that is not committed can be marked refused
  a_barred_not_committed :
  assert property (@(posedge clk) disable iff (rst)
      s_decide_valid && s_decide_commit |-> !m_verdict_barred)
  else $error("%m: commit of a packet above the refused PSN");

  a_mark_refusal_only :
  assert property (@(posedge clk) disable iff (rst)
      s_decide_valid && s_decide_mark |-> !s_decide_commit && m_verdict_code == VERDICT_ACCEPT &&
      !m_verdict_barred && !m_verdict_stale)
  else $error("%m: refusal mark on a packet that was not refused");

  a_barred_known :
  assert property (@(posedge clk) disable iff (rst) m_verdict_valid |-> !$isunknown(
      m_verdict_barred
  ))
  else $error("%m: barred flag unknown");

  a_decide_known :
  assert property (@(posedge clk) disable iff (rst) s_decide_valid |-> !$isunknown(s_decide_commit))
  else $error("%m: decision value unknown");

  // PORT CONFLICTS
  a_bank_port_free :
  assert property (@(posedge clk) disable iff (rst) f1_issue |-> !w_valid_reg)
  else $error("%m: entry read issued in a write cycle");

  a_free_list_push :
  assert property (@(posedge clk) disable iff (rst) (fifo_push & ~fifo_s_ready) == 8'd0)
  else $error("%m: free list push while full");

  a_free_list_pop :
  assert property (@(posedge clk) disable iff (rst) (fifo_pop & ~fifo_head_valid) == 8'd0)
  else $error("%m: free list pop with no head entry");

  a_one_pop :
  assert property (@(posedge clk) disable iff (rst) $onehot0(fifo_pop))
  else $error("%m: more than one range allocated by one packet");

  // FORWARDING
  // Every write to a connection after a lookup's gap read bumps its epoch,
  // and a lookup whose epoch moved must take the forwarded view.
  int unsigned epoch          [CONN_COUNT];
  int unsigned lookup_epoch;
  logic        lookup_pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_pending <= 1'b0;
    end else begin
      if (lookup_fire) begin
        lookup_epoch   <= epoch[s_lookup_conn];
        lookup_pending <= 1'b1;
      end
      if (h_take) begin
        lookup_pending <= 1'b0;
        a_fresh_view :
        assert (epoch[h_conn_reg] == lookup_epoch || use_fwd)
        else $error("%m: lookup of connection %0d used a stale view", h_conn_reg);
      end
      if (gap_en && gap_we) begin
        epoch[gap_addr] <= epoch[gap_addr] + 1;
      end
    end
  end

  // RANGE POOL OWNERSHIP
  // owner_* shadows who holds each entry. A pop must find the entry free and
  // a push must find it held. Every gap word written must point only at
  // entries held by that connection and slot, and a slot that stops pointing
  // at an entry must have given it back, so no entry is owned twice or lost.
  logic              owned       [     BANKS][BANK_DEPTH];
  int                owner_conn  [     BANKS][BANK_DEPTH];
  int                owner_slot  [     BANKS][BANK_DEPTH];
  logic              shadow_valid[CONN_COUNT][GAP_RANGES];
  int                shadow_index[CONN_COUNT][GAP_RANGES];
  logic              sweeping;
  logic [CONN_W-1:0] pop_conn;
  int                pop_slot;

  function automatic int slot_of(input int conn, input int bank);
    slot_of = (bank - conn) & (BANKS - 1);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      sweeping <= 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int entry = 0; entry < BANK_DEPTH; entry++) begin
          owned[bank][entry] <= 1'b1;
          owner_conn[bank][entry] <= -1;
          owner_slot[bank][entry] <= -1;
        end
      end
    end else begin
      if (init_done) begin
        sweeping <= 1'b0;
      end

      // Pushes return an entry to its bank
      for (int bank = 0; bank < BANKS; bank++) begin
        if (fifo_push[bank] && fifo_s_ready[bank]) begin
          automatic int entry = fifo_push_data[bank*IDX_W+:IDX_W];
          a_push_owned :
          assert (owned[bank][entry])
          else $error("%m: bank %0d entry %0d freed twice", bank, entry);
          owned[bank][entry] <= 1'b0;
          owner_conn[bank][entry] <= -1;
        end
        if (fifo_pop[bank]) begin
          automatic int entry = fifo_head[bank*IDX_W+:IDX_W];
          a_pop_free :
          assert (!owned[bank][entry])
          else $error("%m: bank %0d entry %0d allocated while owned", bank, entry);
          owned[bank][entry] <= 1'b1;
          owner_conn[bank][entry] <= int'(m_verdict_conn);
          owner_slot[bank][entry] <= slot_of(int'(m_verdict_conn), bank);
        end
      end

      // Gap word writes against the ownership map
      if (gap_en && gap_we) begin
        for (int slot = 0; slot < GAP_RANGES; slot++) begin
          automatic logic new_valid = gap_wdata[SLOT_BASE+slot*SLOT_W+IDX_W];
          automatic int   new_index = gap_wdata[SLOT_BASE+slot*SLOT_W+:IDX_W];
          automatic int   bank = (slot + int'(gap_addr)) & (BANKS - 1);
          if (!sweeping && new_valid) begin
            a_slot_owned :
            assert (owned[bank][new_index] && owner_conn[bank][new_index] == int'(gap_addr) &&
                    owner_slot[bank][new_index] == slot ||
                    fifo_pop[bank] && fifo_head[bank*IDX_W+:IDX_W] == new_index)
            else
              $error(
                  "%m: connection %0d slot %0d points at entry %0d of bank %0d it does not own",
                  gap_addr,
                  slot,
                  new_index,
                  bank
              );
          end
          if (!sweeping && shadow_valid[gap_addr][slot] &&
              (!new_valid || new_index != shadow_index[gap_addr][slot])) begin
            automatic int old_index = shadow_index[gap_addr][slot];
            a_slot_released :
            assert (!owned[bank][old_index] || owner_conn[bank][old_index] != int'(gap_addr) ||
                    (fifo_push[bank] && fifo_push_data[bank*IDX_W+:IDX_W] == old_index))
            else
              $error(
                  "%m: connection %0d slot %0d dropped entry %0d of bank %0d without freeing it",
                  gap_addr,
                  slot,
                  old_index,
                  bank
              );
          end
          shadow_valid[gap_addr][slot] <= new_valid && !sweeping;
          shadow_index[gap_addr][slot] <= new_index;
        end
      end
    end
  end

  // Free entries plus held entries fill every bank
  logic pool_balanced;

  always_comb begin
    pool_balanced = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      automatic int held = 0;
      for (int entry = 0; entry < BANK_DEPTH; entry++) begin
        held += owned[bank][entry] ? 1 : 0;
      end
      if (held + int'(fifo_count[bank*COUNT_W+:COUNT_W]) != BANK_DEPTH) pool_balanced = 1'b0;
    end
  end

  a_pool_conserved :
  assert property (@(posedge clk) disable iff (rst) init_done && !sweeping |-> pool_balanced)
  else $error("%m: a bank's held and free entries do not add up to its size");

  // ABSTRACT MODEL OF ONE CONNECTION
  // The tracked connection is kept as its expected PSN and a received bitmap
  // above it, with no ranges. A range is needed exactly when a packet adds a
  // run of missing PSNs below the highest received one.
  logic [ PSN_W-1:0] model_expected;
  logic [WINDOW-1:0] model_received;
  logic [ PSN_W-1:0] distance;
  logic              late;
  logic              outside;
  logic              seen;
  logic [WINDOW-1:0] after_received;
  logic              needs_range;
  logic              ranges_full;
  int                advance;
  logic [ PSN_W-1:0] after_expected;
  logic [WINDOW-1:0] after_bitmap;
  logic              tracked_verdict;
  logic [       7:0] model_gen;

  function automatic int missing_runs(input logic [WINDOW-1:0] received);
    int top = 0;
    int runs = 0;
    for (int index = 0; index < WINDOW; index++) begin
      if (received[index]) top = index + 1;
    end
    for (int index = 0; index < WINDOW; index++) begin
      if (index < top && !received[index] && (index == 0 || received[index-1])) runs++;
    end
    return runs;
  endfunction

  always_comb begin
    distance = m_verdict_psn - model_expected;
    late = distance[PSN_W-1];
    outside = !late && (distance >= WINDOW);
    seen = !late && !outside && model_received[distance[$clog2(WINDOW)-1:0]];
    after_received = model_received;
    if (!late && !outside) after_received[distance[$clog2(WINDOW)-1:0]] = 1'b1;
    needs_range = missing_runs(after_received) > missing_runs(model_received);
    ranges_full = missing_runs(model_received) >= GAP_RANGES;
    advance = 0;
    for (int index = 0; index < WINDOW; index++) begin
      if (after_received[index] && advance == index) advance = index + 1;
    end
    after_expected = model_expected + advance[PSN_W-1:0];
    after_bitmap = after_received >> advance;
    tracked_verdict = m_verdict_valid && !m_verdict_stale && int'(m_verdict_conn) == TRACKED;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      model_expected <= '0;
      model_received <= '0;
      model_gen      <= '0;
    end else if (s_cmd_valid && s_cmd_ready && int'(s_cmd_conn) == TRACKED) begin
      // A destroy of another generation changes nothing
      if (!s_cmd_destroy || s_cmd_gen == model_gen) begin
        model_expected <= s_cmd_destroy ? '0 : s_cmd_psn;
        model_received <= '0;
      end
      if (!s_cmd_destroy) model_gen <= s_cmd_gen;
    end else if (s_decide_valid && s_decide_ready && s_decide_commit &&
                 int'(m_verdict_conn) == TRACKED) begin
      model_expected <= after_expected;
      model_received <= after_bitmap;
    end
  end

  a_stale_window :
  assert property (@(posedge clk) disable iff (rst)
      m_verdict_valid && m_verdict_stale |-> m_verdict_code == 2'd2)
  else $error("%m: stale lookup not answered as outside the window");

  a_stale_no_commit :
  assert property (@(posedge clk) disable iff (rst) m_verdict_stale && out_valid_reg |-> !commit)
  else $error("%m: stale lookup committed");

  a_model_duplicate :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && (late || seen) |-> m_verdict_code == 2'd1)
  else $error("%m: duplicate of connection %0d not reported as one", TRACKED);

  a_model_window :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && outside |-> m_verdict_code == 2'd2)
  else $error("%m: PSN outside the window of connection %0d not reported", TRACKED);

  a_model_accept :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && !late && !outside && !seen && !needs_range |-> m_verdict_code == 2'd0)
  else $error("%m: packet of connection %0d that needs no range not accepted", TRACKED);

  a_model_no_range :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && m_verdict_code == 2'd3 |-> !late && !outside && !seen && needs_range)
  else $error("%m: connection %0d dropped for a range it does not need", TRACKED);

  a_model_ranges_full :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && !late && !outside && !seen && needs_range && ranges_full
      |-> m_verdict_code == 2'd3)
  else $error("%m: connection %0d took a range beyond its slots", TRACKED);

  a_model_snapshot :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && m_verdict_code == 2'd0
      |-> m_verdict_expected == after_expected && m_verdict_bitmap == after_bitmap &&
          m_verdict_gap_opened == needs_range)
  else $error("%m: snapshot of connection %0d differs from the model", TRACKED);

  a_model_current :
  assert property (@(posedge clk) disable iff (rst)
      tracked_verdict && m_verdict_code != 2'd0
      |-> m_verdict_expected == model_expected && m_verdict_bitmap == model_received)
  else $error("%m: state of connection %0d differs from the model", TRACKED);

endmodule

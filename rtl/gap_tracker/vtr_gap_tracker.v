// Receive gap tracker: expected PSN, missing ranges and PSN verdicts per connection.
`include "vtr_defs.vh"

module vtr_gap_tracker #(
    parameter CONN_COUNT = `VTR_CONN_MAX,        // power of two, 16 or more
    parameter GAP_RANGES = `VTR_GAP_RANGES_MAX,  // 2 to 8
    parameter PSN_W      = `VTR_PSN_W,
    parameter WINDOW     = `VTR_WINDOW,          // power of two
    parameter CONN_W     = $clog2(CONN_COUNT)    // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    input  wire              s_lookup_valid,
    output wire              s_lookup_ready,
    input  wire [CONN_W-1:0] s_lookup_conn,
    input  wire [ PSN_W-1:0] s_lookup_psn,
    input  wire [`VTR_GEN_W-1:0] s_lookup_gen,

    output wire                      m_verdict_valid,
    input  wire                      m_verdict_ready,
    output wire [        CONN_W-1:0] m_verdict_conn,
    output wire [         PSN_W-1:0] m_verdict_psn,
    output wire [`VTR_VERDICT_W-1:0] m_verdict_code,
    output wire [         PSN_W-1:0] m_verdict_expected,
    output wire [        WINDOW-1:0] m_verdict_bitmap,
    output wire                      m_verdict_gap_opened,
    output wire                      m_verdict_gap_closed,
    output wire                      m_verdict_stale,       // generation differs, code is WINDOW
    output wire                      m_verdict_barred,      // above the connection's refused PSN

    input  wire s_decide_valid,
    output wire s_decide_ready,
    input  wire s_decide_commit,
    input  wire s_decide_mark,    // with commit low: mark the PSN as refused

    input  wire              s_cmd_valid,
    output wire              s_cmd_ready,
    input  wire              s_cmd_destroy,
    input  wire [CONN_W-1:0] s_cmd_conn,
    input  wire [ PSN_W-1:0] s_cmd_psn,
    input  wire [`VTR_GEN_W-1:0] s_cmd_gen,

    input  wire              s_query_valid,
    output wire              s_query_ready,
    input  wire [CONN_W-1:0] s_query_conn,
    output wire              m_query_valid,     // one pulse, no ready
    output wire [ PSN_W-1:0] m_query_expected
);

  // SIZES
  localparam BANKS = `VTR_GAP_BANKS;
  localparam BANK_W = $clog2(BANKS);
  localparam BANK_DEPTH = CONN_COUNT / BANKS;
  localparam IDX_W = $clog2(BANK_DEPTH);
  localparam OFS_W = $clog2(WINDOW);
  localparam TOP_W = OFS_W + 1;
  localparam ENTRY_W = 2 * OFS_W;
  localparam SLOT_W = 1 + IDX_W;
  localparam MARK_W = 1 + OFS_W;
  localparam GEN_W = `VTR_GEN_W;
  localparam SIDE_W = GEN_W + MARK_W;
  localparam SLOTS_LO = PSN_W + TOP_W;
  localparam RAM_W = SLOTS_LO + GAP_RANGES * SLOT_W;
  localparam GEN_LO = RAM_W;
  localparam MARK_LO = GEN_LO + GEN_W;
  localparam GAP_W = MARK_LO + MARK_W;
  localparam COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam [CONN_W-1:0] LAST_CONN = {CONN_W{1'b1}};

  // RESET AND SWEEP
  reg               init_done_reg;
  reg  [CONN_W-1:0] sweep_index_reg;
  wire              sweep_push;
  wire              sweep_step;
  wire [ BANKS-1:0] fifo_s_ready;

  assign init_done  = init_done_reg;
  assign sweep_push = !init_done_reg && (sweep_index_reg[CONN_W-1:IDX_W] == {BANK_W{1'b0}});
  assign sweep_step = !init_done_reg && (!sweep_push || (&fifo_s_ready));

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg   <= 1'b0;
      sweep_index_reg <= {CONN_W{1'b0}};
    end else if (sweep_step) begin
      sweep_index_reg <= sweep_index_reg + 1'b1;
      if (sweep_index_reg == LAST_CONN) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // PIPELINE REGISTERS
  // Front: f1 waits on the gap word, f2 on the range entries, h holds the
  // assembled view until the update loop is free.
  reg                           f1_valid_reg;
  reg  [            CONN_W-1:0] f1_conn_reg;
  reg  [             PSN_W-1:0] f1_psn_reg;
  reg                           f1_held_reg;
  reg  [             GAP_W-1:0] f1_word_reg;
  reg                           f2_valid_reg;
  reg  [            CONN_W-1:0] f2_conn_reg;
  reg  [             PSN_W-1:0] f2_psn_reg;
  reg  [             GAP_W-1:0] f2_word_reg;
  reg                           h_valid_reg;
  reg  [            CONN_W-1:0] h_conn_reg;
  reg  [             PSN_W-1:0] h_psn_reg;
  reg  [             GAP_W-1:0] h_word_reg;
  reg  [GAP_RANGES*ENTRY_W-1:0] h_entry_reg;

  // Update loop: r1, r2, then the verdict register, then the wait for the
  // admission decision.
  reg                           r1_valid_reg;
  reg                           r2_valid_reg;
  reg                           out_valid_reg;
  reg                           wait_reg;

  // Forwarded view of the last committed connection
  reg                           fwd_valid_reg;
  reg  [            CONN_W-1:0] fwd_conn_reg;
  reg  [             GAP_W-1:0] fwd_word_reg;
  reg  [GAP_RANGES*ENTRY_W-1:0] fwd_entry_reg;
  reg                           use_fwd_reg;

  // Write stage
  reg                           w_valid_reg;
  reg  [            CONN_W-1:0] w_conn_reg;
  reg  [             GAP_W-1:0] w_word_reg;
  reg  [             BANKS-1:0] w_bank_we_reg;
  reg  [       BANKS*IDX_W-1:0] w_bank_addr_reg;
  reg  [     BANKS*ENTRY_W-1:0] w_bank_data_reg;

  // Commands
  reg                           cmd_busy_reg;
  reg                           cmd_destroy_reg;
  reg  [            CONN_W-1:0] cmd_conn_reg;
  reg  [             PSN_W-1:0] cmd_psn_reg;
  reg  [        `VTR_GEN_W-1:0] cmd_gen_reg;
  reg                           query_busy_reg;
  wire                          cmd_applies;

  // Generation of every lookup, and whether it differs from the stored one
  reg  [        `VTR_GEN_W-1:0] f1_gen_reg;
  reg  [        `VTR_GEN_W-1:0] f1_stored_gen_reg;
  reg                           f2_stale_reg;
  reg                           h_stale_reg;
  reg                           r1_stale_reg;
  reg                           r2_stale_reg;
  reg                           out_stale_reg;

  wire                          loop_busy;
  wire                          pipe_idle;
  wire                          lookup_fire;
  wire                          cmd_fire;
  wire                          query_fire;
  wire                          decide_fire;
  wire                          h_take;

  assign loop_busy = r1_valid_reg || r2_valid_reg || out_valid_reg || wait_reg;
  assign pipe_idle = !f1_valid_reg && !f2_valid_reg && !h_valid_reg && !loop_busy && !w_valid_reg;
  assign h_take = h_valid_reg && !loop_busy;

  // A lookup enters only with the front empty, so at most one commit (from
  // the packet in the loop) can land while its view is in flight, and the
  // forwarded view then covers it. Commands win over lookups and run with
  // the whole pipeline drained.
  assign s_lookup_ready = init_done_reg && !s_cmd_valid && !s_query_valid && !cmd_busy_reg &&
      !query_busy_reg && !f1_valid_reg && !f2_valid_reg && !h_valid_reg && !w_valid_reg;
  assign s_cmd_ready = init_done_reg && !cmd_busy_reg && !query_busy_reg && pipe_idle;

  // A query reads the gap word with the pipeline drained, after any command.
  assign s_query_ready = s_cmd_ready && !s_cmd_valid;
  assign s_decide_ready = out_valid_reg || wait_reg;

  assign lookup_fire = s_lookup_valid && s_lookup_ready;
  assign cmd_fire = s_cmd_valid && s_cmd_ready;
  assign query_fire = s_query_valid && s_query_ready;
  assign decide_fire = s_decide_valid && s_decide_ready;

  // GAP WORD RAM
  reg                          gap_en;
  reg                          gap_we;
  reg  [           CONN_W-1:0] gap_addr;
  reg  [            RAM_W-1:0] gap_wdata;
  wire [            RAM_W-1:0] gap_rdata;
  wire [            RAM_W-1:0] cmd_word;
  wire [GAP_RANGES*SLOT_W-1:0] no_slots = {GAP_RANGES * SLOT_W{1'b0}};

  assign cmd_word = cmd_destroy_reg ? {RAM_W{1'b0}} : {no_slots, {TOP_W{1'b0}}, cmd_psn_reg};

  always @* begin
    gap_en    = 1'b0;
    gap_we    = 1'b0;
    gap_addr  = s_lookup_conn;
    gap_wdata = w_word_reg[RAM_W-1:0];
    if (!init_done_reg) begin
      gap_en    = 1'b1;
      gap_we    = 1'b1;
      gap_addr  = sweep_index_reg;
      gap_wdata = {RAM_W{1'b0}};
    end else if (cmd_busy_reg) begin
      gap_en    = cmd_applies;
      gap_we    = 1'b1;
      gap_addr  = cmd_conn_reg;
      gap_wdata = cmd_word;
    end else if (w_valid_reg) begin
      gap_en   = 1'b1;
      gap_we   = 1'b1;
      gap_addr = w_conn_reg;
    end else if (cmd_fire) begin
      gap_en   = 1'b1;
      gap_addr = s_cmd_conn;
    end else if (query_fire) begin
      gap_en   = 1'b1;
      gap_addr = s_query_conn;
    end else if (lookup_fire) begin
      gap_en = 1'b1;
    end
  end

  vtr_ram_1p #(
      .DEPTH(CONN_COUNT),
      .WIDTH(RAM_W)
  ) u_gap_ram (
      .clk  (clk),
      .en   (gap_en),
      .we   (gap_we),
      .addr (gap_addr),
      .wdata(gap_wdata),
      .rdata(gap_rdata)
  );

  // GENERATION AND MARK RAM
  // Read with every gap word read. Create writes the new generation with no
  // mark, and a destroy leaves it, so later lookups of the old incarnation
  // stay stale. The refusal mark sits here rather than in the gap word,
  // because the gap word fills three 39-bit macro columns exactly and this
  // RAM has spare width in its macros. Commits and marks write both.
  reg  [SIDE_W-1:0] gen_wdata;
  wire [SIDE_W-1:0] gen_rdata;
  wire [ GEN_W-1:0] stored_gen;
  wire              gen_write;

  assign gen_write  = !init_done_reg || (cmd_busy_reg ? !cmd_destroy_reg : w_valid_reg);
  assign stored_gen = gen_rdata[GEN_W-1:0];

  always @* begin
    if (!init_done_reg) begin
      gen_wdata = {SIDE_W{1'b0}};
    end else if (cmd_busy_reg) begin
      gen_wdata = {{MARK_W{1'b0}}, cmd_gen_reg};
    end else begin
      gen_wdata = w_word_reg[GAP_W-1:GEN_LO];
    end
  end

  vtr_ram_1p #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SIDE_W)
  ) u_gen_ram (
      .clk  (clk),
      .en   (gap_en && (!gap_we || gen_write)),
      .we   (gen_write),
      .addr (gap_addr),
      .wdata(gen_wdata),
      .rdata(gen_rdata)
  );

  // A destroy of another generation is ignored
  assign cmd_applies = !cmd_destroy_reg || (stored_gen == cmd_gen_reg);

  // FRONT STAGE 1
  // The gap word is kept in f1_word_reg if a commit write takes the bank
  // ports in this cycle, and the entry reads go out one cycle later.
  wire [       GAP_W-1:0] f1_word;
  wire                    f1_issue;
  wire [       BANKS-1:0] bank_read_en;
  wire [ BANKS*IDX_W-1:0] bank_read_addr;

  wire [BANKS*SLOT_W-1:0] f1_slots;
  wire [BANKS*SLOT_W-1:0] cmd_slots;

  assign f1_word  = f1_held_reg ? f1_word_reg : {gen_rdata, gap_rdata};
  assign f1_issue = f1_valid_reg && !w_valid_reg;

  // Slot fields padded to one per bank, so a slot number past GAP_RANGES
  // reads as an empty slot.
  generate
    if (GAP_RANGES < BANKS) begin : g_pad
      assign f1_slots  = {{(BANKS - GAP_RANGES) * SLOT_W{1'b0}}, f1_word[RAM_W-1:SLOTS_LO]};
      assign cmd_slots = {{(BANKS - GAP_RANGES) * SLOT_W{1'b0}}, gap_rdata[RAM_W-1:SLOTS_LO]};
    end else begin : g_full
      assign f1_slots  = f1_word[RAM_W-1:SLOTS_LO];
      assign cmd_slots = gap_rdata[RAM_W-1:SLOTS_LO];
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read
      wire [BANK_W-1:0] slot_of_bank = bank[BANK_W-1:0] - f1_conn_reg[BANK_W-1:0];
      wire [SLOT_W-1:0] slot_field = f1_slots[slot_of_bank*SLOT_W+:SLOT_W];

      assign bank_read_en[bank] = f1_issue && slot_field[IDX_W];
      assign bank_read_addr[bank*IDX_W+:IDX_W] = slot_field[IDX_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f1_held_reg  <= 1'b0;
      f2_valid_reg <= 1'b0;
      h_valid_reg  <= 1'b0;
    end else begin
      if (lookup_fire) begin
        f1_valid_reg <= 1'b1;
        f1_held_reg  <= 1'b0;
      end else if (f1_issue) begin
        f1_valid_reg <= 1'b0;
      end else if (f1_valid_reg) begin
        f1_held_reg <= 1'b1;
      end
      f2_valid_reg <= f1_issue;
      if (f2_valid_reg) begin
        h_valid_reg <= 1'b1;
      end else if (h_take) begin
        h_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lookup_fire) begin
      f1_conn_reg <= s_lookup_conn;
      f1_psn_reg  <= s_lookup_psn;
      f1_gen_reg  <= s_lookup_gen;
    end
    if (f1_valid_reg && !f1_held_reg) begin
      f1_word_reg       <= {gen_rdata, gap_rdata};
      f1_stored_gen_reg <= stored_gen;
    end
    if (f1_issue) begin
      f2_conn_reg  <= f1_conn_reg;
      f2_psn_reg   <= f1_psn_reg;
      f2_word_reg  <= f1_word;
      f2_stale_reg <= (f1_held_reg ? f1_stored_gen_reg : stored_gen) != f1_gen_reg;
    end
  end

  // RANGE POOL BANKS
  wire [BANKS*ENTRY_W-1:0] bank_rdata;
  wire [  BANKS*IDX_W-1:0] fifo_head;
  wire [        BANKS-1:0] fifo_head_valid;
  wire [BANKS*COUNT_W-1:0] fifo_count;
  wire [        BANKS-1:0] bank_avail;
  reg  [        BANKS-1:0] fifo_push;
  reg  [  BANKS*IDX_W-1:0] fifo_push_data;
  wire [        BANKS-1:0] fifo_pop;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_we = w_valid_reg && w_bank_we_reg[bank];

      vtr_ram_1p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_entry_ram (
          .clk  (clk),
          .en   (bank_we || bank_read_en[bank]),
          .we   (bank_we),
          .addr (bank_we ? w_bank_addr_reg[bank*IDX_W+:IDX_W] : bank_read_addr[bank*IDX_W+:IDX_W]),
          .wdata(w_bank_data_reg[bank*ENTRY_W+:ENTRY_W]),
          .rdata(bank_rdata[bank*ENTRY_W+:ENTRY_W])
      );

      vtr_fifo #(
          .WIDTH(IDX_W),
          .DEPTH(BANK_DEPTH)
      ) u_free_list (
          .clk        (clk),
          .rst        (rst),
          .s_valid    (fifo_push[bank]),
          .s_ready    (fifo_s_ready[bank]),
          .s_data     (fifo_push_data[bank*IDX_W+:IDX_W]),
          .m_valid    (fifo_head_valid[bank]),
          .m_ready    (fifo_pop[bank]),
          .m_data     (fifo_head[bank*IDX_W+:IDX_W]),
          .count      (fifo_count[bank*COUNT_W+:COUNT_W]),
          .almost_full()
      );

      assign bank_avail[bank] = (fifo_count[bank*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
    end
  endgenerate

  // FRONT STAGE 2
  // Slot k of connection c sits in bank (k + c) mod 8.
  reg     [GAP_RANGES*ENTRY_W-1:0] f2_entry;
  integer                          slot_index;
  reg     [            BANK_W-1:0] f2_bank;

  always @* begin
    f2_entry = {GAP_RANGES * ENTRY_W{1'b0}};
    for (slot_index = 0; slot_index < GAP_RANGES; slot_index = slot_index + 1) begin
      f2_bank = slot_index[BANK_W-1:0] + f2_conn_reg[BANK_W-1:0];
      f2_entry[slot_index*ENTRY_W+:ENTRY_W] = bank_rdata[f2_bank*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    if (f2_valid_reg) begin
      h_conn_reg  <= f2_conn_reg;
      h_psn_reg   <= f2_psn_reg;
      h_word_reg  <= f2_word_reg;
      h_entry_reg <= f2_entry;
      h_stale_reg <= f2_stale_reg;
    end
  end

  // UPDATE LOOP
  wire                          use_fwd;
  wire [             GAP_W-1:0] view_word;
  wire [GAP_RANGES*ENTRY_W-1:0] view_entry;
  wire                          out_accept;
  wire                          commit;
  wire                          mark_set;

  wire [            CONN_W-1:0] out_conn;
  wire [GAP_RANGES*ENTRY_W-1:0] out_entry;
  wire [  GAP_RANGES*IDX_W-1:0] out_index;
  wire [        GAP_RANGES-1:0] out_valid_slots;
  wire [             TOP_W-1:0] out_top;
  wire [        GAP_RANGES-1:0] out_alloc;
  wire [        GAP_RANGES-1:0] out_free;
  wire [        GAP_RANGES-1:0] out_write;
  wire [    `VTR_VERDICT_W-1:0] update_code;

  // A stale lookup is answered as outside the window and never commits
  assign m_verdict_code  = out_stale_reg ? `VTR_VERDICT_WINDOW : update_code;
  assign m_verdict_stale = out_stale_reg;

  assign use_fwd    = use_fwd_reg;
  assign view_word  = use_fwd ? fwd_word_reg : h_word_reg;
  assign view_entry = use_fwd ? fwd_entry_reg : h_entry_reg;

  vtr_gap_update #(
      .CONN_W    (CONN_W),
      .GAP_RANGES(GAP_RANGES),
      .PSN_W     (PSN_W),
      .WINDOW    (WINDOW),
      .IDX_W     (IDX_W)
  ) u_update (
      .clk         (clk),
      .s_valid     (h_take),
      .r1_valid    (r1_valid_reg),
      .r2_valid    (r2_valid_reg),
      .s_conn      (h_conn_reg),
      .s_psn       (h_psn_reg),
      .s_word      (view_word[RAM_W-1:0]),
      .s_entry     (view_entry),
      .bank_avail  (bank_avail),
      .m_conn      (out_conn),
      .m_psn       (m_verdict_psn),
      .m_code      (update_code),
      .m_expected  (m_verdict_expected),
      .m_bitmap    (m_verdict_bitmap),
      .m_gap_opened(m_verdict_gap_opened),
      .m_gap_closed(m_verdict_gap_closed),
      .m_top       (out_top),
      .m_slot_valid(out_valid_slots),
      .m_slot_index(out_index),
      .m_slot_entry(out_entry),
      .m_alloc     (out_alloc),
      .m_free      (out_free),
      .m_write     (out_write)
  );

  // The stale flag follows the update module's stages.
  always @(posedge clk) begin
    if (rst) begin
      r1_stale_reg  <= 1'b0;
      r2_stale_reg  <= 1'b0;
      out_stale_reg <= 1'b0;
    end else begin
      if (h_take) r1_stale_reg <= h_stale_reg;
      if (r1_valid_reg) r2_stale_reg <= r1_stale_reg;
      if (r2_valid_reg) out_stale_reg <= r2_stale_reg;
    end
  end

  // REFUSAL MARK
  // The refused PSN never falls below the expected PSN while its mark is up,
  // because only its own admission can move the expected PSN past it, so its
  // low bits place it exactly, as for a range start.
  reg  [             GAP_W-1:0] loop_word_reg;
  reg  [GAP_RANGES*ENTRY_W-1:0] loop_entry_reg;
  reg                           r1_barred_reg;
  reg                           r1_unmark_reg;
  reg                           r2_barred_reg;
  reg                           r2_unmark_reg;
  reg                           out_barred_reg;
  reg                           out_unmark_reg;
  wire [             PSN_W-1:0] view_distance;
  wire [             OFS_W-1:0] view_mark_offset;
  wire                          view_marked;

  assign view_distance = h_psn_reg - view_word[PSN_W-1:0];
  assign view_mark_offset = view_word[MARK_LO+:OFS_W] - view_word[OFS_W-1:0];
  assign view_marked = view_word[GAP_W-1] &&
      (view_distance[PSN_W-1:OFS_W] == {(PSN_W - OFS_W) {1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      r1_barred_reg  <= 1'b0;
      r1_unmark_reg  <= 1'b0;
      r2_barred_reg  <= 1'b0;
      r2_unmark_reg  <= 1'b0;
      out_barred_reg <= 1'b0;
      out_unmark_reg <= 1'b0;
    end else begin
      if (h_take) begin
        r1_barred_reg <= view_marked && (view_distance[OFS_W-1:0] > view_mark_offset);
        r1_unmark_reg <= view_marked && (view_distance[OFS_W-1:0] == view_mark_offset);
      end
      if (r1_valid_reg) begin
        r2_barred_reg <= r1_barred_reg;
        r2_unmark_reg <= r1_unmark_reg;
      end
      if (r2_valid_reg) begin
        out_barred_reg <= r2_barred_reg;
        out_unmark_reg <= r2_unmark_reg;
      end
    end
  end

  // The loop holds one packet, so its view stays here until the decision
  always @(posedge clk) begin
    if (h_take) begin
      loop_word_reg  <= view_word;
      loop_entry_reg <= view_entry;
    end
  end

  assign m_verdict_barred = out_barred_reg && !out_stale_reg;

  // Loop occupancy mirrors the update module's stages.
  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg  <= 1'b0;
      r2_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
      wait_reg      <= 1'b0;
    end else begin
      r1_valid_reg <= h_take;
      r2_valid_reg <= r1_valid_reg;
      if (r2_valid_reg) begin
        out_valid_reg <= 1'b1;
      end else if (out_valid_reg && (m_verdict_ready || decide_fire)) begin
        out_valid_reg <= 1'b0;
      end
      if (decide_fire) begin
        wait_reg <= 1'b0;
      end else if (out_valid_reg && m_verdict_ready) begin
        wait_reg <= 1'b1;
      end
    end
  end

  assign m_verdict_valid = out_valid_reg;
  assign m_verdict_conn  = out_conn;
  assign out_accept      = (update_code == `VTR_VERDICT_ACCEPT) && !out_stale_reg;
  assign commit          = decide_fire && s_decide_commit && out_accept;
  assign mark_set        = decide_fire && !s_decide_commit && s_decide_mark && out_accept;

  // COMMIT
  // The new range takes the head of its bank's free list in the decision
  // cycle, and the forwarded view is loaded from the same values the write
  // stage stores one cycle later.
  reg     [GAP_RANGES*IDX_W-1:0] post_index;
  reg     [           GAP_W-1:0] post_word;
  reg     [           BANKS-1:0] commit_bank_we;
  reg     [     BANKS*IDX_W-1:0] commit_bank_addr;
  reg     [   BANKS*ENTRY_W-1:0] commit_bank_data;
  reg     [           BANKS-1:0] alloc_bank;
  reg     [           BANKS-1:0] free_bank;
  reg     [     BANKS*IDX_W-1:0] free_data;
  reg     [          BANK_W-1:0] commit_slot_bank;
  integer                        commit_slot;

  always @* begin
    alloc_bank       = {BANKS{1'b0}};
    free_bank        = {BANKS{1'b0}};
    free_data        = {BANKS * IDX_W{1'b0}};
    post_index       = out_index;
    commit_bank_we   = {BANKS{1'b0}};
    commit_bank_addr = {BANKS * IDX_W{1'b0}};
    commit_bank_data = {BANKS * ENTRY_W{1'b0}};
    for (commit_slot = 0; commit_slot < GAP_RANGES; commit_slot = commit_slot + 1) begin
      commit_slot_bank = commit_slot[BANK_W-1:0] + out_conn[BANK_W-1:0];
      if (out_alloc[commit_slot]) begin
        alloc_bank[commit_slot_bank] = 1'b1;
        post_index[commit_slot*IDX_W+:IDX_W] = fifo_head[commit_slot_bank*IDX_W+:IDX_W];
      end
      if (out_free[commit_slot]) begin
        free_bank[commit_slot_bank] = 1'b1;
        free_data[commit_slot_bank*IDX_W+:IDX_W] = out_index[commit_slot*IDX_W+:IDX_W];
      end
    end
    for (commit_slot = 0; commit_slot < GAP_RANGES; commit_slot = commit_slot + 1) begin
      commit_slot_bank = commit_slot[BANK_W-1:0] + out_conn[BANK_W-1:0];
      if (out_write[commit_slot]) begin
        commit_bank_we[commit_slot_bank] = 1'b1;
        commit_bank_addr[commit_slot_bank*IDX_W+:IDX_W] = post_index[commit_slot*IDX_W+:IDX_W];
        commit_bank_data[commit_slot_bank*ENTRY_W+:ENTRY_W] =
            out_entry[commit_slot*ENTRY_W+:ENTRY_W];
      end
    end
    post_word = {GAP_W{1'b0}};
    post_word[PSN_W-1:0] = m_verdict_expected;
    post_word[PSN_W+:TOP_W] = out_top;
    for (commit_slot = 0; commit_slot < GAP_RANGES; commit_slot = commit_slot + 1) begin
      post_word[SLOTS_LO+commit_slot*SLOT_W+:SLOT_W] = {
        out_valid_slots[commit_slot], post_index[commit_slot*IDX_W+:IDX_W]
      };
    end
    post_word[GEN_LO+:GEN_W] = loop_word_reg[GEN_LO+:GEN_W];
    if (!out_unmark_reg) begin
      post_word[MARK_LO+:MARK_W] = loop_word_reg[MARK_LO+:MARK_W];
    end
  end

  assign fifo_pop = commit ? alloc_bank : {BANKS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg   <= 1'b0;
      fwd_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= commit || mark_set;
      if (commit || mark_set) begin
        fwd_valid_reg <= 1'b1;
      end else if (cmd_busy_reg) begin
        fwd_valid_reg <= 1'b0;
      end
    end
  end

  // A mark write keeps the ranges and changes only the mark field
  wire [GAP_W-1:0] mark_word;

  assign mark_word = {1'b1, m_verdict_psn[OFS_W-1:0], loop_word_reg[MARK_LO-1:0]};

  always @(posedge clk) begin
    if (commit) begin
      w_conn_reg      <= out_conn;
      w_word_reg      <= post_word;
      w_bank_we_reg   <= commit_bank_we;
      w_bank_addr_reg <= commit_bank_addr;
      w_bank_data_reg <= commit_bank_data;
      fwd_conn_reg    <= out_conn;
      fwd_word_reg    <= post_word;
      fwd_entry_reg   <= out_entry;
    end else if (mark_set) begin
      w_conn_reg    <= out_conn;
      w_word_reg    <= mark_word;
      w_bank_we_reg <= {BANKS{1'b0}};
      fwd_conn_reg  <= out_conn;
      fwd_word_reg  <= mark_word;
      fwd_entry_reg <= loop_entry_reg;
    end
  end

  // The forwarding match is taken one cycle early from the next values of
  // both sides, so the wide view mux at R0 hangs off a flop rather than a
  // connection compare.
  wire              fwd_valid_next = commit || mark_set || (fwd_valid_reg && !cmd_busy_reg);
  wire [CONN_W-1:0] fwd_conn_next = (commit || mark_set) ? out_conn : fwd_conn_reg;
  wire [CONN_W-1:0] h_conn_next = f2_valid_reg ? f2_conn_reg : h_conn_reg;

  always @(posedge clk) begin
    if (rst) begin
      use_fwd_reg <= 1'b0;
    end else begin
      use_fwd_reg <= fwd_valid_next && (fwd_conn_next == h_conn_next);
    end
  end

  // COMMANDS
  // Create and destroy both return every range the connection still holds,
  // so a create over a live connection cannot leak pool entries.
  always @(posedge clk) begin
    if (rst) begin
      cmd_busy_reg   <= 1'b0;
      query_busy_reg <= 1'b0;
    end else begin
      cmd_busy_reg   <= cmd_fire;
      query_busy_reg <= query_fire;
    end
  end

  // QUERY
  assign m_query_valid    = query_busy_reg;
  assign m_query_expected = gap_rdata[PSN_W-1:0];

  always @(posedge clk) begin
    if (cmd_fire) begin
      cmd_destroy_reg <= s_cmd_destroy;
      cmd_conn_reg    <= s_cmd_conn;
      cmd_psn_reg     <= s_cmd_psn;
      cmd_gen_reg     <= s_cmd_gen;
    end
  end

  // FREE LIST PUSHES
  integer              push_bank;
  reg     [BANK_W-1:0] cmd_slot;
  reg     [SLOT_W-1:0] cmd_field;

  always @* begin
    fifo_push      = {BANKS{1'b0}};
    fifo_push_data = {BANKS * IDX_W{1'b0}};
    for (push_bank = 0; push_bank < BANKS; push_bank = push_bank + 1) begin
      cmd_slot  = push_bank[BANK_W-1:0] - cmd_conn_reg[BANK_W-1:0];
      cmd_field = cmd_slots[cmd_slot*SLOT_W+:SLOT_W];
      if (sweep_push) begin
        fifo_push[push_bank] = &fifo_s_ready;
        fifo_push_data[push_bank*IDX_W+:IDX_W] = sweep_index_reg[IDX_W-1:0];
      end else if (cmd_busy_reg) begin
        fifo_push[push_bank] = cmd_applies && cmd_field[IDX_W];
        fifo_push_data[push_bank*IDX_W+:IDX_W] = cmd_field[IDX_W-1:0];
      end else begin
        fifo_push[push_bank] = commit && free_bank[push_bank];
        fifo_push_data[push_bank*IDX_W+:IDX_W] = free_data[push_bank*IDX_W+:IDX_W];
      end
    end
  end

endmodule

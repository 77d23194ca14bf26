// Receive descriptor cache with shared entries found through per-connection pages and one own entry per connection.
`include "vtr_defs.vh"

module vtr_wq_rcache #(
    parameter CONN_W = 12,
    parameter ENTRIES = 1024,  // power of two
    parameter PAGE = 32,  // sequences per page, power of two
    parameter PAGES = 8,  // pages per connection, power of two, 2 or more
    parameter DATA_W = 202,  // completion queue, wr_id, addr, key, length
    parameter CONTEXT_W = 8  // carried from request to result
) (
    input wire clk,
    input wire rst,

    // Initialization sweep
    input wire              clear_valid,
    input wire [CONN_W-1:0] clear_conn,

    // Operation, taken in every cycle outside the sweep
    input wire                      s_valid,
    input wire [               1:0] s_code,
    input wire [        CONN_W-1:0] s_conn,
    input wire [    `VTR_GEN_W-1:0] s_gen,
    input wire [`VTR_MSG_SEQ_W-1:0] s_seq,
    input wire [        DATA_W-1:0] s_data,
    input wire [     CONTEXT_W-1:0] s_context,

    // Result, three cycles after the operation
    output reg                  m_valid,
    output reg                  m_hit,
    output reg                  m_own,     // the hit was in the connection's own entry
    output reg                  m_full,
    output wire [   DATA_W-1:0] m_data,
    output reg  [CONTEXT_W-1:0] m_context
);

  localparam CODE_LOOK = 2'd0;
  localparam CODE_INSERT = 2'd1;
  localparam CODE_REMOVE = 2'd2;
  localparam CODE_PASS = 2'd3;  // no access, the data comes back

  localparam SEQ_W = `VTR_MSG_SEQ_W;
  localparam CONN_COUNT = 1 << CONN_W;
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam OFFSET_W = $clog2(PAGE);
  localparam SLOT_W = $clog2(PAGES);
  localparam COUNT_W = $clog2(PAGE + 1);
  localparam LIVE_W = $clog2(ENTRIES + 1);

  // A connection's descriptors are consecutive sequences [low, high), so
  // the longest run whose pages never share a slot is this one.
  localparam [SEQ_W-1:0] SPAN = (PAGES - 1) * PAGE + 1;

  // Connection state word: generation, the run cached, the own entry and
  // one slot per page (valid, page, shared entries in it)
  localparam PSLOT_W = 1 + ENTRY_W + COUNT_W;
  localparam S_GEN = 0;
  localparam S_LOW = S_GEN + `VTR_GEN_W;
  localparam S_HIGH = S_LOW + SEQ_W;
  localparam S_OWN = S_HIGH + SEQ_W;
  localparam S_OWN_SEQ = S_OWN + 1;
  localparam S_SLOTS = S_OWN_SEQ + SEQ_W;
  localparam STATE_W = S_SLOTS + PAGES * PSLOT_W;

  // ==========================================================================
  // TAKE
  // ==========================================================================

  reg                   c_valid_reg;
  reg  [           1:0] c_code_reg;
  reg  [    CONN_W-1:0] c_conn_reg;
  reg  [`VTR_GEN_W-1:0] c_gen_reg;
  reg  [     SEQ_W-1:0] c_seq_reg;
  reg  [    DATA_W-1:0] c_data_reg;
  reg  [ CONTEXT_W-1:0] c_context_reg;

  wire                  take;

  assign take = s_valid && !clear_valid;

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= take;
    end
    c_code_reg    <= s_code;
    c_conn_reg    <= s_conn;
    c_gen_reg     <= s_gen;
    c_seq_reg     <= s_seq;
    c_data_reg    <= s_data;
    c_context_reg <= s_context;
  end

  // ==========================================================================
  // CONNECTION STATE
  // ==========================================================================

  // The state RAM returns the old word for a connection written in the
  // cycle it is read, so the two words written last are forwarded, the
  // newer first.
  reg                write_reg;
  reg  [ CONN_W-1:0] write_conn_reg;
  reg  [STATE_W-1:0] write_word_reg;
  reg                history_reg;
  reg  [ CONN_W-1:0] history_conn_reg;
  reg  [STATE_W-1:0] history_word_reg;
  reg  [        2:0] match_reg;  // same connection as the operation 1, 2 or 3 ahead

  wire [STATE_W-1:0] state_rdata;
  reg  [STATE_W-1:0] word;

  // The connection compares of the forwarding and refusal checks are made
  // at the take, to keep them off the compare stage's paths.
  always @(posedge clk) begin
    match_reg[0] <= s_conn == c_conn_reg;
    match_reg[1] <= s_conn == write_conn_reg;
    match_reg[2] <= s_conn == history_conn_reg;
  end

  always @* begin
    if (write_reg && match_reg[0]) begin
      word = write_word_reg;
    end else if (history_reg && match_reg[1]) begin
      word = history_word_reg;
    end else begin
      word = state_rdata;
    end
  end

  wire [`VTR_GEN_W-1:0] state_gen;
  wire [     SEQ_W-1:0] state_low;
  wire [     SEQ_W-1:0] state_high;
  wire                  state_own;
  wire [     SEQ_W-1:0] state_own_seq;
  wire                  state_busy;
  wire                  state_live;
  wire [     SEQ_W-1:0] ahead;  // sequence minus low
  wire [    SLOT_W-1:0] slot;
  wire [   PSLOT_W-1:0] slot_word;
  wire                  slot_valid;
  wire [   ENTRY_W-1:0] slot_page;
  wire [   COUNT_W-1:0] slot_count;
  wire [  OFFSET_W-1:0] offset;

  assign state_gen = word[S_GEN+:`VTR_GEN_W];
  assign state_low = word[S_LOW+:SEQ_W];
  assign state_high = word[S_HIGH+:SEQ_W];
  assign state_own = word[S_OWN];
  assign state_own_seq = word[S_OWN_SEQ+:SEQ_W];
  assign state_busy = state_low != state_high;
  assign state_live = state_busy && state_gen == c_gen_reg;
  assign ahead = c_seq_reg - state_low;
  assign slot = c_seq_reg[OFFSET_W+:SLOT_W];
  assign slot_word = word[S_SLOTS+slot*PSLOT_W+:PSLOT_W];
  assign slot_valid = slot_word[PSLOT_W-1];
  assign slot_page = slot_word[COUNT_W+:ENTRY_W];
  assign slot_count = slot_word[COUNT_W-1:0];
  assign offset = c_seq_reg[OFFSET_W-1:0];

  // ==========================================================================
  // REFUSED INSERTS
  // ==========================================================================

  // An insert in the three cycles after a refused one of its connection is
  // refused too, although there may be room. Inserts of a connection come
  // in ring order and the client sees a refusal three cycles late, so this
  // keeps a later descriptor from being cached while an earlier one is
  // missing.
  reg                  refused;
  reg     [       2:0] refuse_reg;
  reg                  insert_blocked;
  integer              r;

  always @* begin
    insert_blocked = 1'b0;
    for (r = 0; r < 3; r = r + 1) begin
      if (refuse_reg[r] && match_reg[r]) begin
        insert_blocked = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      refuse_reg <= 3'd0;
    end else begin
      refuse_reg <= {refuse_reg[1:0], refused};
    end
  end

  // ==========================================================================
  // FREE ENTRIES AND PAGES
  // ==========================================================================

  // A page is never short while an entry is free, because every page in use
  // holds at least one shared entry. Pages are taken and given back in the
  // compare stage, entries in the write stage, where a removed entry's
  // number is known. The live count, kept in the compare stage, decides
  // between a shared and an own entry.
  reg  [ENTRIES-1:0] entry_free_reg;
  reg  [ENTRIES-1:0] page_free_reg;
  reg  [ LIVE_W-1:0] live_reg;

  // The next page and entry to take are chosen a cycle ahead and held in
  // registers, so no search lies before the RAM addresses. A take and a give
  // never meet in one cycle. On a take the register loads a search that
  // skips the index being taken, and a give refills an empty register
  // directly, because its search would see the given index a cycle late.
  reg  [ENTRY_W-1:0] entry_first_reg;
  reg                entry_first_valid_reg;
  reg  [ENTRY_W-1:0] page_first_reg;
  reg                page_first_valid_reg;
  wire [ENTRIES-1:0] entry_skip;
  wire [ENTRIES-1:0] page_skip;

  assign entry_skip = entry_first_valid_reg ? {{(ENTRIES - 1) {1'b0}}, 1'b1} << entry_first_reg :
      {ENTRIES{1'b0}};
  assign page_skip = page_first_valid_reg ? {{(ENTRIES - 1) {1'b0}}, 1'b1} << page_first_reg :
      {ENTRIES{1'b0}};

  // FIRST FREE SEARCH
  // Two balanced trees in heap order. Node n joins nodes 2n and 2n+1, the
  // leaves are nodes ENTRIES to 2*ENTRIES-1, and a node's index holds the
  // bits below its height.
  localparam NODES = 2 * ENTRIES;

  wire [                NODES-1:1] entry_any;
  wire [                NODES-1:1] page_any;
  wire [ENTRIES*ENTRY_W-1:ENTRY_W] entry_index;
  wire [ENTRIES*ENTRY_W-1:ENTRY_W] page_index;
  wire [              ENTRY_W-1:0] entry_search;
  wire [              ENTRY_W-1:0] page_search;

  assign entry_any[NODES-1:ENTRIES] = entry_free_reg & ~entry_skip;
  assign page_any[NODES-1:ENTRIES] = page_free_reg & ~page_skip;

  genvar node;
  generate
    for (node = 1; node < ENTRIES; node = node + 1) begin : g_search
      localparam HEIGHT = ENTRY_W + 1 - $clog2(node + 1);
      localparam [ENTRY_W-1:0] HIGH_BIT = 1 << (HEIGHT - 1);

      assign entry_any[node] = entry_any[2*node] || entry_any[2*node+1];
      assign page_any[node] = page_any[2*node] || page_any[2*node+1];

      if (HEIGHT == 1) begin : g_last
        assign entry_index[node*ENTRY_W+:ENTRY_W] = entry_any[2*node] ? {ENTRY_W{1'b0}} : HIGH_BIT;
        assign page_index[node*ENTRY_W+:ENTRY_W] = page_any[2*node] ? {ENTRY_W{1'b0}} : HIGH_BIT;
      end else begin : g_inner
        assign entry_index[node*ENTRY_W+:ENTRY_W] = entry_any[2*node] ?
            entry_index[2*node*ENTRY_W+:ENTRY_W] : HIGH_BIT | entry_index[(2*node+1)*ENTRY_W+:ENTRY_W];
        assign page_index[node*ENTRY_W+:ENTRY_W] = page_any[2*node] ?
            page_index[2*node*ENTRY_W+:ENTRY_W] : HIGH_BIT | page_index[(2*node+1)*ENTRY_W+:ENTRY_W];
      end
    end
  endgenerate

  assign entry_search = entry_index[ENTRY_W+:ENTRY_W];
  assign page_search  = page_index[ENTRY_W+:ENTRY_W];

  // ==========================================================================
  // COMPARE
  // ==========================================================================

  reg               hit;
  reg               own_hit;
  reg               full;
  reg               shared_insert;
  reg               own_insert;
  reg               shared_remove;
  reg               page_take;
  reg               page_give;
  reg [ENTRY_W-1:0] page;
  reg [STATE_W-1:0] new_word;
  reg               new_write;
  reg [PSLOT_W-1:0] new_slot;

  always @* begin
    hit           = 1'b0;
    own_hit       = 1'b0;
    full          = 1'b0;
    shared_insert = 1'b0;
    own_insert    = 1'b0;
    shared_remove = 1'b0;
    page_take     = 1'b0;
    page_give     = 1'b0;
    page          = slot_page;
    new_word      = word;
    new_write     = 1'b0;
    new_slot      = slot_word;
    refused       = 1'b0;

    if (c_code_reg == CODE_LOOK) begin
      hit     = state_live && ahead < (state_high - state_low);
      own_hit = hit && state_own && c_seq_reg == state_own_seq;
    end

    // A removal takes the oldest descriptor only, because consumes and the
    // walk go in ring order.
    if (c_code_reg == CODE_REMOVE) begin
      hit     = state_live && c_seq_reg == state_low;
      own_hit = hit && state_own && c_seq_reg == state_own_seq;
      if (c_valid_reg && hit) begin
        new_word[S_LOW+:SEQ_W] = c_seq_reg + 1'b1;
        new_write = 1'b1;
        if (own_hit) begin
          new_word[S_OWN] = 1'b0;
        end else begin
          shared_remove = 1'b1;
          new_slot[COUNT_W-1:0] = slot_count - 1'b1;
          if (slot_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
            new_slot[PSLOT_W-1] = 1'b0;
            page_give = 1'b1;
          end
        end
      end
    end

    // An insert extends the run at its high end, or starts a new run. An
    // insert of another generation, out of ring order or past the span is
    // refused like one that finds the store full.
    if (c_code_reg == CODE_INSERT) begin
      full = insert_blocked || (state_busy && (state_gen != c_gen_reg ||
          c_seq_reg != state_high || ahead >= SPAN)) ||
          (live_reg == ENTRIES[LIVE_W-1:0] && state_own);
      if (c_valid_reg) begin
        refused = full;
        if (!full) begin
          new_write = 1'b1;
          new_word[S_HIGH+:SEQ_W] = c_seq_reg + 1'b1;
          if (!state_busy) begin
            new_word[S_GEN+:`VTR_GEN_W] = c_gen_reg;
            new_word[S_LOW+:SEQ_W] = c_seq_reg;
          end
          if (live_reg != ENTRIES[LIVE_W-1:0]) begin
            shared_insert = 1'b1;
            if (slot_valid) begin
              new_slot[COUNT_W-1:0] = slot_count + 1'b1;
            end else begin
              page_take = 1'b1;
              page      = page_first_reg;
              new_slot  = {1'b1, page_first_reg, {{(COUNT_W - 1) {1'b0}}, 1'b1}};
            end
          end else begin
            own_insert = 1'b1;
            new_word[S_OWN] = 1'b1;
            new_word[S_OWN_SEQ+:SEQ_W] = c_seq_reg;
          end
        end
      end
    end

    new_word[S_SLOTS+slot*PSLOT_W+:PSLOT_W] = new_slot;
  end

  always @(posedge clk) begin
    if (rst) begin
      live_reg      <= {LIVE_W{1'b0}};
      page_free_reg <= {ENTRIES{1'b1}};
    end else begin
      live_reg <= live_reg + {{(LIVE_W - 1) {1'b0}}, shared_insert} -
          {{(LIVE_W - 1) {1'b0}}, shared_remove};
      if (page_take) begin
        page_free_reg[page_first_reg] <= 1'b0;
      end
      if (page_give) begin
        page_free_reg[slot_page] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      page_first_reg       <= {ENTRY_W{1'b0}};
      page_first_valid_reg <= 1'b1;
    end else if (page_take) begin
      page_first_reg       <= page_search;
      page_first_valid_reg <= page_any[1];
    end else if (page_give && !page_first_valid_reg) begin
      page_first_reg       <= slot_page;
      page_first_valid_reg <= 1'b1;
    end else if (!page_first_valid_reg) begin
      page_first_reg       <= page_search;
      page_first_valid_reg <= page_any[1];
    end
  end

  // ==========================================================================
  // OWN ENTRIES
  // ==========================================================================

  // The descriptor RAM is read at the take and written in the compare
  // stage, so only the write of the operation just ahead is forwarded.
  reg               own_write_reg;
  reg  [DATA_W-1:0] own_write_data_reg;
  wire [DATA_W-1:0] own_rdata;
  wire [DATA_W-1:0] own_data;

  assign own_data = (own_write_reg && match_reg[0]) ? own_write_data_reg :
      own_rdata;

  always @(posedge clk) begin
    if (rst) begin
      own_write_reg <= 1'b0;
    end else begin
      own_write_reg <= own_insert;
    end
    own_write_data_reg <= c_data_reg;
  end

  // ==========================================================================
  // WRITE STAGE
  // ==========================================================================

  // The page RAM is read in the compare stage and written here, so the
  // entry of the insert one stage ahead, whose write the read missed, is
  // forwarded by page and offset.
  reg                  w_valid_reg;
  reg  [          1:0] w_code_reg;
  reg                  w_hit_reg;
  reg                  w_own_reg;
  reg                  w_full_reg;
  reg                  w_shared_insert_reg;
  reg                  w_shared_remove_reg;
  reg  [  ENTRY_W-1:0] w_page_reg;
  reg  [ OFFSET_W-1:0] w_offset_reg;
  reg  [   DATA_W-1:0] w_data_reg;
  reg  [   DATA_W-1:0] w_own_data_reg;
  reg  [CONTEXT_W-1:0] w_context_reg;

  reg                  last_insert_reg;  // the insert whose write the page RAM read missed
  reg  [  ENTRY_W-1:0] last_page_reg;
  reg  [ OFFSET_W-1:0] last_offset_reg;
  reg  [  ENTRY_W-1:0] last_entry_reg;

  wire [  ENTRY_W-1:0] page_rdata;
  wire [  ENTRY_W-1:0] entry;
  wire                 entry_read;

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg         <= 1'b0;
      w_shared_insert_reg <= 1'b0;
      w_shared_remove_reg <= 1'b0;
      write_reg           <= 1'b0;
      history_reg         <= 1'b0;
    end else begin
      w_valid_reg         <= c_valid_reg;
      w_shared_insert_reg <= shared_insert;
      w_shared_remove_reg <= shared_remove;
      write_reg           <= new_write;
      history_reg         <= write_reg;
    end
    w_code_reg       <= c_code_reg;
    w_hit_reg        <= (c_code_reg == CODE_LOOK || c_code_reg == CODE_REMOVE) && hit;
    w_own_reg        <= own_hit;
    w_full_reg       <= full;
    w_page_reg       <= page;
    w_offset_reg     <= offset;
    w_data_reg       <= c_data_reg;
    w_own_data_reg   <= own_data;
    w_context_reg    <= c_context_reg;
    write_conn_reg   <= c_conn_reg;
    write_word_reg   <= new_word;
    history_conn_reg <= write_conn_reg;
    history_word_reg <= write_word_reg;
  end

  assign entry = (last_insert_reg && last_page_reg == w_page_reg && last_offset_reg == w_offset_reg) ?
      last_entry_reg : page_rdata;
  assign entry_read = w_valid_reg && w_hit_reg && !w_own_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_insert_reg <= 1'b0;
      entry_free_reg  <= {ENTRIES{1'b1}};
    end else begin
      last_insert_reg <= w_shared_insert_reg;
      if (w_shared_insert_reg) begin
        entry_free_reg[entry_first_reg] <= 1'b0;
      end
      if (w_shared_remove_reg) begin
        entry_free_reg[entry] <= 1'b1;
      end
    end
    last_page_reg   <= w_page_reg;
    last_offset_reg <= w_offset_reg;
    last_entry_reg  <= entry_first_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      entry_first_reg       <= {ENTRY_W{1'b0}};
      entry_first_valid_reg <= 1'b1;
    end else if (w_shared_insert_reg) begin
      entry_first_reg       <= entry_search;
      entry_first_valid_reg <= entry_any[1];
    end else if (w_shared_remove_reg && !entry_first_valid_reg) begin
      entry_first_reg       <= entry;
      entry_first_valid_reg <= 1'b1;
    end else if (!entry_first_valid_reg) begin
      entry_first_reg       <= entry_search;
      entry_first_valid_reg <= entry_any[1];
    end
  end

  // ==========================================================================
  // RESULT
  // ==========================================================================

  reg               r_pass_reg;
  reg               r_own_reg;
  reg  [DATA_W-1:0] r_data_reg;
  wire [DATA_W-1:0] entry_rdata;

  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= w_valid_reg;
    end
    m_hit      <= w_hit_reg;
    m_own      <= w_hit_reg && w_own_reg;
    m_full     <= w_full_reg;
    m_context  <= w_context_reg;
    r_pass_reg <= w_code_reg == CODE_PASS;
    r_own_reg  <= w_own_reg;
    r_data_reg <= (w_code_reg == CODE_PASS) ? w_data_reg : w_own_data_reg;
  end

  assign m_data = (r_pass_reg || r_own_reg) ? r_data_reg : entry_rdata;

  // ==========================================================================
  // STORAGE
  // ==========================================================================

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(STATE_W)
  ) u_state (
      .clk  (clk),
      .rst  (rst),
      .we   (clear_valid || write_reg),
      .waddr(clear_valid ? clear_conn : write_conn_reg),
      .wdata(clear_valid ? {STATE_W{1'b0}} : write_word_reg),
      .re   (take),
      .raddr(s_conn),
      .rdata(state_rdata)
  );

  // PAGE RAM
  // The page RAM has one port, because a two-bank RAM of this depth needs a
  // live-value table of 32,768 registers. A read in the compare stage has
  // the port first, and an insert's write that meets it is held. An insert
  // never reads, so the cycle before every write leaves the port free, and
  // the held write goes there, before the next write comes. A read that
  // finds its row held takes the held entry.
  localparam PAGE_ADDR_W = ENTRY_W + OFFSET_W;

  reg                    held_reg;
  reg  [PAGE_ADDR_W-1:0] held_addr_reg;
  reg  [    ENTRY_W-1:0] held_entry_reg;
  reg                    held_hit_reg;
  reg  [    ENTRY_W-1:0] held_hit_entry_reg;
  wire                   page_read;
  wire                   page_write;
  wire [PAGE_ADDR_W-1:0] page_raddr;
  wire [PAGE_ADDR_W-1:0] page_waddr;
  wire [PAGE_ADDR_W-1:0] page_addr;
  wire [    ENTRY_W-1:0] page_wdata;
  wire [    ENTRY_W-1:0] page_ram_rdata;

  assign page_read  = c_valid_reg && hit;
  assign page_write = !page_read && (held_reg || w_shared_insert_reg);
  assign page_raddr = {slot_page, offset};
  assign page_waddr = {w_page_reg, w_offset_reg};
  assign page_addr  = page_read ? page_raddr : held_reg ? held_addr_reg : page_waddr;
  assign page_wdata = held_reg ? held_entry_reg : entry_first_reg;
  assign page_rdata = held_hit_reg ? held_hit_entry_reg : page_ram_rdata;

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= 1'b0;
    end else begin
      held_reg <= page_read && (held_reg || w_shared_insert_reg);
    end
    if (page_read && w_shared_insert_reg) begin
      held_addr_reg  <= page_waddr;
      held_entry_reg <= entry_first_reg;
    end
    held_hit_reg       <= held_reg && held_addr_reg == page_raddr;
    held_hit_entry_reg <= held_entry_reg;
  end

  vtr_ram_1p #(
      .DEPTH(ENTRIES * PAGE),
      .WIDTH(ENTRY_W)
  ) u_page (
      .clk  (clk),
      .en   (page_read || page_write),
      .we   (page_write),
      .addr (page_addr),
      .wdata(page_wdata),
      .rdata(page_ram_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DATA_W)
  ) u_entry (
      .clk  (clk),
      .rst  (rst),
      .we   (w_shared_insert_reg),
      .waddr(entry_first_reg),
      .wdata(w_data_reg),
      .re   (entry_read),
      .raddr(entry),
      .rdata(entry_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(DATA_W)
  ) u_own (
      .clk  (clk),
      .rst  (rst),
      .we   (own_insert),
      .waddr(c_conn_reg),
      .wdata(c_data_reg),
      .re   (take),
      .raddr(s_conn),
      .rdata(own_rdata)
  );

endmodule

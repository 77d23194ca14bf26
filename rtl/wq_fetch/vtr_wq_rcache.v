// Receive descriptor cache, set-associative on connection and receive sequence with one entry of its own per connection.
`include "vtr_defs.vh"

module vtr_wq_rcache #(
    parameter CONN_W = 12,
    parameter SETS = 256,  // power of two
    parameter WAYS = 4,
    parameter DATA_W = 202,  // completion queue, wr_id, addr, key, length
    parameter CONTEXT_W = 8,  // carried from request to result
    parameter SET_W = $clog2(SETS),  // derived
    parameter WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1  // derived
) (
    input wire clk,
    input wire rst,

    // Initialization sweep
    input wire             clear_valid,
    input wire [SET_W-1:0] clear_set,

    // Operation, taken in every cycle outside the sweep
    input wire                      s_valid,
    input wire [               1:0] s_code,
    input wire [        CONN_W-1:0] s_conn,
    input wire [    `VTR_GEN_W-1:0] s_gen,
    input wire [`VTR_MSG_SEQ_W-1:0] s_seq,
    input wire [        DATA_W-1:0] s_data,
    input wire [     CONTEXT_W-1:0] s_context,

    // Result, two cycles after the operation
    output reg                 m_valid,
    output reg                 m_hit,
    output reg                 m_own,  // the hit was in the connection's own entry
    output reg                 m_full,
    output reg [   DATA_W-1:0] m_data,
    output reg [CONTEXT_W-1:0] m_context
);

  localparam CODE_INSERT = 2'd1;
  localparam CODE_REMOVE = 2'd2;
  localparam CODE_PASS = 2'd3;  // no access, the data comes back

  localparam TAG_W = CONN_W + `VTR_GEN_W + `VTR_MSG_SEQ_W;
  localparam ENTRY_W = 1 + TAG_W + DATA_W;
  localparam WORD_W = WAYS * ENTRY_W;
  localparam E_TAG = DATA_W;
  localparam E_VALID = DATA_W + TAG_W;

  // Each connection owns one entry beside the sets, taken by an insert that
  // finds its set full. A connection is therefore refused only while it
  // holds an entry of its own, which its own consume frees. The owned
  // entries' tags sit PRIV_ROW_CONNS to a row in a RAM that the sweep
  // clears, and their descriptors one to a row in a RAM of their own.
  localparam CONN_COUNT = 1 << CONN_W;
  localparam PRIV_SLOT_W = (CONN_W > SET_W) ? CONN_W - SET_W : 0;
  localparam PRIV_ROW_CONNS = 1 << PRIV_SLOT_W;
  localparam PRIV_ROWS = CONN_COUNT / PRIV_ROW_CONNS;
  localparam PRIV_ROW_W = (PRIV_ROWS > 1) ? $clog2(PRIV_ROWS) : 1;
  localparam PSLOT_W = (PRIV_SLOT_W > 0) ? PRIV_SLOT_W : 1;
  localparam KEY_W = `VTR_GEN_W + `VTR_MSG_SEQ_W;
  localparam PTAG_W = 1 + KEY_W;
  localparam PWORD_W = PRIV_ROW_CONNS * PTAG_W;

  function [PRIV_ROW_W-1:0] priv_row_of;
    input [CONN_W-1:0] conn;
    integer i;
    begin
      priv_row_of = {PRIV_ROW_W{1'b0}};
      for (i = PRIV_SLOT_W; i < CONN_W; i = i + 1) begin
        priv_row_of[i-PRIV_SLOT_W] = conn[i];
      end
    end
  endfunction

  function [PSLOT_W-1:0] priv_slot_of;
    input [CONN_W-1:0] conn;
    integer i;
    begin
      priv_slot_of = {PSLOT_W{1'b0}};
      for (i = 0; i < PRIV_SLOT_W; i = i + 1) begin
        priv_slot_of[i] = conn[i];
      end
    end
  endfunction

  function [SET_W-1:0] set_of;
    input [CONN_W-1:0] conn;
    input [SET_W-1:0] seq;
    integer i;
    reg [SET_W-1:0] spread;
    begin
      spread = {SET_W{1'b0}};
      for (i = 0; i < CONN_W; i = i + 1) begin
        spread[SET_W-1-(i%SET_W)] = spread[SET_W-1-(i%SET_W)] ^ conn[i];
      end
      set_of = seq ^ spread;
    end
  endfunction

  // READ STAGE
  reg                  read_valid_reg;
  reg  [          1:0] read_code_reg;
  reg  [    TAG_W-1:0] read_tag_reg;
  reg  [   DATA_W-1:0] read_data_reg;
  reg  [    SET_W-1:0] read_set_reg;
  reg  [CONTEXT_W-1:0] read_context_reg;

  wire [    SET_W-1:0] request_set;
  assign request_set = set_of(s_conn, s_seq[SET_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_valid && !clear_valid;
    end
    read_code_reg    <= s_code;
    read_tag_reg     <= {s_conn, s_gen, s_seq};
    read_data_reg    <= s_data;
    read_set_reg     <= request_set;
    read_context_reg <= s_context;
  end

  // FORWARDING
  // The RAM returns the old word when a set is read in the cycle it is
  // written, so the two words written last are forwarded, the newer first.
  reg               write_reg;
  reg  [ SET_W-1:0] write_set_reg;
  reg  [WORD_W-1:0] write_word_reg;
  reg               history_reg;
  reg  [ SET_W-1:0] history_set_reg;
  reg  [WORD_W-1:0] history_word_reg;

  wire [WORD_W-1:0] ram_rdata;
  reg  [WORD_W-1:0] word;

  always @* begin
    if (write_reg && write_set_reg == read_set_reg) begin
      word = write_word_reg;
    end else if (history_reg && history_set_reg == read_set_reg) begin
      word = history_word_reg;
    end else begin
      word = ram_rdata;
    end
  end

  // WAY MATCH
  reg                  match_found;
  reg     [ WAY_W-1:0] match_way;
  reg     [DATA_W-1:0] match_data;
  reg                  free_found;
  reg     [ WAY_W-1:0] free_way;
  integer              w;

  always @* begin
    match_found = 1'b0;
    match_way   = {WAY_W{1'b0}};
    match_data  = {DATA_W{1'b0}};
    free_found  = 1'b0;
    free_way    = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (word[w*ENTRY_W+E_VALID] && word[w*ENTRY_W+E_TAG+:TAG_W] == read_tag_reg) begin
        match_found = 1'b1;
        match_way   = w[WAY_W-1:0];
        match_data  = word[w*ENTRY_W+:DATA_W];
      end
      if (!word[w*ENTRY_W+E_VALID]) begin
        free_found = 1'b1;
        free_way   = w[WAY_W-1:0];
      end
    end
  end

  // REFUSED INSERTS
  // An insert right behind a refused one of its connection is refused too,
  // although its set may have room. Inserts of a connection come in ring
  // order and the client sees a refusal two cycles late, so this keeps a
  // later descriptor from being cached while an earlier one is missing.
  reg               refused;
  reg               refuse_reg;
  reg  [CONN_W-1:0] refuse_conn_reg;
  reg               refuse_old_reg;
  reg  [CONN_W-1:0] refuse_old_conn_reg;
  wire [CONN_W-1:0] read_conn;
  wire              insert_blocked;

  assign read_conn = read_tag_reg[TAG_W-1-:CONN_W];
  assign insert_blocked = (refuse_reg && refuse_conn_reg == read_conn) ||
      (refuse_old_reg && refuse_old_conn_reg == read_conn);

  always @(posedge clk) begin
    if (rst) begin
      refuse_reg     <= 1'b0;
      refuse_old_reg <= 1'b0;
    end else begin
      refuse_reg     <= refused;
      refuse_old_reg <= refuse_reg;
    end
    refuse_conn_reg     <= read_conn;
    refuse_old_conn_reg <= refuse_conn_reg;
  end

  // OWNED ENTRY
  // The tag RAM is forwarded like the set RAM. The descriptor RAM is written
  // in the compare stage, so only the write of the operation just ahead is
  // forwarded.
  reg                   priv_write_reg;
  reg  [PRIV_ROW_W-1:0] priv_write_row_reg;
  reg  [   PWORD_W-1:0] priv_write_word_reg;
  reg                   priv_history_reg;
  reg  [PRIV_ROW_W-1:0] priv_history_row_reg;
  reg  [   PWORD_W-1:0] priv_history_word_reg;
  reg                   priv_data_write_reg;
  reg  [    CONN_W-1:0] priv_data_conn_reg;
  reg  [    DATA_W-1:0] priv_data_reg;

  wire [   PWORD_W-1:0] priv_rdata;
  wire [    DATA_W-1:0] priv_data_rdata;
  wire [PRIV_ROW_W-1:0] read_priv_row;
  wire [   PSLOT_W-1:0] read_priv_slot;
  reg  [   PWORD_W-1:0] priv_word;
  reg  [    PTAG_W-1:0] priv_tag;
  reg                   priv_busy;
  reg                   priv_match;
  reg  [    DATA_W-1:0] priv_data;

  assign read_priv_row  = priv_row_of(read_conn);
  assign read_priv_slot = priv_slot_of(read_conn);

  always @* begin
    if (priv_write_reg && priv_write_row_reg == read_priv_row) begin
      priv_word = priv_write_word_reg;
    end else if (priv_history_reg && priv_history_row_reg == read_priv_row) begin
      priv_word = priv_history_word_reg;
    end else begin
      priv_word = priv_rdata;
    end
    priv_tag   = priv_word[read_priv_slot*PTAG_W+:PTAG_W];
    priv_busy  = priv_tag[PTAG_W-1];
    priv_match = priv_busy && (priv_tag[KEY_W-1:0] == read_tag_reg[KEY_W-1:0]);
    if (priv_data_write_reg && priv_data_conn_reg == read_conn) begin
      priv_data = priv_data_reg;
    end else begin
      priv_data = priv_data_rdata;
    end
  end

  // UPDATE
  reg [ WORD_W-1:0] new_word;
  reg               new_write;
  reg [PWORD_W-1:0] new_priv_word;
  reg               new_priv_write;
  reg               priv_insert;
  reg               set_full;

  always @* begin
    new_word       = word;
    new_write      = 1'b0;
    new_priv_word  = priv_word;
    new_priv_write = 1'b0;
    priv_insert    = 1'b0;
    set_full       = !free_found && priv_busy;
    refused        = read_valid_reg && read_code_reg == CODE_INSERT && (set_full || insert_blocked);
    if (read_valid_reg && read_code_reg == CODE_INSERT && !insert_blocked) begin
      if (free_found) begin
        new_word[free_way*ENTRY_W+:ENTRY_W] = {1'b1, read_tag_reg, read_data_reg};
        new_write = 1'b1;
      end else if (!priv_busy) begin
        new_priv_word[read_priv_slot*PTAG_W+:PTAG_W] = {1'b1, read_tag_reg[KEY_W-1:0]};
        new_priv_write = 1'b1;
        priv_insert    = 1'b1;
      end
    end
    if (read_valid_reg && read_code_reg == CODE_REMOVE) begin
      if (match_found) begin
        new_word[match_way*ENTRY_W+E_VALID] = 1'b0;
        new_write = 1'b1;
      end else if (priv_match) begin
        new_priv_word[read_priv_slot*PTAG_W+PTAG_W-1] = 1'b0;
        new_priv_write = 1'b1;
      end
    end
  end

  // RESULT STAGE
  always @(posedge clk) begin
    if (rst) begin
      m_valid             <= 1'b0;
      write_reg           <= 1'b0;
      history_reg         <= 1'b0;
      priv_write_reg      <= 1'b0;
      priv_history_reg    <= 1'b0;
      priv_data_write_reg <= 1'b0;
    end else begin
      m_valid             <= read_valid_reg;
      write_reg           <= new_write;
      history_reg         <= write_reg;
      priv_write_reg      <= new_priv_write;
      priv_history_reg    <= priv_write_reg;
      priv_data_write_reg <= priv_insert;
    end
    write_set_reg         <= read_set_reg;
    write_word_reg        <= new_word;
    history_set_reg       <= write_set_reg;
    history_word_reg      <= write_word_reg;
    priv_write_row_reg    <= read_priv_row;
    priv_write_word_reg   <= new_priv_word;
    priv_history_row_reg  <= priv_write_row_reg;
    priv_history_word_reg <= priv_write_word_reg;
    priv_data_conn_reg    <= read_conn;
    priv_data_reg         <= read_data_reg;
    m_hit                 <= (read_code_reg != CODE_PASS) && (match_found || priv_match);
    m_own                 <= !match_found && priv_match;
    m_full                <= set_full || insert_blocked;
    if (read_code_reg == CODE_PASS) begin
      m_data <= read_data_reg;
    end else if (match_found) begin
      m_data <= match_data;
    end else begin
      m_data <= priv_data;
    end
    m_context <= read_context_reg;
  end

  // STORAGE
  vtr_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (clear_valid || write_reg),
      .waddr(clear_valid ? clear_set : write_set_reg),
      .wdata(clear_valid ? {WORD_W{1'b0}} : write_word_reg),
      .re   (s_valid && !clear_valid),
      .raddr(request_set),
      .rdata(ram_rdata)
  );

  wire priv_clear;

  assign priv_clear = clear_valid && ({1'b0, clear_set} < PRIV_ROWS[SET_W:0]);

  vtr_ram_1r1w #(
      .DEPTH(PRIV_ROWS),
      .WIDTH(PWORD_W)
  ) u_priv_tag (
      .clk  (clk),
      .rst  (rst),
      .we   (priv_clear || priv_write_reg),
      .waddr(priv_clear ? clear_set[PRIV_ROW_W-1:0] : priv_write_row_reg),
      .wdata(priv_clear ? {PWORD_W{1'b0}} : priv_write_word_reg),
      .re   (s_valid && !clear_valid),
      .raddr(priv_row_of(s_conn)),
      .rdata(priv_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(DATA_W)
  ) u_priv_data (
      .clk  (clk),
      .rst  (rst),
      .we   (priv_insert),
      .waddr(read_conn),
      .wdata(read_data_reg),
      .re   (s_valid && !clear_valid),
      .raddr(s_conn),
      .rdata(priv_data_rdata)
  );

endmodule

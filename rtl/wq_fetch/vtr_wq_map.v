// Set-associative message map of the work-queue fetch.
`include "vtr_defs.vh"

module vtr_wq_map #(
    parameter CONN_W  = 12,
    parameter SETS    = 512,                            // power of two, 16 or more
    parameter WAYS    = 8,                              // 2 or more
    parameter PTR_W   = 12,
    parameter SET_W   = $clog2(SETS),                   // derived
    parameter WAY_W   = (WAYS > 1) ? $clog2(WAYS) : 1,  // derived
    parameter ENTRY_W = 28 + CONN_W + PTR_W             // derived
) (
    input wire clk,
    input wire rst,

    // Initialization sweep
    input wire             clear_valid,
    input wire [SET_W-1:0] clear_set,

    // One operation a cycle, answered in order two cycles later
    input  wire                  s_op_valid,
    output wire                  s_op_ready,
    input  wire [           1:0] s_op_code,
    input  wire [           1:0] s_op_kind,
    input  wire [    CONN_W-1:0] s_op_conn,
    input  wire [`VTR_GEN_W-1:0] s_op_gen,
    input  wire [          15:0] s_op_key,
    input  wire [     PTR_W-1:0] s_op_ptr,
    input  wire                  s_op_flag,   // stored by an insert

    // Retire decision, in the cycle after the operation is taken
    input  wire compare_hold,    // a retire keeps a flagged entry
    input  wire compare_cancel,  // a retire keeps any entry
    output wire compare_read,    // a retire removes a flagged entry
    output wire compare_held,    // a retire keeps a flagged entry for the hold

    output reg             m_done,
    output reg             m_hit,
    output reg             m_full,
    output reg             m_flag,
    output reg             m_removed,
    output reg [PTR_W-1:0] m_ptr
);

  localparam KIND_MSG = 2'd0;

  localparam OP_INSERT = 2'd1;
  localparam OP_REMOVE = 2'd2;
  localparam OP_RETIRE = 2'd3;

  localparam WORD_W = WAYS * ENTRY_W;
  localparam E_PTR = 0;
  localparam E_KEY = PTR_W;  // then generation, connection and kind
  localparam E_VALID = PTR_W + 26 + CONN_W;
  localparam E_FLAG = E_VALID + 1;
  localparam TAG_W = 26 + CONN_W;

  wire [WORD_W-1:0] ram_rdata;
  wire [ SET_W-1:0] op_set;
  wire [ TAG_W-1:0] op_tag;
  wire              accept;

  // SET INDEX
  // The connection index is bit-reversed into the set so that neighbouring
  // connections land in distant stripes, and the kind moves the key spaces
  // apart.
  function [SET_W-1:0] set_of;
    input [CONN_W-1:0] conn;
    input [1:0] kind;
    input [SET_W-1:0] key;
    integer i;
    reg [SET_W-1:0] spread;
    begin
      spread = {SET_W{1'b0}};
      for (i = 0; i < CONN_W; i = i + 1) begin
        spread[SET_W-1-(i%SET_W)] = spread[SET_W-1-(i%SET_W)] ^ conn[i];
      end
      set_of = key ^ spread ^ ({{(SET_W - 2) {1'b0}}, kind} << (SET_W - 4));
    end
  endfunction

  assign op_set = set_of(s_op_conn, s_op_kind, s_op_key[SET_W-1:0]);
  assign op_tag = {s_op_kind, s_op_conn, s_op_gen, s_op_key};
  assign s_op_ready = !clear_valid;
  assign accept = s_op_valid && s_op_ready;

  // PIPELINE REGISTERS
  reg              compare_valid_reg;
  reg [       1:0] code_reg;
  reg [ TAG_W-1:0] tag_reg;
  reg [ PTR_W-1:0] ptr_reg;
  reg              flag_reg;
  reg [ SET_W-1:0] set_reg;
  reg              write_reg;
  reg [ SET_W-1:0] write_set_reg;
  reg [WORD_W-1:0] write_word_reg;
  reg              written_reg;
  reg [ SET_W-1:0] written_set_reg;
  reg [WORD_W-1:0] written_word_reg;

  // FORWARDING
  // The set read for the operation in compare can still be written by the
  // two operations ahead of it: the one writing now, and the one that wrote
  // in the cycle of the read, which the RAM answers with the old word.
  reg [WORD_W-1:0] word;

  always @* begin
    if (write_reg && write_set_reg == set_reg) begin
      word = write_word_reg;
    end else if (written_reg && written_set_reg == set_reg) begin
      word = written_word_reg;
    end else begin
      word = ram_rdata;
    end
  end

  // WAY MATCH
  reg                 match_found;
  reg     [WAY_W-1:0] match_way;
  reg                 free_found;
  reg                 free_spare;  // a second way is free
  reg     [WAY_W-1:0] free_way;
  reg     [PTR_W-1:0] match_ptr;
  reg                 match_flag;
  integer             w;

  always @* begin
    match_found = 1'b0;
    match_way   = {WAY_W{1'b0}};
    match_ptr   = {PTR_W{1'b0}};
    match_flag  = 1'b0;
    free_found  = 1'b0;
    free_spare  = 1'b0;
    free_way    = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (word[w*ENTRY_W+E_VALID] && word[w*ENTRY_W+E_KEY+:TAG_W] == tag_reg) begin
        match_found = 1'b1;
        match_way   = w[WAY_W-1:0];
        match_ptr   = word[w*ENTRY_W+E_PTR+:PTR_W];
        match_flag  = word[w*ENTRY_W+E_FLAG];
      end
      if (!word[w*ENTRY_W+E_VALID]) begin
        free_spare = free_found;
        free_found = 1'b1;
        free_way   = w[WAY_W-1:0];
      end
    end
  end

  // ROOM
  // Every set keeps its last free way for a bound message, so a fetched
  // descriptor needs two. A full set then always holds a message that leaves
  // when it is acknowledged, and takes of two connections can never wait on
  // each other's fetched descriptors.
  wire room;
  assign room = (tag_reg[TAG_W-1-:2] == KIND_MSG) ? free_found : free_spare;

  // DECISION
  wire retire_match;
  wire insert;
  wire remove;

  assign retire_match = compare_valid_reg && (code_reg == OP_RETIRE) && match_found &&
      !compare_cancel;
  assign compare_read = retire_match && match_flag && !compare_hold;
  assign compare_held = retire_match && match_flag && compare_hold;
  assign insert = compare_valid_reg && (code_reg == OP_INSERT) && room && !match_found;
  assign remove = (compare_valid_reg && (code_reg == OP_REMOVE) && match_found) ||
      (retire_match && !compare_held);

  reg [WORD_W-1:0] word_next;

  always @* begin
    word_next = word;
    if (insert) begin
      word_next[free_way*ENTRY_W+:ENTRY_W] = {flag_reg, 1'b1, tag_reg, ptr_reg};
    end
    if (remove) begin
      word_next[match_way*ENTRY_W+E_VALID] = 1'b0;
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      compare_valid_reg <= 1'b0;
      write_reg         <= 1'b0;
      written_reg       <= 1'b0;
      m_done            <= 1'b0;
    end else begin
      compare_valid_reg <= accept;
      write_reg         <= insert || remove;
      written_reg       <= write_reg;
      m_done            <= compare_valid_reg;
    end

    code_reg         <= s_op_code;
    tag_reg          <= op_tag;
    ptr_reg          <= s_op_ptr;
    flag_reg         <= s_op_flag;
    set_reg          <= op_set;
    write_set_reg    <= set_reg;
    write_word_reg   <= word_next;
    written_set_reg  <= write_set_reg;
    written_word_reg <= write_word_reg;
    m_hit            <= match_found;
    m_full           <= !room;
    m_ptr            <= match_ptr;
    m_flag           <= match_flag;
    m_removed        <= remove;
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
      .re   (accept),
      .raddr(op_set),
      .rdata(ram_rdata)
  );

endmodule

// Receive descriptor cache, set-associative on connection and receive sequence.
`include "vtr_defs.vh"

module vtr_wq_rcache #(
    parameter CONN_W = 12,
    parameter SETS   = 256,                            // power of two
    parameter WAYS   = 4,
    parameter SET_W  = $clog2(SETS),                   // derived
    parameter WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,  // derived
    parameter DATA_W = 192                             // derived: wr_id, addr, key, length
) (
    input wire clk,
    input wire rst,

    // Initialization sweep
    input wire             clear_valid,
    input wire [SET_W-1:0] clear_set,

    // Lookup from admission
    input  wire                      s_look_valid,
    output wire                      s_look_ready,
    input  wire [        CONN_W-1:0] s_look_conn,
    input  wire [    `VTR_GEN_W-1:0] s_look_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_look_seq,
    output reg                       m_look_valid,
    input  wire                      m_look_ready,
    output reg                       m_look_hit,
    output reg  [        DATA_W-1:0] m_look_data,

    // Insert (op 0) or remove (op 1) from the engine
    input  wire                      s_op_valid,
    output wire                      s_op_ready,
    input  wire                      s_op_remove,
    input  wire [        CONN_W-1:0] s_op_conn,
    input  wire [    `VTR_GEN_W-1:0] s_op_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_op_seq,
    input  wire [        DATA_W-1:0] s_op_data,
    output reg                       m_done,
    output reg                       m_hit,
    output reg                       m_full,
    output reg  [        DATA_W-1:0] m_data
);

  localparam S_IDLE = 2'd0;
  localparam S_READ = 2'd1;
  localparam S_WRITE = 2'd2;

  localparam TAG_W = CONN_W + 24;
  localparam ENTRY_W = 1 + TAG_W + DATA_W;
  localparam WORD_W = WAYS * ENTRY_W;
  localparam E_TAG = DATA_W;
  localparam E_VALID = DATA_W + TAG_W;

  reg  [       1:0] state_reg;
  reg               lookup_reg;  // operation in progress is a lookup
  reg               remove_reg;
  reg               last_lookup_reg;  // fairness between the two clients
  reg  [ TAG_W-1:0] tag_reg;
  reg  [DATA_W-1:0] data_reg;
  reg  [ SET_W-1:0] set_reg;
  reg  [WORD_W-1:0] word_reg;
  reg               write_reg;

  wire [WORD_W-1:0] ram_rdata;
  wire              pick_lookup;
  wire              start;
  wire [CONN_W-1:0] pick_conn;
  wire [ SET_W-1:0] pick_seq;
  wire [ SET_W-1:0] pick_set;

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

  // CLIENT PICK
  // The two clients take turns when both wait, so a lookup waits for at most
  // one engine operation.
  assign pick_lookup = s_look_valid && (!s_op_valid || !last_lookup_reg);
  assign start = (state_reg == S_IDLE) && !clear_valid && !m_look_valid &&
      (s_look_valid || s_op_valid);
  assign s_look_ready = start && pick_lookup;
  assign s_op_ready = start && !pick_lookup;
  assign pick_conn = pick_lookup ? s_look_conn : s_op_conn;
  assign pick_seq = pick_lookup ? s_look_seq[SET_W-1:0] : s_op_seq[SET_W-1:0];
  assign pick_set = set_of(pick_conn, pick_seq);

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
      if (ram_rdata[w*ENTRY_W+E_VALID] && ram_rdata[w*ENTRY_W+E_TAG+:TAG_W] == tag_reg) begin
        match_found = 1'b1;
        match_way   = w[WAY_W-1:0];
        match_data  = ram_rdata[w*ENTRY_W+:DATA_W];
      end
      if (!ram_rdata[w*ENTRY_W+E_VALID]) begin
        free_found = 1'b1;
        free_way   = w[WAY_W-1:0];
      end
    end
  end

  // CONTROL
  always @(posedge clk) begin
    m_done    <= 1'b0;
    write_reg <= 1'b0;
    if (rst) begin
      state_reg       <= S_IDLE;
      m_look_valid    <= 1'b0;
      last_lookup_reg <= 1'b0;
    end else begin
      if (m_look_valid && m_look_ready) begin
        m_look_valid <= 1'b0;
      end
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg       <= S_READ;
            last_lookup_reg <= pick_lookup;
          end
        end
        S_READ: begin
          state_reg <= S_WRITE;
          if (lookup_reg) begin
            m_look_valid <= 1'b1;
          end else begin
            m_done <= 1'b1;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end

    if (state_reg == S_IDLE) begin
      lookup_reg <= pick_lookup;
      remove_reg <= s_op_remove;
      tag_reg    <= pick_lookup ? {s_look_conn, s_look_gen, s_look_seq} :
          {s_op_conn, s_op_gen, s_op_seq};
      data_reg <= s_op_data;
      set_reg <= pick_set;
    end

    if (state_reg == S_READ) begin
      word_reg <= ram_rdata;
      if (lookup_reg) begin
        m_look_hit  <= match_found;
        m_look_data <= match_data;
      end else begin
        m_hit  <= match_found;
        m_full <= !free_found;
        m_data <= match_data;
      end
      if (!lookup_reg && !remove_reg && free_found) begin
        word_reg[free_way*ENTRY_W+:ENTRY_W] <= {1'b1, tag_reg, data_reg};
        write_reg <= 1'b1;
      end
      if (!lookup_reg && remove_reg && match_found) begin
        word_reg[match_way*ENTRY_W+E_VALID] <= 1'b0;
        write_reg <= 1'b1;
      end
    end
  end

  // STORAGE
  wire             ram_en;
  wire             ram_we;
  wire [SET_W-1:0] ram_addr;

  assign ram_we   = clear_valid || write_reg;
  assign ram_en   = ram_we || start;
  assign ram_addr = clear_valid ? clear_set : write_reg ? set_reg : pick_set;

  vtr_ram_1p #(
      .DEPTH(SETS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(clear_valid ? {WORD_W{1'b0}} : word_reg),
      .rdata(ram_rdata)
  );

endmodule

// Ring of RNR waits in deadline order, cleared by connection in place.
module vtr_ack_rnr #(
    parameter CONN_W = 12,
    parameter GEN_W  = 8,
    parameter TICK_W = 21,
    parameter DEPTH  = 16,            // power of two
    parameter AW     = $clog2(DEPTH)  // derived
) (
    input wire clk,
    input wire rst,

    input wire              s_push,
    input wire [CONN_W-1:0] s_conn,
    input wire [ GEN_W-1:0] s_gen,
    input wire [TICK_W-1:0] s_deadline,

    // the oldest wait, taken by pop
    output wire              m_valid,
    input  wire              m_pop,
    output wire [CONN_W-1:0] m_conn,
    output wire [ GEN_W-1:0] m_gen,
    output wire [TICK_W-1:0] m_deadline,

    input  wire              kill,
    input  wire [CONN_W-1:0] kill_conn,
    output reg  [      AW:0] used_reg    // slots from head to tail, cleared ones included
);

  reg  [CONN_W-1:0] conn_reg    [0:DEPTH-1];
  reg  [ GEN_W-1:0] gen_reg     [0:DEPTH-1];
  reg  [TICK_W-1:0] deadline_reg[0:DEPTH-1];
  reg  [ DEPTH-1:0] valid_reg;
  reg  [    AW-1:0] head_reg;
  reg  [    AW-1:0] tail_reg;
  wire [ DEPTH-1:0] clear;
  wire              occupied;
  wire              skip;

  // A cleared slot at the head is passed over, one a cycle.
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_clear
      assign clear[slot] = kill && conn_reg[slot] == kill_conn;
    end
  endgenerate

  assign occupied = used_reg != {(AW + 1) {1'b0}};
  assign m_valid = occupied && valid_reg[head_reg];
  assign skip = occupied && !valid_reg[head_reg];
  assign m_conn = conn_reg[head_reg];
  assign m_gen = gen_reg[head_reg];
  assign m_deadline = deadline_reg[head_reg];

  always @(posedge clk) begin
    if (s_push) begin
      conn_reg[tail_reg]     <= s_conn;
      gen_reg[tail_reg]      <= s_gen;
      deadline_reg[tail_reg] <= s_deadline;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {DEPTH{1'b0}};
      head_reg  <= {AW{1'b0}};
      tail_reg  <= {AW{1'b0}};
      used_reg  <= {(AW + 1) {1'b0}};
    end else begin
      valid_reg <= valid_reg & ~clear;
      if (m_pop) begin
        valid_reg[head_reg] <= 1'b0;
      end
      if (s_push) begin
        valid_reg[tail_reg] <= 1'b1;
        tail_reg <= tail_reg + 1'b1;
      end
      if (m_pop || skip) begin
        head_reg <= head_reg + 1'b1;
      end
      used_reg <= used_reg + {{AW{1'b0}}, s_push} - {{AW{1'b0}}, m_pop || skip};
    end
  end

endmodule

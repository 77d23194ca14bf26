// Pending table of message ends and read requests placed above the placed PSN.
`include "vtr_defs.vh"

module vtr_ack_pend #(
    parameter CONN_W = 12,
    parameter DEPTH  = 32,
    parameter AW     = (DEPTH > 1) ? $clog2(DEPTH) : 1,  // derived
    parameter CW     = $clog2(DEPTH + 1)                 // derived
) (
    input wire clk,
    input wire rst,

    input wire                  insert,
    input wire [    CONN_W-1:0] insert_conn,
    input wire [`VTR_GEN_W-1:0] insert_gen,
    input wire [`VTR_PSN_W-1:0] insert_psn,
    input wire [          31:0] insert_data,

    // lookup by connection, generation and PSN, and removal of the entry found
    input  wire [    CONN_W-1:0] look_conn,
    input  wire [`VTR_GEN_W-1:0] look_gen,
    input  wire [`VTR_PSN_W-1:0] look_psn,
    output reg                   hit,
    output wire [          31:0] hit_data,
    input  wire                  remove,

    input wire              kill,
    input wire [CONN_W-1:0] kill_conn,

    output reg  [CW-1:0] used,
    output wire          full
);

  reg     [     DEPTH-1:0] valid_reg;
  reg     [    CONN_W-1:0] conn_reg   [0:DEPTH-1];
  reg     [`VTR_GEN_W-1:0] gen_reg    [0:DEPTH-1];
  reg     [`VTR_PSN_W-1:0] psn_reg    [0:DEPTH-1];
  reg     [          31:0] data_reg   [0:DEPTH-1];
  reg     [        AW-1:0] free_index;
  reg     [        AW-1:0] hit_index;
  wire    [     DEPTH-1:0] clear;
  integer                  entry;

  assign full = &valid_reg;
  assign hit_data = data_reg[hit_index];

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_clear
      assign clear[slot] = kill && conn_reg[slot] == kill_conn;
    end
  endgenerate

  always @* begin
    used = {CW{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      used = used + {{(CW - 1) {1'b0}}, valid_reg[entry]};
    end
  end

  always @* begin
    free_index = {AW{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (!valid_reg[entry]) begin
        free_index = entry[AW-1:0];
      end
    end
  end

  always @* begin
    hit = 1'b0;
    hit_index = {AW{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (valid_reg[entry] && conn_reg[entry] == look_conn && gen_reg[entry] == look_gen &&
          psn_reg[entry] == look_psn) begin
        hit = 1'b1;
        hit_index = entry[AW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      conn_reg[free_index] <= insert_conn;
      gen_reg[free_index]  <= insert_gen;
      psn_reg[free_index]  <= insert_psn;
      data_reg[free_index] <= insert_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= valid_reg & ~clear;
      if (remove) begin
        valid_reg[hit_index] <= 1'b0;
      end
      if (insert) begin
        valid_reg[free_index] <= 1'b1;
      end
    end
  end

endmodule

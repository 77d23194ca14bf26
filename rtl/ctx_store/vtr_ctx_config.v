// Configuration snapshot pipeline of the context store.
`include "vtr_defs.vh"

module vtr_ctx_config #(
    parameter CONN_COUNT   = `VTR_CONN_MAX,
    parameter CLIENT_COUNT = 5,
    parameter CONN_W       = $clog2(CONN_COUNT),
    parameter CLIENT_W     = (CLIENT_COUNT > 1) ? $clog2(CLIENT_COUNT) : 1  // derived
) (
    input wire clk,
    input wire rst,

    // Initialization sweep
    input wire              init_done,
    input wire [CONN_W-1:0] init_index,

    // Snapshot requests, one candidate per client
    input  wire [           CLIENT_COUNT-1:0] s_read_request,
    input  wire [    CLIENT_COUNT*CONN_W-1:0] s_read_conn,
    input  wire [CLIENT_COUNT*`VTR_GEN_W-1:0] s_read_gen,
    output wire [           CLIENT_COUNT-1:0] read_grant,

    // Configuration writes from the record pipeline
    input wire                  write_pending,  // a write is in the record pipeline's stage L
    input wire                  write_valid,
    input wire [    CONN_W-1:0] write_conn,
    input wire [`VTR_CFG_W-1:0] write_data,

    // Answers, one stage after the RAM read
    output wire [CLIENT_COUNT-1:0] m_push,
    output wire [  `VTR_CFG_W-1:0] m_data,
    output wire                    m_mismatch
);

  localparam GEN_W = `VTR_GEN_W;
  localparam DATA_W = `VTR_CFG_W;

  integer c;

  // ==========================================================================
  // STAGE A: ARBITRATION
  // ==========================================================================

  // A write reaches the RAM in the cycle after it leaves stage L, and takes
  // its only port. Nothing is granted while the write is in stage L, so no
  // snapshot reads in that cycle.
  wire [CLIENT_COUNT-1:0] arb_request;
  wire [    CLIENT_W-1:0] grant_index;
  wire                    grant_valid;

  assign arb_request = write_pending ? {CLIENT_COUNT{1'b0}} : s_read_request;

  vtr_rr_arb #(
      .N(CLIENT_COUNT)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (arb_request),
      .accept     (grant_valid),
      .lock       (1'b0),
      .grant      (read_grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  reg [CONN_W-1:0] a_conn;
  reg [ GEN_W-1:0] a_gen;

  always @* begin
    a_conn = {CONN_W{1'b0}};
    a_gen  = {GEN_W{1'b0}};
    for (c = 0; c < CLIENT_COUNT; c = c + 1) begin
      if (read_grant[c]) begin
        a_conn = a_conn | s_read_conn[c*CONN_W+:CONN_W];
        a_gen  = a_gen | s_read_gen[c*GEN_W+:GEN_W];
      end
    end
  end

  // ==========================================================================
  // STAGE L: RAM ACCESS
  // ==========================================================================

  reg                l_valid_reg;
  reg [CLIENT_W-1:0] l_client_reg;
  reg [  CONN_W-1:0] l_conn_reg;
  reg [   GEN_W-1:0] l_gen_reg;

  always @(posedge clk) begin
    if (rst) begin
      l_valid_reg <= 1'b0;
    end else begin
      l_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      l_client_reg <= grant_index;
      l_conn_reg   <= a_conn;
      l_gen_reg    <= a_gen;
    end
  end

  wire              ram_enable;
  wire              ram_write;
  wire [CONN_W-1:0] ram_addr;
  wire [DATA_W-1:0] ram_wdata;
  wire [DATA_W-1:0] ram_rdata;

  assign ram_enable = !init_done || write_valid || l_valid_reg;
  assign ram_write  = !init_done || write_valid;
  assign ram_addr   = !init_done ? init_index : (write_valid ? write_conn : l_conn_reg);
  assign ram_wdata  = init_done ? write_data : {DATA_W{1'b0}};

  vtr_ram_1p #(
      .DEPTH(CONN_COUNT),
      .WIDTH(DATA_W)
  ) u_cfg_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // STAGE R: ANSWER
  // ==========================================================================

  reg                r_valid_reg;
  reg [CLIENT_W-1:0] r_client_reg;
  reg [   GEN_W-1:0] r_gen_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= l_valid_reg;
    end
  end

  always @(posedge clk) begin
    r_client_reg <= l_client_reg;
    r_gen_reg    <= l_gen_reg;
  end

  genvar client;
  generate
    for (client = 0; client < CLIENT_COUNT; client = client + 1) begin : g_push
      localparam [CLIENT_W-1:0] INDEX = client;
      assign m_push[client] = r_valid_reg && (r_client_reg == INDEX);
    end
  endgenerate

  assign m_data     = ram_rdata;
  assign m_mismatch = ram_rdata[`VTR_CFG_GEN] != r_gen_reg;

endmodule

// Reference counts of the CQs named by live connections.
`include "vtr_defs.vh"

module vtr_csr_refs #(
    parameter REF_W = 14  // a connection may name one CQ twice
) (
    input wire clk,
    input wire rst,

    output wire sweep_done,

    // Create counts both CQs up and destroy counts them down, in four phases:
    // read the send CQ, write it, read the receive CQ, write it.
    input wire                 count_up,
    input wire                 count_down,
    input wire [          2:0] phase,
    input wire [`VTR_CQ_W-1:0] new_send_cq,
    input wire [`VTR_CQ_W-1:0] new_recv_cq,
    input wire [`VTR_CQ_W-1:0] old_send_cq,
    input wire [`VTR_CQ_W-1:0] old_recv_cq,

    // CQ destroy reads one count, answered in the next cycle
    input  wire                 probe,
    input  wire [`VTR_CQ_W-1:0] probe_cq,
    output wire [    REF_W-1:0] count
);

  localparam CQS = `VTR_CQ_COUNT;

  reg                  sweep_done_reg;
  reg  [`VTR_CQ_W-1:0] sweep_addr_reg;

  reg                  ref_en;
  reg                  ref_we;
  reg  [`VTR_CQ_W-1:0] ref_addr;
  reg  [    REF_W-1:0] ref_wdata;

  wire [`VTR_CQ_W-1:0] send_cq = count_down ? old_send_cq : new_send_cq;
  wire [`VTR_CQ_W-1:0] recv_cq = count_down ? old_recv_cq : new_recv_cq;
  wire [    REF_W-1:0] updated = count_down ? (count - 1'b1) : (count + 1'b1);

  assign sweep_done = sweep_done_reg;

  // RAM PORT
  always @(*) begin
    ref_en    = 1'b0;
    ref_we    = 1'b0;
    ref_addr  = probe_cq;
    ref_wdata = updated;
    if (!sweep_done_reg) begin
      ref_en    = 1'b1;
      ref_we    = 1'b1;
      ref_addr  = sweep_addr_reg;
      ref_wdata = {REF_W{1'b0}};
    end else if (count_up || count_down) begin
      ref_en   = (phase < 3'd4);
      ref_we   = phase[0];
      ref_addr = phase[1] ? recv_cq : send_cq;
    end else if (probe) begin
      ref_en = 1'b1;
    end
  end

  vtr_ram_1p #(
      .DEPTH(CQS),
      .WIDTH(REF_W)
  ) u_ref_ram (
      .clk  (clk),
      .en   (ref_en),
      .we   (ref_we),
      .addr (ref_addr),
      .wdata(ref_wdata),
      .rdata(count)
  );

  // INITIALIZATION SWEEP
  always @(posedge clk) begin
    if (rst) begin
      sweep_done_reg <= 1'b0;
      sweep_addr_reg <= {`VTR_CQ_W{1'b0}};
    end else if (!sweep_done_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (sweep_addr_reg == {`VTR_CQ_W{1'b1}}) begin
        sweep_done_reg <= 1'b1;
      end
    end
  end

endmodule

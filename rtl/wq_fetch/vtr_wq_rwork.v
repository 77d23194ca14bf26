// Responder read work of the work-queue fetch: slot allocation, free list and read store.
`include "vtr_defs.vh"

module vtr_wq_rwork #(
    parameter READ_SLOTS   = 1024,                   // power of two, at most 1,024
    parameter READ_W       = $clog2(READ_SLOTS),     // derived
    parameter READ_COUNT_W = $clog2(READ_SLOTS + 1)  // derived
) (
    input  wire clk,
    input  wire rst,
    output wire filled,    // every slot is on the free list
    input  wire init_done,

    // Slot requests from admission
    input  wire                     s_rslot_valid,
    output wire                     s_rslot_ready,
    input  wire                     s_rslot_expected,
    input  wire [`VTR_MSG_ID_W-1:0] s_rslot_msg_id,
    input  wire [   `VTR_KEY_W-1:0] s_rslot_key,
    input  wire [  `VTR_ADDR_W-1:0] s_rslot_vaddr,
    input  wire [   `VTR_LEN_W-1:0] s_rslot_len,
    input  wire [   `VTR_KEY_W-1:0] s_rslot_sink_key,
    input  wire [  `VTR_ADDR_W-1:0] s_rslot_sink_vaddr,
    output reg                      m_rslot_valid,
    input  wire                     m_rslot_ready,
    output reg                      m_rslot_granted,
    output reg  [              9:0] m_rslot_slot,

    // Take pipeline read and freed slots
    input  wire                    read_re,
    input  wire [      READ_W-1:0] read_raddr,
    output wire [`VTR_RWORK_W-1:0] read_rdata,
    input  wire                    free_push,
    input  wire [      READ_W-1:0] free_slot,

    // Free list state, for the bound checker
    output wire                    free_ready,
    output wire                    free_valid,
    output wire                    free_pop,
    output wire [READ_COUNT_W-1:0] free_count
);

  // FREE LIST
  // The list is filled by its own counter, because a FIFO may hold off its
  // first pushes after reset.
  reg  [READ_COUNT_W-1:0] fill_reg;
  wire                    filling;
  wire [      READ_W-1:0] free_head;

  assign filling = (fill_reg != READ_SLOTS[READ_COUNT_W-1:0]);
  assign filled  = !filling;

  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= {READ_COUNT_W{1'b0}};
    end else if (filling && free_ready) begin
      fill_reg <= fill_reg + 1'b1;
    end
  end

  vtr_fifo #(
      .WIDTH  (READ_W),
      .DEPTH  (READ_SLOTS),
      .STORAGE("RAM")
  ) u_free (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (filling || free_push),
      .s_ready    (free_ready),
      .s_data     (filling ? fill_reg[READ_W-1:0] : free_slot),
      .m_valid    (free_valid),
      .m_ready    (free_pop),
      .m_data     (free_head),
      .count      (free_count),
      .almost_full()
  );

  // ALLOCATION
  // One slot is held back for a request at the expected PSN, which is served
  // in order at once, so the pool always drains.
  reg                     slot_write;
  reg  [      READ_W-1:0] slot_waddr_reg;
  reg  [`VTR_RWORK_W-1:0] slot_wdata_reg;
  wire                    accept;
  wire                    grant;

  assign grant = free_valid && ((free_count > 1) || (free_count == 1 && s_rslot_expected));
  assign accept = s_rslot_valid && !m_rslot_valid && init_done;
  assign s_rslot_ready = accept;
  assign free_pop = accept && grant;

  always @(posedge clk) begin
    slot_write <= 1'b0;
    if (rst) begin
      m_rslot_valid <= 1'b0;
    end else begin
      if (m_rslot_valid && m_rslot_ready) begin
        m_rslot_valid <= 1'b0;
      end
      if (accept) begin
        m_rslot_valid   <= 1'b1;
        m_rslot_granted <= grant;
        m_rslot_slot    <= {{(10 - READ_W) {1'b0}}, free_head};
        slot_write      <= grant;
      end
    end
    slot_waddr_reg <= free_head;
    slot_wdata_reg <= {
      s_rslot_sink_vaddr,
      s_rslot_sink_key,
      s_rslot_len,
      s_rslot_vaddr,
      s_rslot_key,
      s_rslot_msg_id[15:0]
    };
  end

  // READ STORE
  vtr_ram_1r1w #(
      .DEPTH(READ_SLOTS),
      .WIDTH(`VTR_RWORK_W)
  ) u_store (
      .clk  (clk),
      .rst  (rst),
      .we   (slot_write),
      .waddr(slot_waddr_reg),
      .wdata(slot_wdata_reg),
      .re   (read_re),
      .raddr(read_raddr),
      .rdata(read_rdata)
  );

endmodule

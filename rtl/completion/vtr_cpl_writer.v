// CQE and interrupt message writes for the completion unit.
`include "vtr_defs.vh"

module vtr_cpl_writer #(
    parameter CQ_W         = `VTR_CQ_W,
    parameter VECTOR_COUNT = `VTR_VECTOR_COUNT,
    parameter VECTOR_W     = $clog2(VECTOR_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    // CQES FROM THE PIPELINE
    input  wire                  s_cqe_valid,
    input  wire [      CQ_W-1:0] s_cqe_cq,
    input  wire [          57:0] s_cqe_base,      // ring base bits 63:6
    input  wire [          14:0] s_cqe_slot,
    input  wire [`VTR_CQE_W-1:0] s_cqe_data,
    output wire                  cqe_almost_full,

    // MESSAGES FROM THE PIPELINE
    input  wire                s_msix_valid,
    input  wire [VECTOR_W-1:0] s_msix_vector,
    input  wire [        15:0] s_msix_after,     // CQE count whose B responses come first
    output wire                msix_almost_full,

    // VECTOR TABLE WRITES
    input wire                vector_write,
    input wire [VECTOR_W-1:0] vector_index,
    input wire                vector_mask,
    input wire [        63:0] vector_address,
    input wire [        31:0] vector_data,

    // CQE WRITE ERRORS
    output wire            host_error_valid,
    input  wire            host_error_ready,
    output wire [CQ_W-1:0] host_error_cq,
    output wire            stat_msix_error,

    // CQE WRITES
    output wire         m_cqe_aw_valid,
    input  wire         m_cqe_aw_ready,
    output wire [ 63:0] m_cqe_aw_addr,
    output wire [  7:0] m_cqe_aw_len,
    output wire         m_cqe_w_valid,
    input  wire         m_cqe_w_ready,
    output wire [511:0] m_cqe_w_data,
    output wire [ 63:0] m_cqe_w_strb,
    output wire         m_cqe_w_last,
    input  wire         s_cqe_b_valid,
    output wire         s_cqe_b_ready,
    input  wire         s_cqe_b_error,

    // INTERRUPT MESSAGE WRITES
    output wire         m_msix_aw_valid,
    input  wire         m_msix_aw_ready,
    output wire [ 63:0] m_msix_aw_addr,
    output wire [  7:0] m_msix_aw_len,
    output wire         m_msix_w_valid,
    input  wire         m_msix_w_ready,
    output wire [511:0] m_msix_w_data,
    output wire [ 63:0] m_msix_w_strb,
    output wire         m_msix_w_last,
    input  wire         s_msix_b_valid,
    output wire         s_msix_b_ready,
    input  wire         s_msix_b_error
);

  localparam CQE_DEPTH = 4;
  localparam MSIX_DEPTH = 8;
  localparam INFLIGHT_DEPTH = 64;  // CQE writes awaiting B, one every six cycles at 1 us
  localparam CQE_REQ_W = CQ_W + 59 + `VTR_CQE_W;
  localparam MSIX_REQ_W = VECTOR_W + 16;
  localparam VECTOR_W_BITS = 62 + 32;

  // CQE QUEUE
  // The slot address is added before the queue, so the pop only selects the
  // head and loads it.
  wire                 cqe_ready;
  wire                 cqe_valid;
  wire [CQE_REQ_W-1:0] cqe_head;
  wire                 cqe_pop;
  wire [         63:5] cqe_slot_addr;

  assign cqe_slot_addr = {s_cqe_base, 1'b0} + {44'd0, s_cqe_slot};

  vtr_fifo #(
      .WIDTH      (CQE_REQ_W),
      .DEPTH      (CQE_DEPTH),
      .ALMOST_FULL(CQE_DEPTH - 1),
      .STORAGE    ("FLOP")
  ) cqe_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_cqe_valid && cqe_ready),
      .s_ready    (cqe_ready),
      .s_data     ({s_cqe_cq, cqe_slot_addr, s_cqe_data}),
      .m_valid    (cqe_valid),
      .m_ready    (cqe_pop),
      .m_data     (cqe_head),
      .count      (),
      .almost_full(cqe_almost_full)
  );

  // CQE WRITE STAGE
  // AW and W of one CQE go out side by side. A CQE is taken only when the
  // in-flight list has room for it.
  wire                  inflight_ready;
  wire                  inflight_valid;
  wire [      CQ_W-1:0] inflight_cq;
  reg                   cqe_aw_pending_reg;
  reg                   cqe_w_pending_reg;
  reg  [          63:5] cqe_addr_reg;
  reg  [`VTR_CQE_W-1:0] cqe_data_reg;
  reg  [      CQ_W-1:0] cqe_cq_reg;
  wire [          63:5] cqe_addr;
  wire                  cqe_aw_take;
  wire                  cqe_w_take;
  wire                  cqe_stage_free;

  assign cqe_addr = cqe_head[`VTR_CQE_W+:59];
  assign cqe_aw_take = cqe_aw_pending_reg && m_cqe_aw_ready;
  assign cqe_w_take = cqe_w_pending_reg && m_cqe_w_ready;
  assign cqe_stage_free = (!cqe_aw_pending_reg || cqe_aw_take) &&
      (!cqe_w_pending_reg || cqe_w_take);
  assign cqe_pop = cqe_valid && cqe_stage_free && inflight_ready && !cqe_aw_pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      cqe_aw_pending_reg <= 1'b0;
      cqe_w_pending_reg  <= 1'b0;
    end else begin
      if (cqe_pop) begin
        cqe_aw_pending_reg <= 1'b1;
        cqe_w_pending_reg  <= 1'b1;
      end else begin
        if (cqe_aw_take) begin
          cqe_aw_pending_reg <= 1'b0;
        end
        if (cqe_w_take) begin
          cqe_w_pending_reg <= 1'b0;
        end
      end
    end
    if (cqe_pop) begin
      cqe_addr_reg <= cqe_addr;
      cqe_data_reg <= cqe_head[`VTR_CQE_W-1:0];
      cqe_cq_reg   <= cqe_head[CQE_REQ_W-1-:CQ_W];
    end
  end

  assign m_cqe_aw_valid = cqe_aw_pending_reg;
  assign m_cqe_aw_addr  = {cqe_addr_reg[63:6], 6'd0};
  assign m_cqe_aw_len   = 8'd0;
  assign m_cqe_w_valid  = cqe_w_pending_reg;
  assign m_cqe_w_data   = {cqe_data_reg, cqe_data_reg};
  assign m_cqe_w_strb   = cqe_addr_reg[5] ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};
  assign m_cqe_w_last   = 1'b1;

  // CQE B RESPONSES
  // Responses return in AW order on the one CQE ID, so the list gives the CQ
  // of each.
  reg  [15:0] cqe_done_reg;
  wire        cqe_b_take;

  vtr_fifo #(
      .WIDTH  (CQ_W),
      .DEPTH  (INFLIGHT_DEPTH),
      .STORAGE("FLOP")
  ) inflight_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (cqe_aw_take),
      .s_ready    (inflight_ready),
      .s_data     (cqe_cq_reg),
      .m_valid    (inflight_valid),
      .m_ready    (cqe_b_take),
      .m_data     (inflight_cq),
      .count      (),
      .almost_full()
  );

  assign s_cqe_b_ready = host_error_ready;
  assign cqe_b_take = s_cqe_b_valid && host_error_ready;
  assign host_error_valid = cqe_b_take && s_cqe_b_error && inflight_valid;
  assign host_error_cq = inflight_cq;

  always @(posedge clk) begin
    if (rst) begin
      cqe_done_reg <= 16'd0;
    end else if (cqe_b_take) begin
      cqe_done_reg <= cqe_done_reg + 1'b1;
    end
  end

  // MESSAGE QUEUE
  reg  [VECTOR_COUNT-1:0] mask_reg;
  reg                     unmask_send;
  wire                    msix_raise_masked;
  wire                    msix_push;
  wire [    VECTOR_W-1:0] msix_push_vector;
  wire                    msix_ready;
  wire                    msix_valid;
  wire [  MSIX_REQ_W-1:0] msix_head;
  wire                    msix_pop;
  wire [            15:0] msix_wait;
  wire                    msix_due;
  wire [    VECTOR_W-1:0] msix_vector;

  vtr_fifo #(
      .WIDTH      (MSIX_REQ_W),
      .DEPTH      (MSIX_DEPTH),
      .ALMOST_FULL(MSIX_DEPTH - 1),
      .STORAGE    ("FLOP")
  ) msix_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (msix_push && msix_ready),
      .s_ready    (msix_ready),
      .s_data     ({msix_push_vector, s_msix_after}),
      .m_valid    (msix_valid),
      .m_ready    (msix_pop),
      .m_data     (msix_head),
      .count      (),
      .almost_full(msix_almost_full)
  );

  assign msix_raise_masked = s_msix_valid && mask_reg[s_msix_vector];
  assign msix_push = (s_msix_valid && !msix_raise_masked) || unmask_send;
  assign msix_push_vector = unmask_send ? vector_index : s_msix_vector;
  assign msix_vector = msix_head[MSIX_REQ_W-1-:VECTOR_W];
  assign msix_wait = msix_head[15:0] - cqe_done_reg;
  assign msix_due = msix_valid && ((msix_wait == 16'd0) || msix_wait[15]);

  // VECTOR TABLE
  // Address and data sit in a RAM, mask and pending bits in flops. A message
  // raised on a masked vector only sets its pending bit. The mask is looked at
  // when the message is raised, and a message already queued is sent even if
  // its vector is masked while it waits.
  reg  [ VECTOR_COUNT-1:0] pending_reg;
  reg  [ VECTOR_COUNT-1:0] pending_next;
  reg  [ VECTOR_COUNT-1:0] mask_next;
  wire [VECTOR_W_BITS-1:0] vector_rdata;
  reg                      msix_read_reg;
  reg                      msix_aw_pending_reg;
  reg                      msix_w_pending_reg;
  reg  [VECTOR_W_BITS-1:0] msix_entry_reg;
  wire                     msix_aw_take;
  wire                     msix_w_take;
  wire                     msix_busy;

  assign msix_aw_take = msix_aw_pending_reg && m_msix_aw_ready;
  assign msix_w_take = msix_w_pending_reg && m_msix_w_ready;
  assign msix_busy = msix_read_reg || msix_aw_pending_reg || msix_w_pending_reg;
  assign msix_pop = msix_due && !msix_busy;

  vtr_ram_1r1w #(
      .DEPTH(VECTOR_COUNT),
      .WIDTH(VECTOR_W_BITS)
  ) vector_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (vector_write),
      .waddr(vector_index),
      .wdata({vector_address[63:2], vector_data}),
      .re   (msix_pop),
      .raddr(msix_vector),
      .rdata(vector_rdata)
  );

  // A set that clears the mask of a pending vector sends its message once,
  // through the queue so it still waits its turn behind the B responses.
  always @* begin
    pending_next = pending_reg;
    mask_next    = mask_reg;
    unmask_send  = 1'b0;
    if (msix_raise_masked) begin
      pending_next[s_msix_vector] = 1'b1;
    end
    if (vector_write) begin
      mask_next[vector_index] = vector_mask;
      if (!vector_mask && pending_next[vector_index]) begin
        pending_next[vector_index] = 1'b0;
        unmask_send = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg    <= {VECTOR_COUNT{1'b1}};
      pending_reg <= {VECTOR_COUNT{1'b0}};
    end else begin
      mask_reg    <= mask_next;
      pending_reg <= pending_next;
    end
  end

  // MESSAGE WRITE STAGE
  always @(posedge clk) begin
    if (rst) begin
      msix_read_reg       <= 1'b0;
      msix_aw_pending_reg <= 1'b0;
      msix_w_pending_reg  <= 1'b0;
    end else begin
      msix_read_reg <= msix_pop;
      if (msix_read_reg) begin
        msix_aw_pending_reg <= 1'b1;
        msix_w_pending_reg  <= 1'b1;
      end else begin
        if (msix_aw_take) begin
          msix_aw_pending_reg <= 1'b0;
        end
        if (msix_w_take) begin
          msix_w_pending_reg <= 1'b0;
        end
      end
    end
    if (msix_read_reg) begin
      msix_entry_reg <= vector_rdata;
    end
  end

  wire [61:0] msix_word_address = msix_entry_reg[VECTOR_W_BITS-1-:62];
  wire [31:0] msix_data = msix_entry_reg[31:0];

  assign m_msix_aw_valid = msix_aw_pending_reg;
  assign m_msix_aw_addr  = {msix_word_address[61:4], 6'd0};
  assign m_msix_aw_len   = 8'd0;
  assign m_msix_w_valid  = msix_w_pending_reg;
  assign m_msix_w_data   = {16{msix_data}};
  assign m_msix_w_strb   = {60'd0, 4'hF} << {msix_word_address[3:0], 2'b00};
  assign m_msix_w_last   = 1'b1;

  assign s_msix_b_ready  = 1'b1;
  assign stat_msix_error = s_msix_b_valid && s_msix_b_error;

endmodule

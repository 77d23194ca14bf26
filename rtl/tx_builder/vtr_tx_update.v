// Requester record update, header and hand-off of one packet at a time.
`include "vtr_defs.vh"

module vtr_tx_update #(
    parameter CONN_W = 12
) (
    input wire clk,
    input wire rst,

    // Global registers
    input wire [ 47:0] local_mac,
    input wire [ 31:0] local_ip4,
    input wire [127:0] local_ip6,
    input wire [ 15:0] udp_port,

    // Packet from the translation stage, fields held until its report
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [               1:0] kind,
    input  wire                      more,
    input  wire [        CONN_W-1:0] conn,
    input  wire [    `VTR_GEN_W-1:0] gen,
    input  wire [              39:0] ideal,
    input  wire                      ipv6,
    input  wire [              23:0] remote_conn,
    input  wire [              47:0] remote_mac,
    input  wire [              15:0] sport,
    input  wire [             127:0] remote_ip,
    input  wire                      rtx,
    input  wire                      take,
    input  wire [    `VTR_PSN_W-1:0] psn,
    input  wire [`VTR_MSG_SEQ_W-1:0] seq,
    input  wire                      read_response,
    input  wire [               7:0] desc_opcode,
    input  wire [              31:0] length,
    input  wire [              63:0] laddr,
    input  wire [              31:0] lkey,
    input  wire [              63:0] raddr,
    input  wire [              31:0] rkey,
    input  wire [`VTR_MSG_SEQ_W-1:0] msg_id,
    input  wire [              31:0] offset,
    input  wire [              12:0] payload,
    input  wire                      first,
    input  wire                      last,
    input  wire [              20:0] vaddr,
    input  wire [              63:0] paddr,
    input  wire [              63:0] paddr_next,
    input  wire [   `VTR_PAGE_W-1:0] page,

    // Lock, writeback and release of the requester record
    output wire                     m_ctx_valid,
    input  wire                     m_ctx_ready,
    output wire [`VTR_CTX_OP_W-1:0] m_ctx_op,
    output wire [            511:0] m_ctx_data,
    input  wire                     s_ctx_valid,
    output wire                     s_ctx_ready,
    input  wire [            511:0] s_ctx_data,
    input  wire                     s_ctx_mismatch,
    output wire                     written,         // lock returned
    output wire                     done,            // fields no longer needed

    output wire              m_report_valid,
    input  wire              m_report_ready,
    output wire [CONN_W-1:0] m_report_conn,
    output wire [      15:0] m_report_bytes,
    output wire              m_report_more,

    output wire              m_arm_valid,
    input  wire              m_arm_ready,
    output wire [CONN_W-1:0] m_arm_conn,

    output wire                      m_fault_valid,
    input  wire                      m_fault_ready,
    output wire [        CONN_W-1:0] m_fault_conn,
    output wire [    `VTR_GEN_W-1:0] m_fault_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fault_seq,

    output wire                      m_pkt_valid,
    input  wire                      m_pkt_ready,
    output wire [            1023:0] m_pkt_header,
    output wire [               6:0] m_pkt_header_bytes,
    output wire [              12:0] m_pkt_payload_bytes,
    output wire [              20:0] m_pkt_vaddr,
    output wire [              63:0] m_pkt_paddr,
    output wire [              63:0] m_pkt_paddr_next,
    output wire [   `VTR_PAGE_W-1:0] m_pkt_page,
    output wire [        CONN_W-1:0] m_pkt_conn,
    output wire [    `VTR_GEN_W-1:0] m_pkt_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_pkt_seq,
    output wire                      m_pkt_rtx,
    output wire [              39:0] m_pkt_ideal
);

  localparam [1:0] KIND_SEND = 2'd0;
  localparam [1:0] KIND_FAULT = 2'd2;

  localparam [3:0] D_IDLE = 4'd0;
  localparam [3:0] D_LOCK_REQ = 4'd1;
  localparam [3:0] D_LOCK_WAIT = 4'd2;
  localparam [3:0] D_MEASURE = 4'd3;
  localparam [3:0] D_UPDATE = 4'd4;
  localparam [3:0] D_WRITEBACK = 4'd5;
  localparam [3:0] D_RELEASE = 4'd6;
  localparam [3:0] D_OUTPUT = 4'd8;
  localparam [3:0] D_FAULT = 4'd9;
  localparam [3:0] D_REPORT = 4'd10;

  localparam BITMAP_W = `VTR_BITMAP_W;
  localparam PSN_W = `VTR_PSN_W;

  reg  [           3:0] state_reg;
  reg  [`VTR_REQ_W-1:0] record_reg;
  reg                   ack_req_reg;
  reg                   arm_reg;
  reg  [          15:0] report_bytes_reg;
  reg                   report_more_reg;
  reg  [        1023:0] header_reg;
  reg  [           6:0] header_bytes_reg;
  reg                   arm_pending_reg;
  reg                   pkt_pending_reg;
  reg                   report_pending_reg;

  // OPCODE
  wire                  read_request;
  wire [`VTR_OPC_W-1:0] opcode;
  assign read_request = !read_response && (desc_opcode == `VTR_SDESC_OP_READ);
  assign opcode = read_response ? `VTR_OPC_READ_RESP :
      (desc_opcode == `VTR_SDESC_OP_SEND) ? `VTR_OPC_SEND :
      (desc_opcode == `VTR_SDESC_OP_WRITE) ? `VTR_OPC_WRITE : `VTR_OPC_READ_REQ;

  // LOCKED RECORD UPDATE
  // The distances from the locked una are registered in their own cycle,
  // ahead of the bitmap updates that use them.
  reg  [     PSN_W-1:0] position_reg;
  reg  [     PSN_W-1:0] locked_outstanding_reg;
  reg  [     PSN_W-1:0] outstanding_after_reg;
  wire [  BITMAP_W-1:0] locked_holes;
  wire [  BITMAP_W-1:0] position_bit;
  wire                  still_hole;
  wire [     PSN_W-1:0] locked_una;
  wire [     PSN_W-1:0] next_after;
  wire [  BITMAP_W-1:0] holes_after;
  wire [  BITMAP_W-1:0] mask_after;
  reg  [`VTR_REQ_W-1:0] record_next;

  wire                  faulted;

  assign faulted = record_reg[`VTR_REQ_FAULTED];
  assign locked_una = record_reg[`VTR_REQ_UNA_PSN];
  assign locked_holes = record_reg[`VTR_REQ_HOLES];
  assign position_bit = {{(BITMAP_W - 1) {1'b0}}, 1'b1} << position_reg[5:0];
  assign still_hole = (position_reg < locked_outstanding_reg) && (position_reg < `VTR_WINDOW) &&
      |(locked_holes & position_bit);
  assign next_after = record_reg[`VTR_REQ_NEXT_PSN] + {{(PSN_W - 1) {1'b0}}, !rtx};
  assign holes_after = rtx ? (locked_holes & ~position_bit) : locked_holes;
  assign mask_after = (outstanding_after_reg >= `VTR_WINDOW) ? {BITMAP_W{1'b1}} :
      ~({BITMAP_W{1'b1}} << outstanding_after_reg[5:0]);

  always @* begin
    record_next = record_reg;
    if (rtx) begin
      record_next[`VTR_REQ_HOLES] = holes_after;
      record_next[`VTR_REQ_RETRANSMITTED] = record_reg[`VTR_REQ_RETRANSMITTED] | position_bit;
    end else begin
      record_next[`VTR_REQ_NEXT_PSN] = next_after;
      if (first) begin
        record_next[`VTR_REQ_MSG_START] = record_reg[`VTR_REQ_MSG_START] | position_bit;
      end
      if (take) begin
        record_next[`VTR_REQ_TX_MSG_SEQ] = record_reg[`VTR_REQ_TX_MSG_SEQ] + 1'b1;
        if (!read_response && desc_opcode == `VTR_SDESC_OP_SEND) begin
          record_next[`VTR_REQ_SEND_SEQ] = record_reg[`VTR_REQ_SEND_SEQ] + 1'b1;
        end
        if (read_request) begin
          record_next[`VTR_REQ_READ_SEQ] = record_reg[`VTR_REQ_READ_SEQ] + 1'b1;
        end
      end
      record_next[`VTR_REQ_CUR_OFFSET] = last ? 32'd0 : offset + {19'd0, payload};
      record_next[`VTR_REQ_CUR_VALID]  = !last;
    end
    record_next[`VTR_REQ_CUR_RTX] = rtx;
  end

  // HEADER
  wire [`VTR_TH_W-1:0] transport;
  wire [          7:0] flags;
  wire                 keyed;
  wire [       1023:0] header_beats;
  wire [          6:0] header_bytes;

  assign keyed = (opcode != `VTR_OPC_SEND);
  assign flags = {ack_req_reg, 1'b0, 1'b0, last, first, 3'b000};
  assign transport = {
    opcode,
    flags,
    8'h00,
    16'h0000,
    remote_conn,
    8'h00,
    psn,
    16'h0000,
    msg_id,
    offset,
    length,
    keyed ? rkey : 32'd0,
    keyed ? raddr : 64'd0,
    8'h00,
    24'd0,
    64'd0
  };

  vtr_tx_header u_header (
      .ipv6         (ipv6),
      .local_mac    (local_mac),
      .remote_mac   (remote_mac),
      .local_ip4    (local_ip4),
      .local_ip6    (local_ip6),
      .remote_ip    (remote_ip),
      .udp_sport    (sport),
      .udp_dport    (udp_port),
      .ecn          (`VTR_ECN_ECT0),
      .th           (transport),
      .extra_valid  (read_request),
      .extra        ({lkey, 32'd0, laddr}),
      .payload_bytes(payload),
      .beats        (header_beats),
      .header_bytes (header_bytes),
      .udp_length   ()
  );

  // STATE MACHINE
  wire ctx_take;
  wire lock_now;
  wire rsp_take;
  wire arm_take;
  wire pkt_take;
  wire report_take;

  assign ctx_take = m_ctx_valid && m_ctx_ready;
  assign rsp_take = s_ctx_valid && s_ctx_ready;
  assign arm_take = m_arm_valid && m_arm_ready;
  assign pkt_take = m_pkt_valid && m_pkt_ready;
  assign report_take = m_report_valid && m_report_ready;

  task automatic finish(input [15:0] bytes, input more_work);
    begin
      report_bytes_reg   <= bytes;
      report_more_reg    <= more_work;
      report_pending_reg <= 1'b1;
      state_reg          <= D_REPORT;
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      state_reg          <= D_IDLE;
      arm_pending_reg    <= 1'b0;
      pkt_pending_reg    <= 1'b0;
      report_pending_reg <= 1'b0;
    end else begin
      if (arm_take) begin
        arm_pending_reg <= 1'b0;
      end
      if (pkt_take) begin
        pkt_pending_reg <= 1'b0;
      end
      if (report_take) begin
        report_pending_reg <= 1'b0;
      end
      case (state_reg)
        D_IDLE: begin
          if (s_valid) begin
            if (kind == KIND_SEND) begin
              state_reg <= ctx_take ? D_LOCK_WAIT : D_LOCK_REQ;
            end else if (kind == KIND_FAULT) begin
              state_reg <= D_FAULT;
            end else begin
              // finish without a packet
              finish(16'd0, more);
            end
          end
        end
        D_LOCK_REQ: begin
          if (ctx_take) begin
            state_reg <= D_LOCK_WAIT;
          end
        end
        D_LOCK_WAIT: begin
          if (rsp_take) begin
            if (s_ctx_mismatch) begin
              finish(16'd0, 1'b0);
            end else begin
              state_reg <= D_MEASURE;
            end
          end
        end
        D_MEASURE: begin
          state_reg <= D_UPDATE;
        end
        // A connection that the ACK engine has moved to error sends nothing
        // more. The work-queue fetch flushes its messages as soon as the
        // fault is raised, which can be long before the register block
        // writes the error state that the snapshot checks.
        D_UPDATE: begin
          state_reg <= (faulted || (rtx && !still_hole)) ? D_RELEASE : D_WRITEBACK;
        end
        D_WRITEBACK: begin
          if (ctx_take) begin
            arm_pending_reg    <= arm_reg;
            pkt_pending_reg    <= 1'b1;
            report_pending_reg <= 1'b1;
            state_reg          <= D_OUTPUT;
          end
        end
        D_RELEASE: begin
          if (ctx_take) begin
            finish(16'd0, !faulted);
          end
        end
        D_OUTPUT: begin
          if ((!arm_pending_reg || arm_take) && (!pkt_pending_reg || pkt_take) &&
              (!report_pending_reg || report_take)) begin
            state_reg <= D_IDLE;
          end
        end
        D_FAULT: begin
          if (m_fault_ready) begin
            finish(16'd0, 1'b0);
          end
        end
        D_REPORT: begin
          if (report_take) begin
            state_reg <= D_IDLE;
          end
        end
        default: begin
          state_reg <= D_IDLE;
        end
      endcase
    end

    if (state_reg == D_LOCK_WAIT && rsp_take) begin
      record_reg <= s_ctx_data[`VTR_REQ_W-1:0];
    end

    if (state_reg == D_MEASURE) begin
      position_reg <= (rtx ? psn : record_reg[`VTR_REQ_NEXT_PSN]) - locked_una;
      locked_outstanding_reg <= record_reg[`VTR_REQ_NEXT_PSN] - locked_una;
      outstanding_after_reg <= next_after - locked_una;
    end

    if (state_reg == D_UPDATE) begin
      record_reg <= record_next;
      ack_req_reg <= last || rtx || (outstanding_after_reg == `VTR_WINDOW);
      arm_reg <= !rtx && (locked_outstanding_reg == {PSN_W{1'b0}});
      report_bytes_reg <= {9'd0, header_bytes} + {3'd0, payload} + 16'd4;
      report_more_reg <= !record_reg[`VTR_REQ_RNR_WAIT] &&
          ((|(holes_after & mask_after)) || (outstanding_after_reg < `VTR_WINDOW));
    end

    if (state_reg == D_WRITEBACK) begin
      header_reg       <= header_beats;
      header_bytes_reg <= header_bytes;
    end
  end

  // OUTPUTS
  assign s_ready = state_reg == D_IDLE;

  // The lock of a packet to send is offered from the cycle the packet arrives.
  assign lock_now = (state_reg == D_IDLE) && s_valid && (kind == KIND_SEND);
  assign m_ctx_valid = lock_now || (state_reg == D_LOCK_REQ) || (state_reg == D_WRITEBACK) ||
      (state_reg == D_RELEASE);
  assign m_ctx_op = (lock_now || state_reg == D_LOCK_REQ) ? `VTR_CTX_OP_LOCK :
      (state_reg == D_WRITEBACK) ? `VTR_CTX_OP_WRITEBACK : `VTR_CTX_OP_RELEASE;
  assign m_ctx_data = {{(512 - `VTR_REQ_W) {1'b0}}, record_reg};
  assign s_ctx_ready = state_reg == D_LOCK_WAIT;
  assign written = ctx_take && (state_reg == D_WRITEBACK || state_reg == D_RELEASE);
  assign done = ((state_reg == D_OUTPUT) && (!arm_pending_reg || arm_take) &&
      (!pkt_pending_reg || pkt_take) && (!report_pending_reg || report_take)) ||
      ((state_reg == D_REPORT) && report_take);

  assign m_arm_valid = (state_reg == D_OUTPUT) && arm_pending_reg;
  assign m_arm_conn = conn;

  assign m_fault_valid = state_reg == D_FAULT;
  assign m_fault_conn = conn;
  assign m_fault_gen = gen;
  assign m_fault_seq = seq;

  assign m_pkt_valid = (state_reg == D_OUTPUT) && pkt_pending_reg;
  assign m_pkt_header = header_reg;
  assign m_pkt_header_bytes = header_bytes_reg;
  assign m_pkt_payload_bytes = payload;
  assign m_pkt_vaddr = vaddr;
  assign m_pkt_paddr = paddr;
  assign m_pkt_paddr_next = paddr_next;
  assign m_pkt_page = page;
  assign m_pkt_conn = conn;
  assign m_pkt_gen = gen;
  assign m_pkt_seq = seq;
  assign m_pkt_rtx = rtx;
  assign m_pkt_ideal = ideal;

  assign m_report_valid = ((state_reg == D_OUTPUT) || (state_reg == D_REPORT)) &&
      report_pending_reg;
  assign m_report_conn = conn;
  assign m_report_bytes = report_bytes_reg;
  assign m_report_more = report_more_reg;

endmodule

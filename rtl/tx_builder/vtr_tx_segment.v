// Packet choice, segmentation and requester record update for each release.
`include "vtr_defs.vh"

module vtr_tx_segment #(
    parameter CONN_W = 12
) (
    input wire clk,
    input wire rst,
    input wire ready_to_run, // initialization done

    // Global registers
    input wire [ 47:0] local_mac,
    input wire [ 31:0] local_ip4,
    input wire [127:0] local_ip6,
    input wire [ 15:0] udp_port,

    // Pacer
    input  wire              s_release_valid,
    output wire              s_release_ready,
    input  wire [CONN_W-1:0] s_release_conn,
    output wire              m_report_valid,
    input  wire              m_report_ready,
    output wire [CONN_W-1:0] m_report_conn,
    output wire [      15:0] m_report_bytes,
    output wire              m_report_more,

    // Context store client
    output wire                      m_ctx_valid,
    input  wire                      m_ctx_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_rec,
    output wire [        CONN_W-1:0] m_ctx_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_gen,
    output wire [             511:0] m_ctx_data,
    input  wire                      s_ctx_valid,
    output wire                      s_ctx_ready,
    input  wire [             511:0] s_ctx_data,
    input  wire                      s_ctx_mismatch,

    // Descriptor store
    output wire                      m_desc_valid,
    input  wire                      m_desc_ready,
    output wire [        CONN_W-1:0] m_desc_conn,
    output wire [    `VTR_GEN_W-1:0] m_desc_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_desc_seq,
    output wire                      m_desc_take,           // bind the next work item to seq
    output wire [    `VTR_PSN_W-1:0] m_desc_first_psn,
    output wire [`VTR_MSG_SEQ_W-1:0] m_desc_send_seq,
    output wire [`VTR_MSG_SEQ_W-1:0] m_desc_read_seq,
    input  wire                      s_desc_valid,
    output wire                      s_desc_ready,
    input  wire                      s_desc_hit,
    input  wire                      s_desc_read_response,
    input  wire [               7:0] s_desc_opcode,
    input  wire [    `VTR_LEN_W-1:0] s_desc_length,
    input  wire [   `VTR_ADDR_W-1:0] s_desc_laddr,
    input  wire [    `VTR_KEY_W-1:0] s_desc_lkey,
    input  wire [   `VTR_ADDR_W-1:0] s_desc_raddr,
    input  wire [    `VTR_KEY_W-1:0] s_desc_rkey,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_desc_msg_id,
    input  wire [    `VTR_PSN_W-1:0] s_desc_first_psn,

    // Placement transmit check
    output wire                   m_txck_valid,
    input  wire                   m_txck_ready,
    output wire [     CONN_W-1:0] m_txck_conn,
    output wire [ `VTR_GEN_W-1:0] m_txck_gen,
    output wire [ `VTR_KEY_W-1:0] m_txck_key,
    output wire [`VTR_ADDR_W-1:0] m_txck_vaddr,
    output wire [           12:0] m_txck_len,
    output wire                   m_txck_remote,      // remote read right
    input  wire                   s_txck_valid,
    output wire                   s_txck_ready,
    input  wire                   s_txck_ok,
    input  wire [`VTR_ADDR_W-1:0] s_txck_paddr,
    input  wire [`VTR_ADDR_W-1:0] s_txck_paddr_next,
    input  wire [`VTR_PAGE_W-1:0] s_txck_page,

    // Timer arming
    output wire              m_arm_valid,
    input  wire              m_arm_ready,
    output wire [CONN_W-1:0] m_arm_conn,

    // Local access fault
    output wire                      m_fault_valid,
    input  wire                      m_fault_ready,
    output wire [        CONN_W-1:0] m_fault_conn,
    output wire [    `VTR_GEN_W-1:0] m_fault_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fault_seq,

    // Staging
    input  wire                      space_ok,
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
    output wire [`VTR_MSG_SEQ_W-1:0] m_pkt_seq
);

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_CFG_REQ = 5'd1;
  localparam [4:0] S_REQ_REQ = 5'd2;
  localparam [4:0] S_CFG_WAIT = 5'd3;
  localparam [4:0] S_REQ_WAIT = 5'd4;
  localparam [4:0] S_DECIDE = 5'd5;
  localparam [4:0] S_CHOOSE = 5'd6;
  localparam [4:0] S_DESC_REQ = 5'd7;
  localparam [4:0] S_DESC_WAIT = 5'd8;
  localparam [4:0] S_OFFSET = 5'd9;
  localparam [4:0] S_REMAIN = 5'd10;
  localparam [4:0] S_SIZE = 5'd11;
  localparam [4:0] S_XLAT_REQ = 5'd12;
  localparam [4:0] S_XLAT_WAIT = 5'd13;
  localparam [4:0] S_LOCK_REQ = 5'd14;
  localparam [4:0] S_LOCK_WAIT = 5'd15;
  localparam [4:0] S_UPDATE = 5'd16;
  localparam [4:0] S_WRITEBACK = 5'd17;
  localparam [4:0] S_RELEASE = 5'd18;
  localparam [4:0] S_ARM = 5'd19;
  localparam [4:0] S_HEADER = 5'd20;
  localparam [4:0] S_ALLOC = 5'd21;
  localparam [4:0] S_FAULT = 5'd22;
  localparam [4:0] S_REPORT = 5'd23;
  localparam [4:0] S_MEASURE = 5'd24;
  localparam [4:0] S_LOCATE = 5'd25;

  localparam BITMAP_W = `VTR_BITMAP_W;
  localparam PSN_W = `VTR_PSN_W;
  localparam SEQ_W = `VTR_MSG_SEQ_W;

  reg  [            4:0] state_reg;
  reg  [     CONN_W-1:0] conn_reg;

  // CONFIGURATION SNAPSHOT
  reg  [  `VTR_CS_W-1:0] cfg_state_reg;
  reg  [ `VTR_GEN_W-1:0] gen_reg;
  reg  [ `VTR_MTU_W-1:0] mtu_reg;
  reg                    wait_mode_reg;
  reg                    ipv6_reg;
  reg  [           23:0] remote_conn_reg;
  reg  [           47:0] remote_mac_reg;
  reg  [           15:0] sport_reg;
  reg  [          127:0] remote_ip_reg;

  // REQUESTER SNAPSHOT AND DECISION
  reg  [      PSN_W-1:0] next_psn_reg;
  reg  [      PSN_W-1:0] una_psn_reg;
  reg  [   BITMAP_W-1:0] msg_start_reg;
  reg  [   BITMAP_W-1:0] holes_reg;
  reg  [      SEQ_W-1:0] tx_seq_reg;
  reg  [      SEQ_W-1:0] una_seq_reg;
  reg  [           31:0] cur_offset_reg;
  reg  [      SEQ_W-1:0] send_seq_reg;
  reg  [      SEQ_W-1:0] read_seq_reg;
  reg                    rnr_wait_reg;
  reg                    cur_valid_reg;

  reg                    window_open_reg;
  reg                    has_hole_reg;
  reg  [            5:0] hole_index_reg;
  reg  [   BITMAP_W-1:0] start_below_reg;  // message starts in (0, hole]

  reg                    rtx_reg;
  reg                    take_reg;
  reg  [      PSN_W-1:0] psn_reg;
  reg  [      SEQ_W-1:0] seq_reg;

  // DESCRIPTOR
  reg                    read_response_reg;
  reg  [            7:0] desc_opcode_reg;
  reg  [           31:0] length_reg;
  reg  [           63:0] laddr_reg;
  reg  [           31:0] lkey_reg;
  reg  [           63:0] raddr_reg;
  reg  [           31:0] rkey_reg;
  reg  [      SEQ_W-1:0] msg_id_reg;
  reg  [      PSN_W-1:0] first_psn_reg;

  // PACKET
  reg  [           31:0] offset_reg;
  reg  [           31:0] remaining_reg;
  reg  [           12:0] payload_reg;
  reg                    first_reg;
  reg                    last_reg;
  reg  [           63:0] vaddr_reg;
  reg  [           63:0] paddr_reg;
  reg  [           63:0] paddr_next_reg;
  reg  [`VTR_PAGE_W-1:0] page_reg;
  reg                    ack_req_reg;
  reg                    arm_reg;
  reg  [ `VTR_REQ_W-1:0] record_reg;
  reg  [           15:0] report_bytes_reg;
  reg                    report_more_reg;
  reg  [         1023:0] header_reg;
  reg  [            6:0] header_bytes_reg;

  // OPCODE AND SIZES
  wire                   read_request;
  wire [ `VTR_OPC_W-1:0] opcode;
  wire [           13:0] mtu_bytes;
  assign read_request = !read_response_reg && (desc_opcode_reg == `VTR_SDESC_OP_READ);
  assign opcode = read_response_reg ? `VTR_OPC_READ_RESP :
      (desc_opcode_reg == `VTR_SDESC_OP_SEND) ? `VTR_OPC_SEND :
      (desc_opcode_reg == `VTR_SDESC_OP_WRITE) ? `VTR_OPC_WRITE : `VTR_OPC_READ_REQ;
  assign mtu_bytes = 14'd1024 << mtu_reg;

  // DECISION LOGIC
  wire    [   PSN_W-1:0] outstanding;
  wire    [BITMAP_W-1:0] in_flight_mask;
  wire    [BITMAP_W-1:0] live_holes;
  reg     [         5:0] lowest_hole;
  integer                bit_index;

  assign outstanding = next_psn_reg - una_psn_reg;
  assign in_flight_mask = (outstanding >= `VTR_WINDOW) ? {BITMAP_W{1'b1}} :
      ~({BITMAP_W{1'b1}} << outstanding[5:0]);
  // The holes in flight are registered before the priority encoder, which
  // also feeds the message-start mask.
  reg [BITMAP_W-1:0] live_holes_reg;
  assign live_holes = live_holes_reg;

  always @* begin
    lowest_hole = 6'd0;
    for (bit_index = BITMAP_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (live_holes[bit_index]) begin
        lowest_hole = bit_index[5:0];
      end
    end
  end

  reg [6:0] start_count;
  always @* begin
    start_count = 7'd0;
    for (bit_index = 0; bit_index < BITMAP_W; bit_index = bit_index + 1) begin
      start_count = start_count + {6'd0, start_below_reg[bit_index]};
    end
  end

  // LOCKED RECORD UPDATE
  wire [     PSN_W-1:0] locked_una;
  wire [  BITMAP_W-1:0] locked_holes;
  wire [     PSN_W-1:0] position;
  wire [     PSN_W-1:0] locked_outstanding;
  wire                  still_hole;
  wire [  BITMAP_W-1:0] position_bit;
  wire [     PSN_W-1:0] next_after;
  wire [     PSN_W-1:0] outstanding_after;
  wire [  BITMAP_W-1:0] holes_after;
  wire [  BITMAP_W-1:0] mask_after;
  reg  [`VTR_REQ_W-1:0] record_next;

  assign locked_una   = record_reg[`VTR_REQ_UNA_PSN];
  assign locked_holes = record_reg[`VTR_REQ_HOLES];
  // The distances from the locked una are registered in their own cycle,
  // ahead of the bitmap updates that use them.
  reg [PSN_W-1:0] position_reg;
  reg [PSN_W-1:0] locked_outstanding_reg;
  reg [PSN_W-1:0] outstanding_after_reg;

  assign position = position_reg;
  assign locked_outstanding = locked_outstanding_reg;
  assign position_bit = {{(BITMAP_W - 1) {1'b0}}, 1'b1} << position[5:0];
  assign still_hole = (position < locked_outstanding) && (position < `VTR_WINDOW) &&
      |(locked_holes & position_bit);
  assign next_after = record_reg[`VTR_REQ_NEXT_PSN] + {{(PSN_W - 1) {1'b0}}, !rtx_reg};
  assign outstanding_after = outstanding_after_reg;
  assign holes_after = rtx_reg ? (locked_holes & ~position_bit) : locked_holes;
  assign mask_after = (outstanding_after >= `VTR_WINDOW) ? {BITMAP_W{1'b1}} :
      ~({BITMAP_W{1'b1}} << outstanding_after[5:0]);

  always @* begin
    record_next = record_reg;
    if (rtx_reg) begin
      record_next[`VTR_REQ_HOLES] = holes_after;
      record_next[`VTR_REQ_RETRANSMITTED] = record_reg[`VTR_REQ_RETRANSMITTED] | position_bit;
    end else begin
      record_next[`VTR_REQ_NEXT_PSN] = next_after;
      if (first_reg) begin
        record_next[`VTR_REQ_MSG_START] = record_reg[`VTR_REQ_MSG_START] | position_bit;
      end
      if (take_reg) begin
        record_next[`VTR_REQ_TX_MSG_SEQ] = record_reg[`VTR_REQ_TX_MSG_SEQ] + 1'b1;
        if (!read_response_reg && desc_opcode_reg == `VTR_SDESC_OP_SEND) begin
          record_next[`VTR_REQ_SEND_SEQ] = record_reg[`VTR_REQ_SEND_SEQ] + 1'b1;
        end
        if (read_request) begin
          record_next[`VTR_REQ_READ_SEQ] = record_reg[`VTR_REQ_READ_SEQ] + 1'b1;
        end
      end
      record_next[`VTR_REQ_CUR_OFFSET] = last_reg ? 32'd0 : offset_reg + {19'd0, payload_reg};
      record_next[`VTR_REQ_CUR_VALID]  = !last_reg;
    end
    record_next[`VTR_REQ_CUR_RTX] = rtx_reg;
  end

  // HEADER
  wire [`VTR_TH_W-1:0] transport;
  wire [          7:0] flags;
  wire                 keyed;
  wire [       1023:0] header_beats;
  wire [          6:0] header_bytes;

  assign keyed = (opcode != `VTR_OPC_SEND);
  assign flags = {ack_req_reg, 1'b0, 1'b0, last_reg, first_reg, 3'b000};
  assign transport = {
    opcode,
    flags,
    8'h00,
    16'h0000,
    remote_conn_reg,
    8'h00,
    psn_reg,
    16'h0000,
    msg_id_reg,
    offset_reg,
    length_reg,
    keyed ? rkey_reg : 32'd0,
    keyed ? raddr_reg : 64'd0,
    8'h00,
    24'd0,
    64'd0
  };

  vtr_tx_header u_header (
      .ipv6         (ipv6_reg),
      .local_mac    (local_mac),
      .remote_mac   (remote_mac_reg),
      .local_ip4    (local_ip4),
      .local_ip6    (local_ip6),
      .remote_ip    (remote_ip_reg),
      .udp_sport    (sport_reg),
      .udp_dport    (udp_port),
      .ecn          (`VTR_ECN_ECT0),
      .th           (transport),
      .extra_valid  (read_request),
      .extra        ({lkey_reg, 32'd0, laddr_reg}),
      .payload_bytes(payload_reg),
      .beats        (header_beats),
      .header_bytes (header_bytes),
      .udp_length   ()
  );

  // STATE MACHINE
  wire release_take;
  wire ctx_take;
  wire rsp_take;
  assign release_take = s_release_valid && s_release_ready;
  assign ctx_take = m_ctx_valid && m_ctx_ready;
  assign rsp_take = s_ctx_valid && s_ctx_ready;

  task automatic finish(input [15:0] bytes, input more);
    begin
      report_bytes_reg <= bytes;
      report_more_reg  <= more;
      state_reg        <= S_REPORT;
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (release_take) begin
            state_reg <= S_CFG_REQ;
          end
        end
        S_CFG_REQ: begin
          if (ctx_take) begin
            state_reg <= S_REQ_REQ;
          end
        end
        S_REQ_REQ: begin
          if (ctx_take) begin
            state_reg <= S_CFG_WAIT;
          end
        end
        S_CFG_WAIT: begin
          if (rsp_take) begin
            state_reg <= S_REQ_WAIT;
          end
        end
        S_REQ_WAIT: begin
          if (rsp_take) begin
            if (cfg_state_reg != `VTR_CS_READY) begin
              finish(16'd0, 1'b0);
            end else begin
              state_reg <= S_DECIDE;
            end
          end
        end
        S_DECIDE: begin
          state_reg <= S_LOCATE;
        end
        S_LOCATE: begin
          state_reg <= S_CHOOSE;
        end
        S_CHOOSE: begin
          if (rnr_wait_reg) begin
            finish(16'd0, 1'b0);
          end else if (has_hole_reg && (!wait_mode_reg || !cur_valid_reg || !window_open_reg)) begin
            state_reg <= S_DESC_REQ;
          end else if (window_open_reg) begin
            state_reg <= S_DESC_REQ;
          end else begin
            finish(16'd0, 1'b0);
          end
        end
        S_DESC_REQ: begin
          if (m_desc_ready) begin
            state_reg <= S_DESC_WAIT;
          end
        end
        S_DESC_WAIT: begin
          if (s_desc_valid) begin
            if (!s_desc_hit) begin
              finish(16'd0, rtx_reg);
            end else begin
              state_reg <= S_OFFSET;
            end
          end
        end
        S_OFFSET: begin
          state_reg <= S_REMAIN;
        end
        S_REMAIN: begin
          state_reg <= S_SIZE;
        end
        S_SIZE: begin
          state_reg <= read_request || (remaining_reg == 32'd0) ? S_LOCK_REQ : S_XLAT_REQ;
        end
        S_XLAT_REQ: begin
          if (m_txck_ready) begin
            state_reg <= S_XLAT_WAIT;
          end
        end
        S_XLAT_WAIT: begin
          if (s_txck_valid) begin
            state_reg <= s_txck_ok ? S_LOCK_REQ : S_FAULT;
          end
        end
        S_LOCK_REQ: begin
          if (ctx_take) begin
            state_reg <= S_LOCK_WAIT;
          end
        end
        S_LOCK_WAIT: begin
          if (rsp_take) begin
            if (s_ctx_mismatch) begin
              finish(16'd0, 1'b0);
            end else begin
              state_reg <= S_MEASURE;
            end
          end
        end
        S_MEASURE: begin
          state_reg <= S_UPDATE;
        end
        S_UPDATE: begin
          if (rtx_reg && !still_hole) begin
            state_reg <= S_RELEASE;
          end else begin
            state_reg <= S_WRITEBACK;
          end
        end
        S_WRITEBACK: begin
          if (ctx_take) begin
            state_reg <= arm_reg ? S_ARM : S_HEADER;
          end
        end
        S_RELEASE: begin
          if (ctx_take) begin
            finish(16'd0, 1'b1);
          end
        end
        S_ARM: begin
          if (m_arm_ready) begin
            state_reg <= S_HEADER;
          end
        end
        S_HEADER: begin
          state_reg <= S_ALLOC;
        end
        S_ALLOC: begin
          if (m_pkt_ready) begin
            state_reg <= S_REPORT;
          end
        end
        S_FAULT: begin
          if (m_fault_ready) begin
            finish(16'd0, 1'b0);
          end
        end
        S_REPORT: begin
          if (m_report_ready) begin
            state_reg <= S_IDLE;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end

    // DATA PATH
    if (release_take) begin
      conn_reg <= s_release_conn;
    end

    if (state_reg == S_CFG_WAIT && rsp_take) begin
      cfg_state_reg   <= s_ctx_data[`VTR_CFG_STATE];
      gen_reg         <= s_ctx_data[`VTR_CFG_GEN];
      mtu_reg         <= s_ctx_data[`VTR_CFG_MTU];
      wait_mode_reg   <= s_ctx_data[`VTR_CFG_RTX_MODE];
      ipv6_reg        <= s_ctx_data[`VTR_CFG_IPV6];
      remote_conn_reg <= s_ctx_data[`VTR_CFG_REMOTE_CONN];
      remote_mac_reg  <= s_ctx_data[`VTR_CFG_REMOTE_MAC];
      sport_reg       <= s_ctx_data[`VTR_CFG_UDP_SPORT];
      remote_ip_reg   <= s_ctx_data[`VTR_CFG_REMOTE_IP];
    end

    if (state_reg == S_REQ_WAIT && rsp_take) begin
      next_psn_reg   <= s_ctx_data[`VTR_REQ_NEXT_PSN];
      una_psn_reg    <= s_ctx_data[`VTR_REQ_UNA_PSN];
      msg_start_reg  <= s_ctx_data[`VTR_REQ_MSG_START];
      holes_reg      <= s_ctx_data[`VTR_REQ_HOLES];
      tx_seq_reg     <= s_ctx_data[`VTR_REQ_TX_MSG_SEQ];
      una_seq_reg    <= s_ctx_data[`VTR_REQ_UNA_MSG_SEQ];
      cur_offset_reg <= s_ctx_data[`VTR_REQ_CUR_OFFSET];
      send_seq_reg   <= s_ctx_data[`VTR_REQ_SEND_SEQ];
      read_seq_reg   <= s_ctx_data[`VTR_REQ_READ_SEQ];
      rnr_wait_reg   <= s_ctx_data[`VTR_REQ_RNR_WAIT];
      cur_valid_reg  <= s_ctx_data[`VTR_REQ_CUR_VALID];
    end

    if (state_reg == S_DECIDE) begin
      window_open_reg <= outstanding < `VTR_WINDOW;
      live_holes_reg  <= holes_reg & in_flight_mask;
    end

    if (state_reg == S_LOCATE) begin
      has_hole_reg <= |live_holes;
      hole_index_reg <= lowest_hole;
      start_below_reg <= msg_start_reg & ~{{(BITMAP_W - 1) {1'b0}}, 1'b1} &
          (~({BITMAP_W{1'b1}} << lowest_hole) | ({{(BITMAP_W - 1) {1'b0}}, 1'b1} << lowest_hole));
    end

    if (state_reg == S_CHOOSE) begin
      rtx_reg <= has_hole_reg && (!wait_mode_reg || !cur_valid_reg || !window_open_reg);
      take_reg <= !(has_hole_reg && (!wait_mode_reg || !cur_valid_reg || !window_open_reg)) &&
          !cur_valid_reg;
      if (has_hole_reg && (!wait_mode_reg || !cur_valid_reg || !window_open_reg)) begin
        psn_reg <= una_psn_reg + {18'd0, hole_index_reg};
        seq_reg <= una_seq_reg + {9'd0, start_count};
      end else begin
        psn_reg <= next_psn_reg;
        seq_reg <= cur_valid_reg ? tx_seq_reg - 1'b1 : tx_seq_reg;
      end
    end

    if (state_reg == S_DESC_WAIT && s_desc_valid) begin
      read_response_reg <= s_desc_read_response;
      desc_opcode_reg   <= s_desc_opcode;
      length_reg        <= s_desc_length;
      laddr_reg         <= s_desc_laddr;
      lkey_reg          <= s_desc_lkey;
      raddr_reg         <= s_desc_raddr;
      rkey_reg          <= s_desc_rkey;
      msg_id_reg        <= s_desc_msg_id;
      first_psn_reg     <= s_desc_first_psn;
    end

    if (state_reg == S_OFFSET) begin
      if (rtx_reg) begin
        offset_reg <= {8'd0, psn_reg - first_psn_reg} << ({2'b00, mtu_reg} + 4'd10);
      end else begin
        offset_reg <= take_reg ? 32'd0 : cur_offset_reg;
      end
    end

    if (state_reg == S_REMAIN) begin
      remaining_reg <= read_request ? 32'd0 : length_reg - offset_reg;
      vaddr_reg     <= laddr_reg + {32'd0, offset_reg};
      first_reg     <= offset_reg == 32'd0;
    end

    if (state_reg == S_SIZE) begin
      payload_reg <= (remaining_reg > {18'd0, mtu_bytes}) ? mtu_bytes[12:0] : remaining_reg[12:0];
      last_reg <= remaining_reg <= {18'd0, mtu_bytes};
      paddr_reg <= 64'd0;
      paddr_next_reg <= 64'd0;
      page_reg <= `VTR_PAGE_4K;
    end

    if (state_reg == S_XLAT_WAIT && s_txck_valid) begin
      paddr_reg      <= s_txck_paddr;
      paddr_next_reg <= s_txck_paddr_next;
      page_reg       <= s_txck_page;
    end

    if (state_reg == S_LOCK_WAIT && rsp_take) begin
      record_reg <= s_ctx_data[`VTR_REQ_W-1:0];
    end

    if (state_reg == S_MEASURE) begin
      position_reg <= (rtx_reg ? psn_reg : record_reg[`VTR_REQ_NEXT_PSN]) - locked_una;
      locked_outstanding_reg <= record_reg[`VTR_REQ_NEXT_PSN] - locked_una;
      outstanding_after_reg <= next_after - locked_una;
    end

    if (state_reg == S_UPDATE) begin
      record_reg <= record_next;
      ack_req_reg <= last_reg || rtx_reg || (outstanding_after == `VTR_WINDOW);
      arm_reg <= !rtx_reg && (locked_outstanding == {PSN_W{1'b0}});
      report_bytes_reg <= {9'd0, header_bytes} + {3'd0, payload_reg} + 16'd4;
      report_more_reg <= !record_reg[`VTR_REQ_RNR_WAIT] &&
          ((|(holes_after & mask_after)) || (outstanding_after < `VTR_WINDOW));
    end

    if (state_reg == S_HEADER) begin
      header_reg       <= header_beats;
      header_bytes_reg <= header_bytes;
    end
  end

  // OUTPUTS
  assign s_release_ready = (state_reg == S_IDLE) && ready_to_run && space_ok;

  assign m_ctx_valid = (state_reg == S_CFG_REQ) || (state_reg == S_REQ_REQ) ||
      (state_reg == S_LOCK_REQ) || (state_reg == S_WRITEBACK) || (state_reg == S_RELEASE);
  assign m_ctx_op = (state_reg == S_LOCK_REQ) ? `VTR_CTX_OP_LOCK :
      (state_reg == S_WRITEBACK) ? `VTR_CTX_OP_WRITEBACK :
      (state_reg == S_RELEASE) ? `VTR_CTX_OP_RELEASE : `VTR_CTX_OP_SNAPSHOT;
  assign m_ctx_rec = (state_reg == S_CFG_REQ) ? `VTR_CTX_REC_CFG : `VTR_CTX_REC_REQ;
  assign m_ctx_conn = conn_reg;
  assign m_ctx_gen = gen_reg;
  assign m_ctx_data = {{(512 - `VTR_REQ_W) {1'b0}}, record_reg};
  assign s_ctx_ready = (state_reg == S_CFG_WAIT) || (state_reg == S_REQ_WAIT) ||
      (state_reg == S_LOCK_WAIT);

  assign m_desc_valid = state_reg == S_DESC_REQ;
  assign m_desc_conn = conn_reg;
  assign m_desc_gen = gen_reg;
  assign m_desc_seq = seq_reg;
  assign m_desc_take = take_reg;
  assign m_desc_first_psn = psn_reg;
  assign m_desc_send_seq = send_seq_reg;
  assign m_desc_read_seq = read_seq_reg;
  assign s_desc_ready = state_reg == S_DESC_WAIT;

  assign m_txck_valid = state_reg == S_XLAT_REQ;
  assign m_txck_conn = conn_reg;
  assign m_txck_gen = gen_reg;
  assign m_txck_key = lkey_reg;
  assign m_txck_vaddr = vaddr_reg;
  assign m_txck_len = payload_reg;
  assign m_txck_remote = read_response_reg;
  assign s_txck_ready = state_reg == S_XLAT_WAIT;

  assign m_arm_valid = state_reg == S_ARM;
  assign m_arm_conn = conn_reg;

  assign m_fault_valid = state_reg == S_FAULT;
  assign m_fault_conn = conn_reg;
  assign m_fault_gen = gen_reg;
  assign m_fault_seq = seq_reg;

  assign m_pkt_valid = state_reg == S_ALLOC;
  assign m_pkt_header = header_reg;
  assign m_pkt_header_bytes = header_bytes_reg;
  assign m_pkt_payload_bytes = payload_reg;
  assign m_pkt_vaddr = vaddr_reg[20:0];
  assign m_pkt_paddr = paddr_reg;
  assign m_pkt_paddr_next = paddr_next_reg;
  assign m_pkt_page = page_reg;
  assign m_pkt_conn = conn_reg;
  assign m_pkt_gen = gen_reg;
  assign m_pkt_seq = seq_reg;

  assign m_report_valid = state_reg == S_REPORT;
  assign m_report_conn = conn_reg;
  assign m_report_bytes = report_bytes_reg;
  assign m_report_more = report_more_reg;

endmodule

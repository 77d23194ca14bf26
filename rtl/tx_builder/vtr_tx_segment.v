// Release intake and the front of the packet setup pipeline.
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
    input  wire              s_ideal_valid,    // departure of each release, in release order
    input  wire [      39:0] s_ideal_cycle,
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
    input  wire                   s_txck_error,       // walk failed on the host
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
    output wire                      m_fault_host,   // host error rather than access fault

    // Packet queue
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

  localparam BITMAP_W = `VTR_BITMAP_W;
  localparam PSN_W = `VTR_PSN_W;
  localparam SEQ_W = `VTR_MSG_SEQ_W;

  localparam ENTRY_COUNT = 4;  // packets between release queue and report
  localparam ENTRY_W = 2;
  localparam RELEASE_DEPTH = 8;

  localparam [1:0] KIND_SEND = 2'd0;
  localparam [1:0] KIND_FINISH = 2'd1;
  localparam [1:0] KIND_FAULT = 2'd2;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_CFG_REQ = 4'd1;
  localparam [3:0] S_REQ_REQ = 4'd2;
  localparam [3:0] S_WAIT = 4'd3;
  localparam [3:0] S_DECIDE = 4'd4;
  localparam [3:0] S_LOCATE = 4'd5;
  localparam [3:0] S_CHOOSE = 4'd6;
  localparam [3:0] S_PASS = 4'd7;

  localparam [2:0] B_IDLE = 3'd0;
  localparam [2:0] B_REQ = 3'd1;
  localparam [2:0] B_WAIT = 3'd2;
  localparam [2:0] B_OFFSET = 3'd3;
  localparam [2:0] B_REMAIN = 3'd4;
  localparam [2:0] B_PASS = 3'd5;

  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_REQ = 2'd1;
  localparam [1:0] C_WAIT = 2'd2;
  localparam [1:0] C_PASS = 2'd3;

  integer              k;

  // RELEASE INTAKE
  // A release is taken whenever the release queue has room. Packets that are
  // set up wait for staging space in the packet queue, so the pacer gets its
  // report without waiting for payload or for the stream.
  wire                 release_take;
  wire                 queue_ready;
  wire                 queue_valid;
  wire    [CONN_W-1:0] queue_conn;
  wire                 ideal_ready_unused;
  wire                 ideal_valid;
  wire    [      39:0] ideal_cycle;
  wire                 queue_pop;

  assign s_release_ready = ready_to_run && queue_ready;
  assign release_take = s_release_valid && s_release_ready;

  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (RELEASE_DEPTH),
      .STORAGE("FLOP")
  ) u_release_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (release_take),
      .s_ready    (queue_ready),
      .s_data     (s_release_conn),
      .m_valid    (queue_valid),
      .m_ready    (queue_pop),
      .m_data     (queue_conn),
      .count      (),
      .almost_full()
  );

  // The pacer reports each departure a few cycles after its release, so an
  // ideal never outnumbers the releases queued ahead of it.
  vtr_fifo #(
      .WIDTH  (40),
      .DEPTH  (RELEASE_DEPTH),
      .STORAGE("FLOP")
  ) u_ideal_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_ideal_valid),
      .s_ready    (ideal_ready_unused),
      .s_data     (s_ideal_cycle),
      .m_valid    (ideal_valid),
      .m_ready    (queue_pop),
      .m_data     (ideal_cycle),
      .count      (),
      .almost_full()
  );

  // PACKET ENTRIES
  // Each packet in setup owns an entry from the snapshot to its report. The
  // stages fill its fields in turn and hand on the entry index, in order.
  reg [    ENTRY_W-1:0] alloc_ptr_reg;
  reg [    ENTRY_W-1:0] oldest_ptr_reg;
  reg [      ENTRY_W:0] entries_used_reg;
  reg [ENTRY_COUNT-1:0] live_reg;  // writeback of the entry still to come

  reg [     CONN_W-1:0] conn_mem                                          [0:ENTRY_COUNT-1];
  reg [           39:0] ideal_mem                                         [0:ENTRY_COUNT-1];
  reg [            1:0] kind_mem                                          [0:ENTRY_COUNT-1];
  reg                   host_error_mem                                    [0:ENTRY_COUNT-1];
  reg                   more_mem                                          [0:ENTRY_COUNT-1];
  reg [ `VTR_GEN_W-1:0] gen_mem                                           [0:ENTRY_COUNT-1];
  reg [ `VTR_MTU_W-1:0] mtu_mem                                           [0:ENTRY_COUNT-1];
  reg                   ipv6_mem                                          [0:ENTRY_COUNT-1];
  reg [           23:0] remote_conn_mem                                   [0:ENTRY_COUNT-1];
  reg [           47:0] remote_mac_mem                                    [0:ENTRY_COUNT-1];
  reg [           15:0] sport_mem                                         [0:ENTRY_COUNT-1];
  reg [          127:0] remote_ip_mem                                     [0:ENTRY_COUNT-1];
  reg                   rtx_mem                                           [0:ENTRY_COUNT-1];
  reg                   take_mem                                          [0:ENTRY_COUNT-1];
  reg [      PSN_W-1:0] psn_mem                                           [0:ENTRY_COUNT-1];
  reg [      SEQ_W-1:0] seq_mem                                           [0:ENTRY_COUNT-1];
  reg [           31:0] cur_offset_mem                                    [0:ENTRY_COUNT-1];
  reg [      SEQ_W-1:0] send_seq_mem                                      [0:ENTRY_COUNT-1];
  reg [      SEQ_W-1:0] read_seq_mem                                      [0:ENTRY_COUNT-1];
  reg                   read_response_mem                                 [0:ENTRY_COUNT-1];
  reg [            7:0] desc_opcode_mem                                   [0:ENTRY_COUNT-1];
  reg [           31:0] length_mem                                        [0:ENTRY_COUNT-1];
  reg [           63:0] laddr_mem                                         [0:ENTRY_COUNT-1];
  reg [           31:0] lkey_mem                                          [0:ENTRY_COUNT-1];
  reg [           63:0] raddr_mem                                         [0:ENTRY_COUNT-1];
  reg [           31:0] rkey_mem                                          [0:ENTRY_COUNT-1];
  reg [      SEQ_W-1:0] msg_id_mem                                        [0:ENTRY_COUNT-1];
  reg [           31:0] offset_mem                                        [0:ENTRY_COUNT-1];
  reg [           12:0] payload_mem                                       [0:ENTRY_COUNT-1];
  reg                   first_mem                                         [0:ENTRY_COUNT-1];
  reg                   last_mem                                          [0:ENTRY_COUNT-1];
  reg [           63:0] vaddr_mem                                         [0:ENTRY_COUNT-1];
  reg [           63:0] paddr_mem                                         [0:ENTRY_COUNT-1];
  reg [           63:0] paddr_next_mem                                    [0:ENTRY_COUNT-1];
  reg [`VTR_PAGE_W-1:0] page_mem                                          [0:ENTRY_COUNT-1];

  // HAZARD CHECK
  // A release waits until every earlier packet of its connection has
  // written back, so its requester snapshot sees that packet's update.
  reg                   hazard;
  always @* begin
    hazard = 1'b0;
    for (k = 0; k < ENTRY_COUNT; k = k + 1) begin
      if (live_reg[k] && conn_mem[k] == queue_conn) begin
        hazard = 1'b1;
      end
    end
  end

  // CONTEXT STORE PORT
  // The record update stage has priority. Responses come back in request
  // order, and a small queue remembers which stage asked for each one.
  wire                     update_ctx_valid;
  wire                     update_ctx_ready;
  wire [`VTR_CTX_OP_W-1:0] update_ctx_op;
  wire [            511:0] update_ctx_data;
  wire                     update_rsp_valid;
  wire                     update_rsp_ready;
  wire                     snap_ctx_valid;
  wire                     snap_ctx_take;
  wire                     snap_rsp_take;
  wire                     owner_push;
  reg  [              3:0] owner_reg;  // 1 for the update stage, oldest in bit 0
  reg  [              2:0] owner_count_reg;
  wire                     owner_head;
  wire                     ctx_take;
  wire                     rsp_take;

  reg  [              3:0] s_state_reg;
  reg  [      ENTRY_W-1:0] s_index_reg;
  wire [       CONN_W-1:0] s_conn;

  assign s_conn = conn_mem[s_index_reg];

  // A request offered to the store is held until taken, so the stage that
  // offered it keeps the port.
  reg  ctx_hold_reg;
  reg  hold_update_reg;
  wire select_update;

  assign snap_ctx_valid = (s_state_reg == S_CFG_REQ) || (s_state_reg == S_REQ_REQ);
  assign select_update = ctx_hold_reg ? hold_update_reg : update_ctx_valid;
  assign m_ctx_valid = (select_update ? update_ctx_valid : snap_ctx_valid) &&
      (owner_count_reg < 3'd4);
  assign m_ctx_op = select_update ? update_ctx_op : `VTR_CTX_OP_SNAPSHOT;
  assign m_ctx_rec = (!select_update && s_state_reg == S_CFG_REQ) ? `VTR_CTX_REC_CFG :
      `VTR_CTX_REC_REQ;
  assign m_ctx_conn = select_update ? conn_mem[oldest_ptr_reg] : s_conn;
  // A snapshot is answered whatever its generation, so it carries none.
  assign m_ctx_gen = select_update ? gen_mem[oldest_ptr_reg] : {`VTR_GEN_W{1'b0}};
  assign m_ctx_data = select_update ? update_ctx_data : 512'd0;
  assign ctx_take = m_ctx_valid && m_ctx_ready;
  assign update_ctx_ready = m_ctx_ready && select_update && (owner_count_reg < 3'd4);
  assign snap_ctx_take = ctx_take && !select_update;
  assign owner_push = ctx_take && (!select_update || update_ctx_op == `VTR_CTX_OP_LOCK);

  always @(posedge clk) begin
    if (rst) begin
      ctx_hold_reg <= 1'b0;
    end else begin
      ctx_hold_reg <= m_ctx_valid && !m_ctx_ready;
    end
    hold_update_reg <= select_update;
  end

  assign owner_head = owner_reg[0];
  assign update_rsp_valid = s_ctx_valid && (owner_count_reg != 3'd0) && owner_head;
  assign s_ctx_ready = (owner_count_reg != 3'd0) && (owner_head ? update_rsp_ready : 1'b1);
  assign rsp_take = s_ctx_valid && s_ctx_ready;
  assign snap_rsp_take = rsp_take && !owner_head;

  always @(posedge clk) begin
    if (rst) begin
      owner_count_reg <= 3'd0;
    end else begin
      owner_count_reg <= owner_count_reg + {2'd0, owner_push} - {2'd0, rsp_take};
    end
    if (rsp_take) begin
      owner_reg <= owner_reg >> 1;
      if (owner_push) begin
        owner_reg[owner_count_reg[1:0]-2'd1] <= select_update;
      end
    end else if (owner_push) begin
      owner_reg[owner_count_reg[1:0]] <= select_update;
    end
  end

  // SNAPSHOT AND CHOICE
  reg  [`VTR_CS_W-1:0] cfg_state_reg;
  reg                  wait_mode_reg;
  reg                  snap_second_reg;  // the requester snapshot is next
  reg  [          1:0] snap_pending_reg;
  reg  [    PSN_W-1:0] next_psn_reg;
  reg  [    PSN_W-1:0] una_psn_reg;
  reg  [ BITMAP_W-1:0] msg_start_reg;
  reg  [ BITMAP_W-1:0] holes_reg;
  reg  [    SEQ_W-1:0] tx_seq_reg;
  reg  [    SEQ_W-1:0] una_seq_reg;
  reg                  rnr_wait_reg;
  reg                  faulted_reg;
  reg                  cur_valid_reg;
  reg                  window_open_reg;
  reg                  has_hole_reg;
  reg  [          5:0] hole_index_reg;
  reg  [ BITMAP_W-1:0] start_below_reg;  // message starts in (0, hole]
  reg  [ BITMAP_W-1:0] live_holes_reg;

  wire [    PSN_W-1:0] outstanding;
  wire [ BITMAP_W-1:0] in_flight_mask;
  reg  [          5:0] lowest_hole;
  reg  [          6:0] start_count;
  wire                 choose_rtx;
  wire                 entry_free;
  wire                 s_done;
  reg  [          2:0] b_state_reg;
  reg  [  ENTRY_W-1:0] b_index_reg;
  wire                 b_accept;

  assign outstanding = next_psn_reg - una_psn_reg;
  assign in_flight_mask = (outstanding >= `VTR_WINDOW) ? {BITMAP_W{1'b1}} :
      ~({BITMAP_W{1'b1}} << outstanding[5:0]);

  always @* begin
    lowest_hole = 6'd0;
    for (k = BITMAP_W - 1; k >= 0; k = k - 1) begin
      if (live_holes_reg[k]) begin
        lowest_hole = k[5:0];
      end
    end
  end

  always @* begin
    start_count = 7'd0;
    for (k = 0; k < BITMAP_W; k = k + 1) begin
      start_count = start_count + {6'd0, start_below_reg[k]};
    end
  end

  assign choose_rtx = has_hole_reg && (!wait_mode_reg || !cur_valid_reg || !window_open_reg);
  assign entry_free = entries_used_reg < ENTRY_COUNT;
  assign queue_pop = (s_state_reg == S_IDLE) && queue_valid && ideal_valid && entry_free && !hazard;
  assign s_done = (s_state_reg == S_PASS) && b_accept;
  assign b_accept = b_state_reg == B_IDLE;

  always @(posedge clk) begin
    if (rst) begin
      s_state_reg      <= S_IDLE;
      snap_pending_reg <= 2'd0;
    end else begin
      snap_pending_reg <= snap_pending_reg + {1'b0, snap_ctx_take} - {1'b0, snap_rsp_take};
      case (s_state_reg)
        S_IDLE: begin
          if (queue_pop) begin
            s_state_reg <= S_CFG_REQ;
          end
        end
        S_CFG_REQ: begin
          if (snap_ctx_take) begin
            s_state_reg <= S_REQ_REQ;
          end
        end
        S_REQ_REQ: begin
          if (snap_ctx_take) begin
            s_state_reg <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (snap_rsp_take && snap_pending_reg == 2'd1 && snap_second_reg) begin
            s_state_reg <= S_DECIDE;
          end
        end
        S_DECIDE: begin
          s_state_reg <= S_LOCATE;
        end
        S_LOCATE: begin
          s_state_reg <= S_CHOOSE;
        end
        S_CHOOSE: begin
          s_state_reg <= S_PASS;
        end
        S_PASS: begin
          if (b_accept) begin
            s_state_reg <= S_IDLE;
          end
        end
        default: begin
          s_state_reg <= S_IDLE;
        end
      endcase
    end

    if (queue_pop) begin
      s_index_reg              <= alloc_ptr_reg;
      conn_mem[alloc_ptr_reg]  <= queue_conn;
      ideal_mem[alloc_ptr_reg] <= ideal_cycle;
      snap_second_reg          <= 1'b0;
    end

    if (snap_rsp_take && !snap_second_reg) begin
      snap_second_reg              <= 1'b1;
      cfg_state_reg                <= s_ctx_data[`VTR_CFG_STATE];
      wait_mode_reg                <= s_ctx_data[`VTR_CFG_RTX_MODE];
      gen_mem[s_index_reg]         <= s_ctx_data[`VTR_CFG_GEN];
      mtu_mem[s_index_reg]         <= s_ctx_data[`VTR_CFG_MTU];
      ipv6_mem[s_index_reg]        <= s_ctx_data[`VTR_CFG_IPV6];
      remote_conn_mem[s_index_reg] <= s_ctx_data[`VTR_CFG_REMOTE_CONN];
      remote_mac_mem[s_index_reg]  <= s_ctx_data[`VTR_CFG_REMOTE_MAC];
      sport_mem[s_index_reg]       <= s_ctx_data[`VTR_CFG_UDP_SPORT];
      remote_ip_mem[s_index_reg]   <= s_ctx_data[`VTR_CFG_REMOTE_IP];
    end

    if (snap_rsp_take && snap_second_reg) begin
      next_psn_reg                <= s_ctx_data[`VTR_REQ_NEXT_PSN];
      una_psn_reg                 <= s_ctx_data[`VTR_REQ_UNA_PSN];
      msg_start_reg               <= s_ctx_data[`VTR_REQ_MSG_START];
      holes_reg                   <= s_ctx_data[`VTR_REQ_HOLES];
      tx_seq_reg                  <= s_ctx_data[`VTR_REQ_TX_MSG_SEQ];
      una_seq_reg                 <= s_ctx_data[`VTR_REQ_UNA_MSG_SEQ];
      rnr_wait_reg                <= s_ctx_data[`VTR_REQ_RNR_WAIT];
      faulted_reg                 <= s_ctx_data[`VTR_REQ_FAULTED];
      cur_valid_reg               <= s_ctx_data[`VTR_REQ_CUR_VALID];
      cur_offset_mem[s_index_reg] <= s_ctx_data[`VTR_REQ_CUR_OFFSET];
      send_seq_mem[s_index_reg]   <= s_ctx_data[`VTR_REQ_SEND_SEQ];
      read_seq_mem[s_index_reg]   <= s_ctx_data[`VTR_REQ_READ_SEQ];
    end

    if (s_state_reg == S_DECIDE) begin
      window_open_reg <= outstanding < `VTR_WINDOW;
      live_holes_reg  <= holes_reg & in_flight_mask;
    end

    if (s_state_reg == S_LOCATE) begin
      has_hole_reg <= |live_holes_reg;
      hole_index_reg <= lowest_hole;
      start_below_reg <= msg_start_reg & ~{{(BITMAP_W - 1) {1'b0}}, 1'b1} &
          (~({BITMAP_W{1'b1}} << lowest_hole) | ({{(BITMAP_W - 1) {1'b0}}, 1'b1} << lowest_hole));
    end

    // A connection that is not ready, has faulted, waits for RNR, or has
    // neither a hole to resend nor an open window sends nothing.
    if (s_state_reg == S_CHOOSE) begin
      kind_mem[s_index_reg] <= (cfg_state_reg != `VTR_CS_READY) || faulted_reg || rnr_wait_reg ||
          (!choose_rtx && !window_open_reg) ? KIND_FINISH : KIND_SEND;
      more_mem[s_index_reg] <= 1'b0;
      rtx_mem[s_index_reg] <= choose_rtx;
      take_mem[s_index_reg] <= !choose_rtx && !cur_valid_reg;
      if (choose_rtx) begin
        psn_mem[s_index_reg] <= una_psn_reg + {18'd0, hole_index_reg};
        seq_mem[s_index_reg] <= una_seq_reg + {9'd0, start_count};
      end else begin
        psn_mem[s_index_reg] <= next_psn_reg;
        seq_mem[s_index_reg] <= cur_valid_reg ? tx_seq_reg - 1'b1 : tx_seq_reg;
      end
    end
  end

  // DESCRIPTOR AND SIZES
  reg  [        1:0] c_state_reg;
  reg  [ENTRY_W-1:0] c_index_reg;
  wire               c_accept;
  wire               b_read_request;
  wire [       13:0] b_mtu_bytes;
  reg  [       31:0] b_remaining_reg;
  wire [       31:0] b_offset;
  wire [       31:0] b_length;
  wire               b_rtx;

  assign c_accept = c_state_reg == C_IDLE;
  assign b_read_request = !read_response_mem[b_index_reg] &&
      (desc_opcode_mem[b_index_reg] == `VTR_SDESC_OP_READ);
  assign b_mtu_bytes = 14'd1024 << mtu_mem[b_index_reg];
  assign b_offset = offset_mem[b_index_reg];
  assign b_length = length_mem[b_index_reg];
  assign b_rtx = rtx_mem[b_index_reg];

  always @(posedge clk) begin
    if (rst) begin
      b_state_reg <= B_IDLE;
    end else begin
      case (b_state_reg)
        B_IDLE: begin
          if (s_state_reg == S_PASS) begin
            b_state_reg <= (kind_mem[s_index_reg] == KIND_SEND) ? B_REQ : B_PASS;
          end
        end
        B_REQ: begin
          if (m_desc_ready) begin
            b_state_reg <= B_WAIT;
          end
        end
        B_WAIT: begin
          if (s_desc_valid) begin
            b_state_reg <= s_desc_hit ? B_OFFSET : B_PASS;
          end
        end
        B_OFFSET: begin
          b_state_reg <= B_REMAIN;
        end
        B_REMAIN: begin
          b_state_reg <= B_PASS;
        end
        B_PASS: begin
          if (c_accept) begin
            b_state_reg <= B_IDLE;
          end
        end
        default: begin
          b_state_reg <= B_IDLE;
        end
      endcase
    end

    if (s_done) begin
      b_index_reg <= s_index_reg;
    end

    if (b_state_reg == B_WAIT && s_desc_valid) begin
      if (!s_desc_hit) begin
        kind_mem[b_index_reg] <= KIND_FINISH;
        more_mem[b_index_reg] <= b_rtx;
      end
      read_response_mem[b_index_reg] <= s_desc_read_response;
      desc_opcode_mem[b_index_reg]   <= s_desc_opcode;
      length_mem[b_index_reg]        <= s_desc_length;
      laddr_mem[b_index_reg]         <= s_desc_laddr;
      lkey_mem[b_index_reg]          <= s_desc_lkey;
      raddr_mem[b_index_reg]         <= s_desc_raddr;
      rkey_mem[b_index_reg]          <= s_desc_rkey;
      msg_id_mem[b_index_reg]        <= s_desc_msg_id;
      if (b_rtx) begin
        offset_mem[b_index_reg] <= {8'd0, psn_mem[b_index_reg] - s_desc_first_psn} <<
            ({2'b00, mtu_mem[b_index_reg]} + 4'd10);
      end else begin
        offset_mem[b_index_reg] <= take_mem[b_index_reg] ? 32'd0 : cur_offset_mem[b_index_reg];
      end
    end

    if (b_state_reg == B_OFFSET) begin
      b_remaining_reg <= b_read_request ? 32'd0 : b_length - b_offset;
      vaddr_mem[b_index_reg] <= laddr_mem[b_index_reg] + {32'd0, b_offset};
      first_mem[b_index_reg] <= b_offset == 32'd0;
    end

    if (b_state_reg == B_REMAIN) begin
      payload_mem[b_index_reg] <= (b_remaining_reg > {18'd0, b_mtu_bytes}) ?
          b_mtu_bytes[12:0] : b_remaining_reg[12:0];
      last_mem[b_index_reg] <= b_remaining_reg <= {18'd0, b_mtu_bytes};
    end
  end

  assign m_desc_valid = b_state_reg == B_REQ;
  assign m_desc_conn = conn_mem[b_index_reg];
  assign m_desc_gen = gen_mem[b_index_reg];
  assign m_desc_seq = seq_mem[b_index_reg];
  assign m_desc_take = take_mem[b_index_reg];
  assign m_desc_first_psn = psn_mem[b_index_reg];
  assign m_desc_send_seq = send_seq_mem[b_index_reg];
  assign m_desc_read_seq = read_seq_mem[b_index_reg];
  assign s_desc_ready = b_state_reg == B_WAIT;

  // TRANSLATION
  wire b_done;
  wire c_needs_check;
  wire update_accept;

  assign b_done = (b_state_reg == B_PASS) && c_accept;
  assign c_needs_check = (kind_mem[b_index_reg] == KIND_SEND) && (payload_mem[b_index_reg] != 13'd0);

  always @(posedge clk) begin
    if (rst) begin
      c_state_reg <= C_IDLE;
    end else begin
      case (c_state_reg)
        C_IDLE: begin
          if (b_state_reg == B_PASS) begin
            c_state_reg <= c_needs_check ? C_REQ : C_PASS;
          end
        end
        C_REQ: begin
          if (m_txck_ready) begin
            c_state_reg <= C_WAIT;
          end
        end
        C_WAIT: begin
          if (s_txck_valid) begin
            c_state_reg <= C_PASS;
          end
        end
        C_PASS: begin
          if (update_accept) begin
            c_state_reg <= C_IDLE;
          end
        end
        default: begin
          c_state_reg <= C_IDLE;
        end
      endcase
    end

    if (b_done) begin
      c_index_reg                 <= b_index_reg;
      paddr_mem[b_index_reg]      <= 64'd0;
      host_error_mem[b_index_reg] <= 1'b0;
      paddr_next_mem[b_index_reg] <= 64'd0;
      page_mem[b_index_reg]       <= `VTR_PAGE_4K;
    end

    if (c_state_reg == C_WAIT && s_txck_valid) begin
      if (!s_txck_ok) begin
        kind_mem[c_index_reg] <= KIND_FAULT;
      end
      host_error_mem[c_index_reg] <= !s_txck_ok && s_txck_error;
      paddr_mem[c_index_reg]      <= s_txck_paddr;
      paddr_next_mem[c_index_reg] <= s_txck_paddr_next;
      page_mem[c_index_reg]       <= s_txck_page;
    end
  end

  assign m_txck_valid = c_state_reg == C_REQ;
  assign m_fault_host = host_error_mem[oldest_ptr_reg];
  assign m_txck_conn = conn_mem[c_index_reg];
  assign m_txck_gen = gen_mem[c_index_reg];
  assign m_txck_key = lkey_mem[c_index_reg];
  assign m_txck_vaddr = vaddr_mem[c_index_reg];
  assign m_txck_len = payload_mem[c_index_reg];
  assign m_txck_remote = read_response_mem[c_index_reg];
  assign s_txck_ready = c_state_reg == C_WAIT;

  // RECORD UPDATE AND OUTPUT
  wire update_written;  // writeback or release of the oldest entry taken
  wire update_done;  // oldest entry finished

  vtr_tx_update #(
      .CONN_W(CONN_W)
  ) u_update (
      .clk                (clk),
      .rst                (rst),
      .local_mac          (local_mac),
      .local_ip4          (local_ip4),
      .local_ip6          (local_ip6),
      .udp_port           (udp_port),
      .s_valid            (c_state_reg == C_PASS),
      .s_ready            (update_accept),
      .kind               (kind_mem[oldest_ptr_reg]),
      .more               (more_mem[oldest_ptr_reg]),
      .conn               (conn_mem[oldest_ptr_reg]),
      .gen                (gen_mem[oldest_ptr_reg]),
      .ideal              (ideal_mem[oldest_ptr_reg]),
      .ipv6               (ipv6_mem[oldest_ptr_reg]),
      .remote_conn        (remote_conn_mem[oldest_ptr_reg]),
      .remote_mac         (remote_mac_mem[oldest_ptr_reg]),
      .sport              (sport_mem[oldest_ptr_reg]),
      .remote_ip          (remote_ip_mem[oldest_ptr_reg]),
      .rtx                (rtx_mem[oldest_ptr_reg]),
      .take               (take_mem[oldest_ptr_reg]),
      .psn                (psn_mem[oldest_ptr_reg]),
      .seq                (seq_mem[oldest_ptr_reg]),
      .read_response      (read_response_mem[oldest_ptr_reg]),
      .desc_opcode        (desc_opcode_mem[oldest_ptr_reg]),
      .length             (length_mem[oldest_ptr_reg]),
      .laddr              (laddr_mem[oldest_ptr_reg]),
      .lkey               (lkey_mem[oldest_ptr_reg]),
      .raddr              (raddr_mem[oldest_ptr_reg]),
      .rkey               (rkey_mem[oldest_ptr_reg]),
      .msg_id             (msg_id_mem[oldest_ptr_reg]),
      .offset             (offset_mem[oldest_ptr_reg]),
      .payload            (payload_mem[oldest_ptr_reg]),
      .first              (first_mem[oldest_ptr_reg]),
      .last               (last_mem[oldest_ptr_reg]),
      .vaddr              (vaddr_mem[oldest_ptr_reg][20:0]),
      .paddr              (paddr_mem[oldest_ptr_reg]),
      .paddr_next         (paddr_next_mem[oldest_ptr_reg]),
      .page               (page_mem[oldest_ptr_reg]),
      .m_ctx_valid        (update_ctx_valid),
      .m_ctx_ready        (update_ctx_ready),
      .m_ctx_op           (update_ctx_op),
      .m_ctx_data         (update_ctx_data),
      .s_ctx_valid        (update_rsp_valid),
      .s_ctx_ready        (update_rsp_ready),
      .s_ctx_data         (s_ctx_data),
      .s_ctx_mismatch     (s_ctx_mismatch),
      .written            (update_written),
      .done               (update_done),
      .m_report_valid     (m_report_valid),
      .m_report_ready     (m_report_ready),
      .m_report_conn      (m_report_conn),
      .m_report_bytes     (m_report_bytes),
      .m_report_more      (m_report_more),
      .m_arm_valid        (m_arm_valid),
      .m_arm_ready        (m_arm_ready),
      .m_arm_conn         (m_arm_conn),
      .m_fault_valid      (m_fault_valid),
      .m_fault_ready      (m_fault_ready),
      .m_fault_conn       (m_fault_conn),
      .m_fault_gen        (m_fault_gen),
      .m_fault_seq        (m_fault_seq),
      .m_pkt_valid        (m_pkt_valid),
      .m_pkt_ready        (m_pkt_ready),
      .m_pkt_header       (m_pkt_header),
      .m_pkt_header_bytes (m_pkt_header_bytes),
      .m_pkt_payload_bytes(m_pkt_payload_bytes),
      .m_pkt_vaddr        (m_pkt_vaddr),
      .m_pkt_paddr        (m_pkt_paddr),
      .m_pkt_paddr_next   (m_pkt_paddr_next),
      .m_pkt_page         (m_pkt_page),
      .m_pkt_conn         (m_pkt_conn),
      .m_pkt_gen          (m_pkt_gen),
      .m_pkt_seq          (m_pkt_seq),
      .m_pkt_rtx          (m_pkt_rtx),
      .m_pkt_ideal        (m_pkt_ideal)
  );

  // ENTRY BOOKKEEPING
  always @(posedge clk) begin
    if (rst) begin
      alloc_ptr_reg    <= {ENTRY_W{1'b0}};
      oldest_ptr_reg   <= {ENTRY_W{1'b0}};
      entries_used_reg <= {(ENTRY_W + 1) {1'b0}};
      live_reg         <= {ENTRY_COUNT{1'b0}};
    end else begin
      if (queue_pop) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (update_done) begin
        oldest_ptr_reg <= oldest_ptr_reg + 1'b1;
      end
      entries_used_reg <= entries_used_reg + {{ENTRY_W{1'b0}}, queue_pop} -
          {{ENTRY_W{1'b0}}, update_done};
      for (k = 0; k < ENTRY_COUNT; k = k + 1) begin
        if (queue_pop && alloc_ptr_reg == k[ENTRY_W-1:0]) begin
          live_reg[k] <= 1'b1;
        end else if ((update_written || update_done) && oldest_ptr_reg == k[ENTRY_W-1:0]) begin
          live_reg[k] <= 1'b0;
        end
      end
    end
  end

endmodule

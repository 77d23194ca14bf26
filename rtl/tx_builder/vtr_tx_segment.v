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
    input  wire [      15:0] s_ideal_late,     // release lateness
    output wire              m_report_valid,
    input  wire              m_report_ready,
    output wire [CONN_W-1:0] m_report_conn,
    output wire [      15:0] m_report_bytes,
    output wire              m_report_more,
    output wire [      15:0] m_report_late,

    // Context store client
    output wire                      m_ctx_valid,
    input  wire                      m_ctx_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_rec,
    output wire [        CONN_W-1:0] m_ctx_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_gen,
    output wire [             511:0] m_ctx_data,
    output wire                      m_ctx_write_valid,
    input  wire                      m_ctx_write_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_write_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_write_rec,
    output wire [        CONN_W-1:0] m_ctx_write_conn,
    output wire [             511:0] m_ctx_write_data,
    input  wire                      s_ctx_valid,
    output wire                      s_ctx_ready,
    input  wire [             511:0] s_ctx_data,
    input  wire                      s_ctx_mismatch,

    // Context store client for snapshots
    output wire                      m_snap_valid,
    input  wire                      m_snap_ready,
    output wire [`VTR_CTX_REC_W-1:0] m_snap_rec,
    output wire [        CONN_W-1:0] m_snap_conn,
    input  wire                      s_snap_valid,
    output wire                      s_snap_ready,
    input  wire [             511:0] s_snap_data,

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
    output wire [              39:0] m_pkt_ideal,
    output wire [               3:0] pkt_held_count        // written back, not yet taken
);

  localparam BITMAP_W = `VTR_BITMAP_W;
  localparam PSN_W = `VTR_PSN_W;
  localparam SEQ_W = `VTR_MSG_SEQ_W;

  localparam ENTRY_COUNT = 16;  // packets between release queue and report
  localparam ENTRY_W = 4;
  localparam PTR_W = ENTRY_W + 1;  // entry pointers with a wrap bit
  localparam PAIR_DEPTH = 16;  // releases whose departure has not arrived
  localparam PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);
  // One release for each of 1,024 connections, the paced population of the
  // pacing target. The pacer releases a connection again only after its
  // report, so with that many connections paced no release is refused.
  localparam RELEASE_DEPTH = (CONN_W < 10) ? (1 << CONN_W) : 1024;
  localparam QUEUED_W = $clog2(RELEASE_DEPTH + 1);
  localparam [QUEUED_W-1:0] RELEASE_LIMIT = RELEASE_DEPTH[QUEUED_W-1:0];
  localparam [PAIR_COUNT_W-1:0] PAIR_LIMIT = PAIR_DEPTH[PAIR_COUNT_W-1:0];

  localparam [1:0] KIND_SEND = 2'd0;
  localparam [1:0] KIND_FINISH = 2'd1;


  integer                    k;

  // RELEASE INTAKE
  // A release is taken whenever the release queue has room. Packets that are
  // set up wait for staging space in the packet queue, so the pacer gets its
  // report without waiting for payload or for the stream.
  wire                       release_take;
  wire                       release_direct;  // taken straight into a set-up entry
  wire                       pair_ready_unused;
  wire                       pair_valid_unused;
  wire                       pair_direct;
  wire    [     ENTRY_W-1:0] pair_entry;
  wire    [      CONN_W-1:0] pair_conn;
  wire    [PAIR_COUNT_W-1:0] pair_count;
  wire                       queue_ready_unused;
  wire                       queue_valid;
  wire    [      CONN_W-1:0] queue_conn;
  wire    [            39:0] ideal_cycle;
  wire    [            15:0] release_late;
  wire                       queue_pop;
  wire                       alloc_take;
  reg                        direct_hazard;
  wire                       entry_free;
  wire    [     ENTRY_W-1:0] alloc_index;
  reg     [    QUEUED_W-1:0] queued_reg;  // releases in both queues

  assign s_release_ready = ready_to_run && (pair_count < PAIR_LIMIT) &&
      (queued_reg < RELEASE_LIMIT);
  assign release_take = s_release_valid && s_release_ready;

  // A release goes straight to a set-up entry when no earlier release
  // waits, so its report does not wait for its departure or for the
  // release queue. Its departure is written to the entry when it arrives.
  assign release_direct = release_take && (queued_reg == {QUEUED_W{1'b0}}) && entry_free &&
      !direct_hazard;

  always @(posedge clk) begin
    if (rst) begin
      queued_reg <= {QUEUED_W{1'b0}};
    end else begin
      queued_reg <= queued_reg + {{(QUEUED_W - 1) {1'b0}}, release_take && !release_direct} -
          {{(QUEUED_W - 1) {1'b0}}, queue_pop};
    end
  end

  // The pacer reports each departure a few cycles after its release, in
  // release order, so each departure pairs with the oldest waiting release.
  vtr_fifo #(
      .WIDTH  (1 + ENTRY_W + CONN_W),
      .DEPTH  (PAIR_DEPTH),
      .STORAGE("FLOP")
  ) u_pair_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (release_take),
      .s_ready    (pair_ready_unused),
      .s_data     ({release_direct, alloc_index, s_release_conn}),
      .m_valid    (pair_valid_unused),
      .m_ready    (s_ideal_valid),
      .m_data     ({pair_direct, pair_entry, pair_conn}),
      .count      (pair_count),
      .almost_full()
  );

  // Releases with their departures wait here for a set-up entry. The count
  // of both queues keeps a departure from finding this one full.
  vtr_fifo #(
      .WIDTH  (CONN_W + 40 + 16),
      .DEPTH  (RELEASE_DEPTH),
      .STORAGE("RAM")
  ) u_release_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_ideal_valid && !pair_direct),
      .s_ready    (queue_ready_unused),
      .s_data     ({pair_conn, s_ideal_cycle, s_ideal_late}),
      .m_valid    (queue_valid),
      .m_ready    (queue_pop),
      .m_data     ({queue_conn, ideal_cycle, release_late}),
      .count      (),
      .almost_full()
  );

  // PACKET ENTRIES
  // Each packet in setup owns an entry from the snapshot to its report. The
  // stages fill its fields in turn and hand on the entry index, in order.
  reg  [      PTR_W-1:0] alloc_ptr_reg;
  reg  [      PTR_W-1:0] oldest_ptr_reg;
  wire [    ENTRY_W-1:0] oldest_index;
  reg  [      ENTRY_W:0] entries_used_reg;
  reg  [ENTRY_COUNT-1:0] live_reg;  // writeback of the entry still to come
  reg  [ENTRY_COUNT-1:0] ideal_known_reg;

  reg  [     CONN_W-1:0] conn_mem                                          [0:ENTRY_COUNT-1];
  reg  [           39:0] ideal_mem                                         [0:ENTRY_COUNT-1];
  reg  [           15:0] late_mem                                          [0:ENTRY_COUNT-1];
  reg  [            1:0] kind_mem                                          [0:ENTRY_COUNT-1];
  reg                    host_error_mem                                    [0:ENTRY_COUNT-1];
  reg  [ENTRY_COUNT-1:0] miss_mem;  // descriptor lookup missed
  reg  [ENTRY_COUNT-1:0] more_mem;  // work remains after the packet
  reg  [ENTRY_COUNT-1:0] refused_mem;  // transmit check refused
  reg  [ `VTR_GEN_W-1:0] gen_mem                                           [0:ENTRY_COUNT-1];
  reg  [ `VTR_MTU_W-1:0] mtu_mem                                           [0:ENTRY_COUNT-1];
  reg                    ipv6_mem                                          [0:ENTRY_COUNT-1];
  reg  [           23:0] remote_conn_mem                                   [0:ENTRY_COUNT-1];
  reg  [           47:0] remote_mac_mem                                    [0:ENTRY_COUNT-1];
  reg  [           15:0] sport_mem                                         [0:ENTRY_COUNT-1];
  reg  [          127:0] remote_ip_mem                                     [0:ENTRY_COUNT-1];
  reg                    rtx_mem                                           [0:ENTRY_COUNT-1];
  reg                    take_mem                                          [0:ENTRY_COUNT-1];
  reg  [      PSN_W-1:0] psn_mem                                           [0:ENTRY_COUNT-1];
  reg  [      SEQ_W-1:0] seq_mem                                           [0:ENTRY_COUNT-1];
  reg  [           31:0] cur_offset_mem                                    [0:ENTRY_COUNT-1];
  reg  [      SEQ_W-1:0] send_seq_mem                                      [0:ENTRY_COUNT-1];
  reg  [      SEQ_W-1:0] read_seq_mem                                      [0:ENTRY_COUNT-1];
  reg                    read_response_mem                                 [0:ENTRY_COUNT-1];
  reg  [            7:0] desc_opcode_mem                                   [0:ENTRY_COUNT-1];
  reg  [           31:0] length_mem                                        [0:ENTRY_COUNT-1];
  reg  [           63:0] laddr_mem                                         [0:ENTRY_COUNT-1];
  reg  [           31:0] lkey_mem                                          [0:ENTRY_COUNT-1];
  reg  [           63:0] raddr_mem                                         [0:ENTRY_COUNT-1];
  reg  [           31:0] rkey_mem                                          [0:ENTRY_COUNT-1];
  reg  [      SEQ_W-1:0] msg_id_mem                                        [0:ENTRY_COUNT-1];
  reg  [           31:0] offset_mem                                        [0:ENTRY_COUNT-1];
  reg  [           12:0] payload_mem                                       [0:ENTRY_COUNT-1];
  reg                    first_mem                                         [0:ENTRY_COUNT-1];
  reg                    last_mem                                          [0:ENTRY_COUNT-1];
  reg  [           63:0] vaddr_mem                                         [0:ENTRY_COUNT-1];
  reg  [           63:0] paddr_mem                                         [0:ENTRY_COUNT-1];
  reg  [           63:0] paddr_next_mem                                    [0:ENTRY_COUNT-1];
  reg  [`VTR_PAGE_W-1:0] page_mem                                          [0:ENTRY_COUNT-1];

  assign alloc_index  = alloc_ptr_reg[ENTRY_W-1:0];
  assign oldest_index = oldest_ptr_reg[ENTRY_W-1:0];

  // HAZARD CHECK
  // A release waits until every earlier packet of its connection has
  // written back, so its requester snapshot sees that packet's update.
  reg hazard;
  always @* begin
    hazard = 1'b0;
    direct_hazard = 1'b0;
    for (k = 0; k < ENTRY_COUNT; k = k + 1) begin
      if (live_reg[k] && conn_mem[k] == queue_conn) begin
        hazard = 1'b1;
      end
      if (live_reg[k] && conn_mem[k] == s_release_conn) begin
        direct_hazard = 1'b1;
      end
    end
  end

  // CONTEXT STORE PORTS
  // The record update has the record port to itself, so a lock that parks
  // in the store never holds up a snapshot. Snapshots ask on a port of
  // their own, whose answers come back in request order.
  wire                     update_ctx_valid;
  wire                     update_ctx_ready;
  wire [`VTR_CTX_OP_W-1:0] update_ctx_op;
  wire [      ENTRY_W-1:0] update_ctx_index;
  wire [            511:0] update_ctx_data;
  wire                     update_rsp_valid;
  wire                     update_rsp_ready;
  wire                     snap_ctx_valid;
  wire                     snap_ctx_take;
  wire                     snap_rsp_take;

  wire [       CONN_W-1:0] s_conn;
  reg  [        PTR_W-1:0] snap_ask_ptr_reg;
  reg                      snap_ask_second_reg;  // the requester snapshot is next

  assign m_ctx_valid = update_ctx_valid;
  assign update_ctx_ready = m_ctx_ready;
  assign m_ctx_op = update_ctx_op;
  assign m_ctx_rec = `VTR_CTX_REC_REQ;
  assign m_ctx_conn = conn_mem[update_ctx_index];
  assign m_ctx_gen = gen_mem[update_ctx_index];
  assign m_ctx_data = update_ctx_data;
  assign update_rsp_valid = s_ctx_valid;
  assign s_ctx_ready = update_rsp_ready;

  // A requester snapshot is offered only while the update offers nothing at
  // either port, because the lock loop takes one packet every three cycles
  // only if each lock is taken in the cycle it is offered. A configuration snapshot goes
  // to the store's own configuration pipeline and is not held back. A
  // snapshot already offered stays offered.
  // A snapshot is answered whatever its generation, so it carries none.
  reg snap_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      snap_held_reg <= 1'b0;
    end else begin
      snap_held_reg <= m_snap_valid && !m_snap_ready;
    end
  end

  assign m_snap_valid = snap_ctx_valid && (snap_held_reg || !snap_ask_second_reg ||
      !(update_ctx_valid || m_ctx_write_valid));
  assign m_snap_rec = snap_ask_second_reg ? `VTR_CTX_REC_REQ : `VTR_CTX_REC_CFG;
  assign m_snap_conn = s_conn;
  assign snap_ctx_take = m_snap_valid && m_snap_ready;
  assign s_snap_ready = 1'b1;
  assign snap_rsp_take = s_snap_valid;

  // SNAPSHOT REQUESTS
  // Each entry asks for its configuration snapshot and then its requester
  // snapshot, and the next entry may ask before the answers return.
  wire [ENTRY_W-1:0] snap_ask_index;

  assign snap_ask_index = snap_ask_ptr_reg[ENTRY_W-1:0];
  assign snap_ctx_valid = snap_ask_ptr_reg != alloc_ptr_reg;
  assign s_conn = conn_mem[snap_ask_index];

  always @(posedge clk) begin
    if (rst) begin
      snap_ask_ptr_reg    <= {PTR_W{1'b0}};
      snap_ask_second_reg <= 1'b0;
    end else if (snap_ctx_take) begin
      snap_ask_second_reg <= !snap_ask_second_reg;
      if (snap_ask_second_reg) begin
        snap_ask_ptr_reg <= snap_ask_ptr_reg + 1'b1;
      end
    end
  end

  // SNAPSHOT ANSWERS
  // Answers come back in request order, the configuration first. The
  // configuration is held until the requester snapshot of the same entry
  // arrives and both enter the choice pipeline together.
  reg  [  PTR_W-1:0] snap_answer_ptr_reg;
  reg                snap_answer_second_reg;
  wire [ENTRY_W-1:0] snap_answer_index;
  reg                cfg_ready_reg;
  reg                cfg_wait_mode_reg;

  assign snap_answer_index = snap_answer_ptr_reg[ENTRY_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      snap_answer_ptr_reg    <= {PTR_W{1'b0}};
      snap_answer_second_reg <= 1'b0;
    end else if (snap_rsp_take) begin
      snap_answer_second_reg <= !snap_answer_second_reg;
      if (snap_answer_second_reg) begin
        snap_answer_ptr_reg <= snap_answer_ptr_reg + 1'b1;
      end
    end

    if (snap_rsp_take && !snap_answer_second_reg) begin
      cfg_ready_reg                      <= s_snap_data[`VTR_CFG_STATE] == `VTR_CS_READY;
      cfg_wait_mode_reg                  <= s_snap_data[`VTR_CFG_RTX_MODE];
      gen_mem[snap_answer_index]         <= s_snap_data[`VTR_CFG_GEN];
      mtu_mem[snap_answer_index]         <= s_snap_data[`VTR_CFG_MTU];
      ipv6_mem[snap_answer_index]        <= s_snap_data[`VTR_CFG_IPV6];
      remote_conn_mem[snap_answer_index] <= s_snap_data[`VTR_CFG_REMOTE_CONN];
      remote_mac_mem[snap_answer_index]  <= s_snap_data[`VTR_CFG_REMOTE_MAC];
      sport_mem[snap_answer_index]       <= s_snap_data[`VTR_CFG_UDP_SPORT];
      remote_ip_mem[snap_answer_index]   <= s_snap_data[`VTR_CFG_REMOTE_IP];
    end

    if (snap_rsp_take && snap_answer_second_reg) begin
      cur_offset_mem[snap_answer_index] <= s_snap_data[`VTR_REQ_CUR_OFFSET];
      send_seq_mem[snap_answer_index]   <= s_snap_data[`VTR_REQ_SEND_SEQ];
      read_seq_mem[snap_answer_index]   <= s_snap_data[`VTR_REQ_READ_SEQ];
    end
  end

  // CHOICE PIPELINE
  // Three stages, one entry a cycle: window and live holes, lowest hole and
  // the message starts below it, then the packet choice.
  reg                 window_valid_reg;
  reg  [ ENTRY_W-1:0] window_index_reg;
  reg                 window_send_ok_reg;  // ready, not faulted, no RNR wait
  reg                 window_wait_mode_reg;
  reg                 window_cur_valid_reg;
  reg  [   PSN_W-1:0] window_next_psn_reg;
  reg  [   PSN_W-1:0] window_una_psn_reg;
  reg  [BITMAP_W-1:0] window_msg_start_reg;
  reg  [BITMAP_W-1:0] window_holes_reg;
  reg  [   SEQ_W-1:0] window_tx_seq_reg;
  reg  [   SEQ_W-1:0] window_una_seq_reg;

  reg                 locate_valid_reg;
  reg  [ ENTRY_W-1:0] locate_index_reg;
  reg                 locate_send_ok_reg;
  reg                 locate_wait_mode_reg;
  reg                 locate_cur_valid_reg;
  reg  [   PSN_W-1:0] locate_next_psn_reg;
  reg  [   PSN_W-1:0] locate_una_psn_reg;
  reg  [BITMAP_W-1:0] locate_msg_start_reg;
  reg  [   SEQ_W-1:0] locate_tx_seq_reg;
  reg  [   SEQ_W-1:0] locate_una_seq_reg;
  reg                 locate_window_open_reg;
  reg  [BITMAP_W-1:0] live_holes_reg;

  reg                 choose_valid_reg;
  reg  [ ENTRY_W-1:0] choose_index_reg;
  reg                 choose_send_ok_reg;
  reg                 choose_wait_mode_reg;
  reg                 choose_cur_valid_reg;
  reg  [   PSN_W-1:0] choose_next_psn_reg;
  reg  [   PSN_W-1:0] choose_una_psn_reg;
  reg  [   SEQ_W-1:0] choose_tx_seq_reg;
  reg  [   SEQ_W-1:0] choose_una_seq_reg;
  reg                 choose_window_open_reg;
  reg                 has_hole_reg;
  reg                 more_holes_reg;  // a live hole besides the lowest
  reg  [         5:0] hole_index_reg;
  reg  [BITMAP_W-1:0] start_below_reg;  // message starts in (0, hole]

  wire [   PSN_W-1:0] outstanding;
  wire [BITMAP_W-1:0] in_flight_mask;
  reg  [         5:0] lowest_hole;
  reg  [         6:0] start_count;
  wire                choose_rtx;
  wire                s_done;

  assign outstanding = window_next_psn_reg - window_una_psn_reg;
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

  assign choose_rtx = has_hole_reg && (!choose_wait_mode_reg || !choose_cur_valid_reg ||
      !choose_window_open_reg);
  assign entry_free = entries_used_reg < ENTRY_COUNT;
  assign queue_pop = queue_valid && entry_free && !hazard;
  assign alloc_take = queue_pop || release_direct;
  assign s_done = choose_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      window_valid_reg <= 1'b0;
      locate_valid_reg <= 1'b0;
      choose_valid_reg <= 1'b0;
    end else begin
      window_valid_reg <= snap_rsp_take && snap_answer_second_reg;
      locate_valid_reg <= window_valid_reg;
      choose_valid_reg <= locate_valid_reg;
    end

    if (queue_pop) begin
      conn_mem[alloc_index]  <= queue_conn;
      ideal_mem[alloc_index] <= ideal_cycle;
      late_mem[alloc_index]  <= release_late;
    end
    if (release_direct) begin
      conn_mem[alloc_index] <= s_release_conn;
    end
    if (s_ideal_valid && pair_direct) begin
      ideal_mem[pair_entry] <= s_ideal_cycle;
      late_mem[pair_entry]  <= s_ideal_late;
    end

    // A connection that is not ready, has faulted or waits for RNR sends
    // nothing.
    window_index_reg <= snap_answer_index;
    window_send_ok_reg   <= cfg_ready_reg && !s_snap_data[`VTR_REQ_FAULTED] &&
        !s_snap_data[`VTR_REQ_RNR_WAIT];
    window_wait_mode_reg <= cfg_wait_mode_reg;
    window_cur_valid_reg <= s_snap_data[`VTR_REQ_CUR_VALID];
    window_next_psn_reg <= s_snap_data[`VTR_REQ_NEXT_PSN];
    window_una_psn_reg <= s_snap_data[`VTR_REQ_UNA_PSN];
    window_msg_start_reg <= s_snap_data[`VTR_REQ_MSG_START];
    window_holes_reg <= s_snap_data[`VTR_REQ_HOLES];
    window_tx_seq_reg <= s_snap_data[`VTR_REQ_TX_MSG_SEQ];
    window_una_seq_reg <= s_snap_data[`VTR_REQ_UNA_MSG_SEQ];

    locate_index_reg <= window_index_reg;
    locate_send_ok_reg <= window_send_ok_reg;
    locate_wait_mode_reg <= window_wait_mode_reg;
    locate_cur_valid_reg <= window_cur_valid_reg;
    locate_next_psn_reg <= window_next_psn_reg;
    locate_una_psn_reg <= window_una_psn_reg;
    locate_msg_start_reg <= window_msg_start_reg;
    locate_tx_seq_reg <= window_tx_seq_reg;
    locate_una_seq_reg <= window_una_seq_reg;
    locate_window_open_reg <= outstanding < `VTR_WINDOW;
    live_holes_reg <= window_holes_reg & in_flight_mask;

    choose_index_reg <= locate_index_reg;
    choose_send_ok_reg <= locate_send_ok_reg;
    choose_wait_mode_reg <= locate_wait_mode_reg;
    choose_cur_valid_reg <= locate_cur_valid_reg;
    choose_next_psn_reg <= locate_next_psn_reg;
    choose_una_psn_reg <= locate_una_psn_reg;
    choose_tx_seq_reg <= locate_tx_seq_reg;
    choose_una_seq_reg <= locate_una_seq_reg;
    choose_window_open_reg <= locate_window_open_reg;
    has_hole_reg <= |live_holes_reg;
    more_holes_reg <= |(live_holes_reg & (live_holes_reg - 1'b1));
    hole_index_reg <= lowest_hole;
    start_below_reg        <= locate_msg_start_reg & ~{{(BITMAP_W - 1) {1'b0}}, 1'b1} &
        (~({BITMAP_W{1'b1}} << lowest_hole) | ({{(BITMAP_W - 1) {1'b0}}, 1'b1} << lowest_hole));

    // Neither a hole to resend nor an open window also sends nothing.
    if (choose_valid_reg) begin
      kind_mem[choose_index_reg] <= (!choose_send_ok_reg || (!choose_rtx &&
          !choose_window_open_reg)) ? KIND_FINISH : KIND_SEND;
      rtx_mem[choose_index_reg] <= choose_rtx;
      take_mem[choose_index_reg] <= !choose_rtx && !choose_cur_valid_reg;
      // A primary packet reports more even when it closes the window. The
      // ACK engine wakes a connection only for a window that its locked
      // record shows closed, and an ACK applied between this snapshot and
      // the writeback of NEXT_PSN finds it one short. The next release then
      // sees the closed window in a record that holds this packet.
      more_mem[choose_index_reg] <= choose_rtx ? (more_holes_reg || choose_window_open_reg) : 1'b1;
      if (choose_rtx) begin
        psn_mem[choose_index_reg] <= choose_una_psn_reg + {18'd0, hole_index_reg};
        seq_mem[choose_index_reg] <= choose_una_seq_reg + {9'd0, start_count};
      end else begin
        psn_mem[choose_index_reg] <= choose_next_psn_reg;
        seq_mem[choose_index_reg] <= choose_cur_valid_reg ? choose_tx_seq_reg - 1'b1 :
            choose_tx_seq_reg;
      end
    end
  end

  // DESCRIPTOR LOOKUP
  // Lookups are asked in entry order without waiting for the answers, which
  // come back in the order they were asked. An entry that sends nothing is
  // passed over without a lookup.
  reg  [      PTR_W-1:0] snapped_ptr_reg;
  reg  [      PTR_W-1:0] desc_ask_ptr_reg;
  reg  [      PTR_W-1:0] desc_answer_ptr_reg;
  reg  [ENTRY_COUNT-1:0] desc_asked_reg;
  wire [    ENTRY_W-1:0] desc_ask_index;
  wire [    ENTRY_W-1:0] desc_answer_index;
  wire                   desc_ask_pending;
  wire                   desc_ask_send;
  wire                   desc_ask_step;
  wire                   desc_answer_pending;
  wire                   desc_answer_asked;
  wire                   desc_answer_step;

  assign desc_ask_index = desc_ask_ptr_reg[ENTRY_W-1:0];
  assign desc_answer_index = desc_answer_ptr_reg[ENTRY_W-1:0];
  assign desc_ask_pending = desc_ask_ptr_reg != snapped_ptr_reg;
  assign desc_ask_send = kind_mem[desc_ask_index] == KIND_SEND;
  assign desc_ask_step = desc_ask_pending && (!desc_ask_send || m_desc_ready);
  assign desc_answer_pending = desc_answer_ptr_reg != desc_ask_ptr_reg;
  assign desc_answer_asked = desc_asked_reg[desc_answer_index];
  assign desc_answer_step = desc_answer_pending && (!desc_answer_asked || s_desc_valid);

  assign m_desc_valid = desc_ask_pending && desc_ask_send;
  assign m_desc_conn = conn_mem[desc_ask_index];
  assign m_desc_gen = gen_mem[desc_ask_index];
  assign m_desc_seq = seq_mem[desc_ask_index];
  assign m_desc_take = take_mem[desc_ask_index];
  assign m_desc_first_psn = psn_mem[desc_ask_index];
  assign m_desc_send_seq = send_seq_mem[desc_ask_index];
  assign m_desc_read_seq = read_seq_mem[desc_ask_index];
  assign s_desc_ready = desc_answer_pending && desc_answer_asked;

  always @(posedge clk) begin
    if (rst) begin
      snapped_ptr_reg     <= {PTR_W{1'b0}};
      desc_ask_ptr_reg    <= {PTR_W{1'b0}};
      desc_answer_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (s_done) begin
        snapped_ptr_reg <= snapped_ptr_reg + 1'b1;
      end
      if (desc_ask_step) begin
        desc_ask_ptr_reg <= desc_ask_ptr_reg + 1'b1;
      end
      if (desc_answer_step) begin
        desc_answer_ptr_reg <= desc_answer_ptr_reg + 1'b1;
      end
    end

    if (desc_ask_step) begin
      desc_asked_reg[desc_ask_index] <= desc_ask_send;
    end

    if (desc_answer_step) begin
      miss_mem[desc_answer_index] <= desc_answer_asked && !s_desc_hit;
    end

    if (desc_answer_step && desc_answer_asked) begin
      read_response_mem[desc_answer_index] <= s_desc_read_response;
      desc_opcode_mem[desc_answer_index]   <= s_desc_opcode;
      length_mem[desc_answer_index]        <= s_desc_length;
      laddr_mem[desc_answer_index]         <= s_desc_laddr;
      lkey_mem[desc_answer_index]          <= s_desc_lkey;
      raddr_mem[desc_answer_index]         <= s_desc_raddr;
      rkey_mem[desc_answer_index]          <= s_desc_rkey;
      msg_id_mem[desc_answer_index]        <= s_desc_msg_id;
      if (rtx_mem[desc_answer_index]) begin
        offset_mem[desc_answer_index] <=
            {8'd0, psn_mem[desc_answer_index] - s_desc_first_psn} <<
            ({2'b00, mtu_mem[desc_answer_index]} + 4'd10);
      end else begin
        offset_mem[desc_answer_index] <= take_mem[desc_answer_index] ? 32'd0 :
            cur_offset_mem[desc_answer_index];
      end
    end
  end

  // PAYLOAD SIZE
  // Two cycles after each answer, one entry a cycle.
  reg                size_valid_reg;
  reg  [ENTRY_W-1:0] size_index_reg;
  reg                span_valid_reg;
  reg  [ENTRY_W-1:0] span_index_reg;
  reg  [       31:0] remaining_reg;
  reg  [  PTR_W-1:0] sized_ptr_reg;
  wire               size_read_request;
  wire [       31:0] size_offset;
  wire [       13:0] span_mtu_bytes;

  assign size_read_request = !read_response_mem[size_index_reg] &&
      (desc_opcode_mem[size_index_reg] == `VTR_SDESC_OP_READ);
  assign size_offset = offset_mem[size_index_reg];
  assign span_mtu_bytes = 14'd1024 << mtu_mem[span_index_reg];

  always @(posedge clk) begin
    if (rst) begin
      size_valid_reg <= 1'b0;
      span_valid_reg <= 1'b0;
      sized_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      size_valid_reg <= desc_answer_step;
      span_valid_reg <= size_valid_reg;
      if (span_valid_reg) begin
        sized_ptr_reg <= sized_ptr_reg + 1'b1;
      end
    end
    size_index_reg <= desc_answer_index;
    span_index_reg <= size_index_reg;

    if (size_valid_reg) begin
      remaining_reg <= size_read_request ? 32'd0 : length_mem[size_index_reg] - size_offset;
      vaddr_mem[size_index_reg] <= laddr_mem[size_index_reg] + {32'd0, size_offset};
      first_mem[size_index_reg] <= size_offset == 32'd0;
    end

    if (span_valid_reg) begin
      payload_mem[span_index_reg] <= (remaining_reg > {18'd0, span_mtu_bytes}) ?
          span_mtu_bytes[12:0] : remaining_reg[12:0];
      last_mem[span_index_reg] <= remaining_reg <= {18'd0, span_mtu_bytes};
    end
  end

  // TRANSLATION
  // Checks are asked in entry order without waiting for the answers, so a
  // page walk of one packet overlaps the checks of the packets behind it.
  reg  [      PTR_W-1:0] check_ask_ptr_reg;
  reg  [      PTR_W-1:0] check_answer_ptr_reg;
  reg  [ENTRY_COUNT-1:0] check_asked_reg;
  wire [    ENTRY_W-1:0] check_ask_index;
  wire [    ENTRY_W-1:0] check_answer_index;
  wire                   check_ask_pending;
  wire                   check_needed;
  wire                   check_ask_step;
  wire                   check_answer_pending;
  wire                   check_answer_asked;
  wire                   check_answer_step;
  wire [      PTR_W-1:0] issue_ptr;
  wire [    ENTRY_W-1:0] issue_index;
  wire [            1:0] update_kind;
  wire                   update_send;

  assign check_ask_index = check_ask_ptr_reg[ENTRY_W-1:0];
  assign check_answer_index = check_answer_ptr_reg[ENTRY_W-1:0];
  assign check_ask_pending = check_ask_ptr_reg != sized_ptr_reg;
  assign check_needed = (kind_mem[check_ask_index] == KIND_SEND) && !miss_mem[check_ask_index] &&
      (payload_mem[check_ask_index] != 13'd0);
  assign check_ask_step = check_ask_pending && (!check_needed || m_txck_ready);
  assign check_answer_pending = check_answer_ptr_reg != check_ask_ptr_reg;
  assign check_answer_asked = check_asked_reg[check_answer_index];
  assign check_answer_step = check_answer_pending && (!check_answer_asked || s_txck_valid);

  assign m_txck_valid = check_ask_pending && check_needed;
  assign m_txck_conn = conn_mem[check_ask_index];
  assign m_txck_gen = gen_mem[check_ask_index];
  assign m_txck_key = lkey_mem[check_ask_index];
  assign m_txck_vaddr = vaddr_mem[check_ask_index];
  assign m_txck_len = payload_mem[check_ask_index];
  assign m_txck_remote = read_response_mem[check_ask_index];
  assign s_txck_ready = check_answer_pending && check_answer_asked;
  assign m_fault_host = host_error_mem[oldest_index];

  always @(posedge clk) begin
    if (rst) begin
      check_ask_ptr_reg    <= {PTR_W{1'b0}};
      check_answer_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (check_ask_step) begin
        check_ask_ptr_reg <= check_ask_ptr_reg + 1'b1;
      end
      if (check_answer_step) begin
        check_answer_ptr_reg <= check_answer_ptr_reg + 1'b1;
      end
    end

    if (check_ask_step) begin
      check_asked_reg[check_ask_index] <= check_needed;
    end

    if (check_answer_step) begin
      refused_mem[check_answer_index]    <= check_answer_asked && !s_txck_ok;
      host_error_mem[check_answer_index] <= check_answer_asked && !s_txck_ok && s_txck_error;
      paddr_mem[check_answer_index]      <= check_answer_asked ? s_txck_paddr : 64'd0;
      paddr_next_mem[check_answer_index] <= check_answer_asked ? s_txck_paddr_next : 64'd0;
      page_mem[check_answer_index]       <= check_answer_asked ? s_txck_page : `VTR_PAGE_4K;
    end
  end

  // The choice and the lookup settle the packet's kind. The check is not
  // awaited here, so a page walk never holds a lock or a report. A refused
  // check is found at the hand-off.
  assign issue_index = issue_ptr[ENTRY_W-1:0];
  assign update_send = (kind_mem[issue_index] == KIND_SEND) && !miss_mem[issue_index];
  assign update_kind = update_send ? KIND_SEND : KIND_FINISH;

  // REPORT
  // Each entry is reported once its size is known, before its check and its
  // lock. Its bytes are those of the frame it will send unless the lock or
  // the check stops it, and the pacer then keeps the charge.
  reg  [PTR_W-1:0] report_ptr_reg;
  wire [ENTRY_W-1:0] report_index;
  wire report_send;
  wire report_read_request;
  wire [6:0] report_header_bytes;

  assign report_index = report_ptr_reg[ENTRY_W-1:0];
  assign report_send = (kind_mem[report_index] == KIND_SEND) && !miss_mem[report_index];
  assign report_read_request = !read_response_mem[report_index] &&
      (desc_opcode_mem[report_index] == `VTR_SDESC_OP_READ);
  assign report_header_bytes = (ipv6_mem[report_index] ? 7'd110 : 7'd90) +
      (report_read_request ? 7'd16 : 7'd0);

  assign m_report_valid = report_ptr_reg != sized_ptr_reg;
  assign m_report_conn = conn_mem[report_index];
  assign m_report_late = late_mem[report_index];
  assign m_report_bytes = report_send ?
      {9'd0, report_header_bytes} + {3'd0, payload_mem[report_index]} + 16'd4 : 16'd0;
  assign m_report_more = report_send ? more_mem[report_index] :
      miss_mem[report_index] && rtx_mem[report_index];

  always @(posedge clk) begin
    if (rst) begin
      report_ptr_reg <= {PTR_W{1'b0}};
    end else if (m_report_valid && m_report_ready) begin
      report_ptr_reg <= report_ptr_reg + 1'b1;
    end
  end

  // RECORD UPDATE AND OUTPUT
  wire               update_written;  // writeback or release taken
  wire [ENTRY_W-1:0] update_written_index;
  wire               update_done;  // oldest entry finished
  wire [ENTRY_W-1:0] answer_index;
  wire [ENTRY_W-1:0] write_index;

  vtr_tx_update #(
      .ENTRY_W(ENTRY_W)
  ) u_update (
      .clk                 (clk),
      .rst                 (rst),
      .local_mac           (local_mac),
      .local_ip4           (local_ip4),
      .local_ip6           (local_ip6),
      .udp_port            (udp_port),
      .s_valid             (sized_ptr_reg != issue_ptr),
      .s_kind              (update_kind),
      .issue_ptr           (issue_ptr),
      .hand_checked        (check_answer_ptr_reg != oldest_ptr_reg && ideal_known_reg[oldest_index]),
      .hand_reported       (report_ptr_reg != oldest_ptr_reg),
      .hand_refused        (refused_mem[oldest_index]),
      .answer_index        (answer_index),
      .answer_rtx          (rtx_mem[answer_index]),
      .answer_take         (take_mem[answer_index]),
      .answer_psn          (psn_mem[answer_index]),
      .answer_first        (first_mem[answer_index]),
      .answer_last         (last_mem[answer_index]),
      .answer_offset       (offset_mem[answer_index]),
      .answer_payload      (payload_mem[answer_index]),
      .answer_read_response(read_response_mem[answer_index]),
      .answer_desc_opcode  (desc_opcode_mem[answer_index]),
      .write_index         (write_index),
      .write_ipv6          (ipv6_mem[write_index]),
      .write_remote_conn   (remote_conn_mem[write_index]),
      .write_remote_mac    (remote_mac_mem[write_index]),
      .write_sport         (sport_mem[write_index]),
      .write_remote_ip     (remote_ip_mem[write_index]),
      .write_msg_id        (msg_id_mem[write_index]),
      .write_length        (length_mem[write_index]),
      .write_laddr         (laddr_mem[write_index]),
      .write_lkey          (lkey_mem[write_index]),
      .write_raddr         (raddr_mem[write_index]),
      .write_rkey          (rkey_mem[write_index]),
      .m_ctx_valid         (update_ctx_valid),
      .m_ctx_ready         (update_ctx_ready),
      .m_ctx_op            (update_ctx_op),
      .m_ctx_index         (update_ctx_index),
      .m_ctx_data          (update_ctx_data),
      .m_write_valid       (m_ctx_write_valid),
      .m_write_ready       (m_ctx_write_ready),
      .m_write_op          (m_ctx_write_op),
      .m_write_data        (m_ctx_write_data),
      .s_ctx_valid         (update_rsp_valid),
      .s_ctx_ready         (update_rsp_ready),
      .s_ctx_data          (s_ctx_data),
      .s_ctx_mismatch      (s_ctx_mismatch),
      .written             (update_written),
      .written_index       (update_written_index),
      .held_count          (pkt_held_count),
      .done                (update_done),
      .m_arm_valid         (m_arm_valid),
      .m_arm_ready         (m_arm_ready),
      .m_fault_valid       (m_fault_valid),
      .m_fault_ready       (m_fault_ready),
      .m_pkt_valid         (m_pkt_valid),
      .m_pkt_ready         (m_pkt_ready),
      .m_pkt_header        (m_pkt_header),
      .m_pkt_header_bytes  (m_pkt_header_bytes)
  );

  assign m_ctx_write_rec = `VTR_CTX_REC_REQ;
  assign m_ctx_write_conn = conn_mem[write_index];

  // OLDEST ENTRY
  assign m_arm_conn = conn_mem[oldest_index];
  assign m_fault_conn = conn_mem[oldest_index];
  assign m_fault_gen = gen_mem[oldest_index];
  assign m_fault_seq = seq_mem[oldest_index];
  assign m_pkt_payload_bytes = payload_mem[oldest_index];
  assign m_pkt_vaddr = vaddr_mem[oldest_index][20:0];
  assign m_pkt_paddr = paddr_mem[oldest_index];
  assign m_pkt_paddr_next = paddr_next_mem[oldest_index];
  assign m_pkt_page = page_mem[oldest_index];
  assign m_pkt_conn = conn_mem[oldest_index];
  assign m_pkt_gen = gen_mem[oldest_index];
  assign m_pkt_seq = seq_mem[oldest_index];
  assign m_pkt_rtx = rtx_mem[oldest_index];
  assign m_pkt_ideal = ideal_mem[oldest_index];

  // ENTRY BOOKKEEPING
  always @(posedge clk) begin
    if (rst) begin
      alloc_ptr_reg    <= {PTR_W{1'b0}};
      oldest_ptr_reg   <= {PTR_W{1'b0}};
      entries_used_reg <= {(ENTRY_W + 1) {1'b0}};
      live_reg         <= {ENTRY_COUNT{1'b0}};
      ideal_known_reg  <= {ENTRY_COUNT{1'b0}};
    end else begin
      if (alloc_take) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (update_done) begin
        oldest_ptr_reg <= oldest_ptr_reg + 1'b1;
      end
      entries_used_reg <= entries_used_reg + {{ENTRY_W{1'b0}}, alloc_take} -
          {{ENTRY_W{1'b0}}, update_done};
      for (k = 0; k < ENTRY_COUNT; k = k + 1) begin
        if (alloc_take && alloc_index == k[ENTRY_W-1:0]) begin
          live_reg[k] <= 1'b1;
        end else if ((update_written && update_written_index == k[ENTRY_W-1:0]) ||
                     (update_done && oldest_index == k[ENTRY_W-1:0])) begin
          live_reg[k] <= 1'b0;
        end
        if (alloc_take && alloc_index == k[ENTRY_W-1:0]) begin
          ideal_known_reg[k] <= !release_direct;
        end else if (s_ideal_valid && pair_direct && pair_entry == k[ENTRY_W-1:0]) begin
          ideal_known_reg[k] <= 1'b1;
        end
      end
    end
  end

endmodule

// Unit bench for placement with the gap tracker, the host port and the AXI4 memory model.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_placement_tb;
  import vtr_dv_pkg::*;

  // SIZES
  localparam int CONN_COUNT = 64;
  localparam int CONN_W = 6;
  localparam int INGRESS_BEATS = 512;
  localparam int ADDR_W = 9;
  localparam int READ_TAGS = 32;
  localparam int REGIONS_USED = 6;
  localparam int MISS_REGION = REGIONS_USED;  // registered only for the miss rate run
  localparam int MISS_PAGES = 1024;
  localparam int GAP_RANGES = 8;
  localparam int CONNS_USED = 4;
  localparam int CONNS_MADE = 16;  // connections of the SEND stream run
  localparam longint PHYS_BASE = 64'h0000_0040_0000_0000;

  // CLOCK, RESET AND SETTINGS
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5 clk = ~clk;

  int unsigned seed = 1;
  int packets = 600;
  bit do_dereg = 0;
  bit do_reset = 0;
  bit do_refusal = 0;
  bit do_causes = 0;
  bit do_txck_miss = 0;
  bit do_txck_stream = 0;
  bit do_txck_traffic = 0;
  int latency = 60;
  int errors = 0;
  longint cycle = 0;
  vtr_rng rng;

  always @(posedge clk) cycle <= cycle + 1;

  // Handshakes taken at the last rising edge
  logic pkt_fired = 1'b0;
  logic cmd_fired = 1'b0;
  logic txck_fired = 1'b0;
  logic txck_answered = 1'b0;
  logic txck_answer_ok;
  logic txck_answer_error;
  logic [63:0] txck_answer_paddr, txck_answer_paddr_next;
  always @(posedge clk) begin
    pkt_fired     <= pkt_valid && pkt_ready;
    cmd_fired     <= cmd_valid && cmd_ready;
    txck_fired    <= txck_valid && txck_ready;
    txck_answered <= txck_rsp_valid && txck_rsp_ready;
    if (txck_rsp_valid && txck_rsp_ready) begin
      txck_answer_ok         <= txck_ok;
      txck_answer_error      <= txck_error;
      txck_answer_paddr      <= txck_paddr;
      txck_answer_paddr_next <= txck_paddr_next;
    end
  end

  // Bench inputs change on the falling edge, so every handshake is seen alike
  // by both simulators.
  logic placed_ready_draw = 1'b0;
  logic nak_ready_draw = 1'b0;
  logic dup_ready_draw = 1'b0;
  logic txck_ready_draw = 1'b0;
  bit   txck_ready_always = 0;
  bit   placed_ready_always = 0;
  bit   placed_hold = 0;
  bit   b_hold_on = 0;
  bit   send_gapless = 0;
  always @(negedge clk) begin
    if (rng != null) begin
      placed_ready_draw <= rng.percent(80);
      nak_ready_draw    <= rng.percent(70);
      dup_ready_draw    <= rng.percent(70);
      txck_ready_draw   <= rng.percent(60);
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("FAIL %0t %s", $time, message);
  endfunction

  // ==========================================================================
  // DUT AND NEIGHBOURS
  // ==========================================================================

  logic init_done;
  logic cmd_valid, cmd_ready;
  logic [1:0] cmd_op;
  logic [CONN_W-1:0] cmd_conn;
  logic [9:0] cmd_region;
  logic [3:0] cmd_rights;
  logic [1:0] cmd_page;
  logic [31:0] cmd_key;
  logic [15:0] cmd_pd;
  logic [63:0] cmd_base, cmd_length, cmd_table;
  logic [1:0] cmd_mtu;
  logic cmd_done;
  logic [3:0] cmd_status;

  logic hint_valid, hint_ready;
  logic [CONN_W-1:0] hint_conn;
  logic [31:0] hint_key;
  logic [63:0] hint_vaddr;

  logic pkt_valid, pkt_ready;
  logic [CONN_W-1:0] pkt_conn;
  logic [7:0] pkt_opcode, pkt_flags;
  logic [23:0] pkt_psn;
  logic [31:0] pkt_msg_id, pkt_offset, pkt_msg_len, pkt_key;
  logic [63:0] pkt_vaddr;
  logic [12:0] pkt_len;
  logic [ADDR_W-1:0] pkt_beat;
  logic [5:0] pkt_byte;
  logic [6:0] pkt_frame_beats;
  logic pkt_read_unmatched;
  logic [7:0] pkt_gen;

  logic ing_rd_en;
  logic [ADDR_W-1:0] ing_rd_addr;
  logic [511:0] ing_rd_data;
  logic free_valid, free_ready;
  logic [6:0] free_beats;

  logic lookup_valid, lookup_ready;
  logic [CONN_W-1:0] lookup_conn;
  logic [23:0] lookup_psn;
  logic [7:0] lookup_gen;
  logic verdict_valid, verdict_ready;
  logic [ 1:0] verdict_code;
  logic [23:0] verdict_expected;
  logic [63:0] verdict_bitmap;
  logic verdict_opened, verdict_closed;
  logic verdict_stale;
  logic verdict_barred;
  logic decide_mark;
  logic decide_valid, decide_ready, decide_commit;
  logic [CONN_W-1:0] verdict_conn;
  logic [23:0] verdict_psn;

  logic rdesc_valid, rdesc_ready;
  logic [CONN_W-1:0] rdesc_conn;
  logic [15:0] rdesc_seq;
  logic rdesc_rsp_valid, rdesc_rsp_ready, rdesc_hit;
  logic [63:0] rdesc_addr;
  logic [31:0] rdesc_key, rdesc_length;
  logic rslot_valid, rslot_ready, rslot_expected;
  logic rslot_rsp_valid, rslot_rsp_ready, rslot_granted;

  logic nak_valid;
  wire nak_ready;
  logic [CONN_W-1:0] nak_conn;
  logic [23:0] nak_psn;
  logic [7:0] nak_syndrome;
  logic dup_valid;
  wire dup_ready;
  logic [CONN_W-1:0] dup_conn;
  logic placed_valid;
  wire placed_ready;
  logic [CONN_W-1:0] placed_conn;
  logic [23:0] placed_psn, placed_snap_psn;
  logic [7:0] placed_opcode;
  logic [63:0] placed_snap_map;
  logic placed_error;
  logic drop_valid;
  logic pend_free;
  logic pend_reserve;
  logic [4:0] drop_cause;

  logic txck_valid, txck_ready, txck_remote;
  logic [CONN_W-1:0] txck_conn;
  logic [31:0] txck_key;
  logic [63:0] txck_vaddr;
  logic [12:0] txck_len;
  logic txck_rsp_valid, txck_ok, txck_error;
  wire txck_rsp_ready;
  logic [63:0] txck_paddr, txck_paddr_next;
  logic [1:0] txck_page;

  logic walk_ar_valid, walk_ar_ready, walk_r_valid, walk_r_ready, walk_r_last, walk_r_error;
  logic [63:0] walk_ar_addr;
  logic [ 8:0] walk_ar_bytes;
  logic [7:0] walk_ar_cookie, walk_r_cookie;
  logic [511:0] walk_r_data;
  logic place_aw_valid, place_aw_ready, place_w_valid, place_w_ready, place_w_last;
  logic place_b_valid, place_b_ready, place_b_error;
  logic [63:0] place_aw_addr, place_w_strb;
  logic [  7:0] place_aw_len;
  logic [511:0] place_w_data;

  vtr_placement #(
      .CONN_COUNT   (CONN_COUNT),
      .INGRESS_BEATS(INGRESS_BEATS)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .init_done            (init_done),
      .s_cmd_valid          (cmd_valid),
      .s_cmd_ready          (cmd_ready),
      .s_cmd_op             (cmd_op),
      .s_cmd_conn           (cmd_conn),
      .s_cmd_region         (cmd_region),
      .s_cmd_rights         (cmd_rights),
      .s_cmd_page           (cmd_page),
      .s_cmd_key            (cmd_key),
      .s_cmd_pd             (cmd_pd),
      .s_cmd_base           (cmd_base),
      .s_cmd_length         (cmd_length),
      .s_cmd_table          (cmd_table),
      .s_cmd_mtu            (cmd_mtu),
      .m_cmd_done_valid     (cmd_done),
      .m_cmd_status         (cmd_status),
      .s_xlat_hint_valid    (hint_valid),
      .s_xlat_hint_ready    (hint_ready),
      .s_xlat_hint_conn     (hint_conn),
      .s_xlat_hint_gen      (8'd0),
      .s_xlat_hint_key      (hint_key),
      .s_xlat_hint_vaddr    (hint_vaddr),
      .s_xlat_hint_len      (13'd64),
      .s_pkt_valid          (pkt_valid),
      .s_pkt_ready          (pkt_ready),
      .s_pkt_conn           (pkt_conn),
      .s_pkt_gen            (pkt_gen),
      .s_pkt_opcode         (pkt_opcode),
      .s_pkt_flags          (pkt_flags),
      .s_pkt_psn            (pkt_psn),
      .s_pkt_msg_id         (pkt_msg_id),
      .s_pkt_offset         (pkt_offset),
      .s_pkt_msg_len        (pkt_msg_len),
      .s_pkt_key            (pkt_key),
      .s_pkt_vaddr          (pkt_vaddr),
      .s_pkt_ecn_ce         (1'b0),
      .s_pkt_payload_len    (pkt_len),
      .s_pkt_payload_beat   (pkt_beat),
      .s_pkt_payload_byte   (pkt_byte),
      .s_pkt_frame_beats    (pkt_frame_beats),
      .s_pkt_sink_key       (32'd0),
      .s_pkt_sink_vaddr     (64'd0),
      .s_pkt_read_unmatched (pkt_read_unmatched),
      .ingress_rd_en        (ing_rd_en),
      .ingress_rd_addr      (ing_rd_addr),
      .ingress_rd_data      (ing_rd_data),
      .m_ingress_free_valid (free_valid),
      .m_ingress_free_ready (free_ready),
      .m_ingress_free_beats (free_beats),
      .m_lookup_valid       (lookup_valid),
      .m_lookup_ready       (lookup_ready),
      .m_lookup_conn        (lookup_conn),
      .m_lookup_psn         (lookup_psn),
      .m_lookup_gen         (lookup_gen),
      .s_verdict_valid      (verdict_valid),
      .s_verdict_ready      (verdict_ready),
      .s_verdict_code       (verdict_code),
      .s_verdict_expected   (verdict_expected),
      .s_verdict_bitmap     (verdict_bitmap),
      .s_verdict_gap_opened (verdict_opened),
      .s_verdict_gap_closed (verdict_closed),
      .s_verdict_stale      (verdict_stale),
      .s_verdict_barred     (verdict_barred),
      .m_decide_valid       (decide_valid),
      .m_decide_ready       (decide_ready),
      .m_decide_commit      (decide_commit),
      .m_decide_mark        (decide_mark),
      .m_rdesc_valid        (rdesc_valid),
      .m_rdesc_ready        (rdesc_ready),
      .m_rdesc_conn         (rdesc_conn),
      .m_rdesc_gen          (),
      .m_rdesc_seq          (rdesc_seq),
      .s_rdesc_valid        (rdesc_rsp_valid),
      .s_rdesc_ready        (rdesc_rsp_ready),
      .s_rdesc_hit          (rdesc_hit),
      .s_rdesc_addr         (rdesc_addr),
      .s_rdesc_key          (rdesc_key),
      .s_rdesc_length       (rdesc_length),
      .m_rslot_valid        (rslot_valid),
      .m_rslot_ready        (rslot_ready),
      .m_rslot_conn         (),
      .m_rslot_gen          (),
      .m_rslot_expected     (rslot_expected),
      .m_rslot_psn          (),
      .m_rslot_msg_id       (),
      .m_rslot_key          (),
      .m_rslot_vaddr        (),
      .m_rslot_len          (),
      .m_rslot_sink_key     (),
      .m_rslot_sink_vaddr   (),
      .s_rslot_valid        (rslot_rsp_valid),
      .s_rslot_ready        (rslot_rsp_ready),
      .s_rslot_granted      (rslot_granted),
      .s_rslot_slot         (10'd5),
      .m_nak_valid          (nak_valid),
      .m_nak_ready          (nak_ready),
      .m_nak_conn           (nak_conn),
      .m_nak_gen            (),
      .m_nak_psn            (nak_psn),
      .m_nak_syndrome       (nak_syndrome),
      .m_dup_ack_valid      (dup_valid),
      .m_dup_ack_ready      (dup_ready),
      .m_dup_ack_conn       (dup_conn),
      .m_dup_ack_gen        (),
      .m_placed_valid       (placed_valid),
      .m_placed_ready       (placed_ready),
      .m_placed_conn        (placed_conn),
      .m_placed_gen         (),
      .m_placed_psn         (placed_psn),
      .m_placed_opcode      (placed_opcode),
      .m_placed_flags       (),
      .m_placed_msg_id      (),
      .m_placed_msg_len     (),
      .m_placed_ecn_ce      (),
      .m_placed_rslot       (),
      .m_placed_snapshot_psn(placed_snap_psn),
      .m_placed_snapshot_map(placed_snap_map),
      .m_placed_gap_changed (),
      .m_placed_write_error (placed_error),
      .m_drop_valid         (drop_valid),
      .m_drop_cause         (drop_cause),
      .pend_free            (pend_free),
      .pend_reserve         (pend_reserve),
      .s_txck_valid         (txck_valid),
      .s_txck_ready         (txck_ready),
      .s_txck_conn          (txck_conn),
      .s_txck_gen           (8'd0),
      .s_txck_key           (txck_key),
      .s_txck_vaddr         (txck_vaddr),
      .s_txck_len           (txck_len),
      .s_txck_remote        (txck_remote),
      .m_txck_valid         (txck_rsp_valid),
      .m_txck_ready         (txck_rsp_ready),
      .m_txck_ok            (txck_ok),
      .m_txck_error         (txck_error),
      .m_txck_paddr         (txck_paddr),
      .m_txck_paddr_next    (txck_paddr_next),
      .m_txck_page          (txck_page),
      .m_walk_ar_valid      (walk_ar_valid),
      .m_walk_ar_ready      (walk_ar_ready),
      .m_walk_ar_addr       (walk_ar_addr),
      .m_walk_ar_bytes      (walk_ar_bytes),
      .m_walk_ar_cookie     (walk_ar_cookie),
      .s_walk_r_valid       (walk_r_valid),
      .s_walk_r_ready       (walk_r_ready),
      .s_walk_r_cookie      (walk_r_cookie),
      .s_walk_r_data        (walk_r_data),
      .s_walk_r_last        (walk_r_last),
      .s_walk_r_error       (walk_r_error),
      .m_place_aw_valid     (place_aw_valid),
      .m_place_aw_ready     (place_aw_ready),
      .m_place_aw_addr      (place_aw_addr),
      .m_place_aw_len       (place_aw_len),
      .m_place_w_valid      (place_w_valid),
      .m_place_w_ready      (place_w_ready),
      .m_place_w_data       (place_w_data),
      .m_place_w_strb       (place_w_strb),
      .m_place_w_last       (place_w_last),
      .s_place_b_valid      (place_b_valid),
      .s_place_b_ready      (place_b_ready),
      .s_place_b_error      (place_b_error)
  );

  logic gap_init_done;

  vtr_gap_tracker #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES)
  ) gap (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (gap_init_done),
      .s_lookup_valid      (lookup_valid),
      .s_lookup_ready      (lookup_ready),
      .s_lookup_conn       (lookup_conn),
      .s_lookup_psn        (lookup_psn),
      .s_lookup_gen        (lookup_gen),
      .m_verdict_valid     (verdict_valid),
      .m_verdict_ready     (verdict_ready),
      .m_verdict_conn      (verdict_conn),
      .m_verdict_psn       (verdict_psn),
      .m_verdict_code      (verdict_code),
      .m_verdict_expected  (verdict_expected),
      .m_verdict_bitmap    (verdict_bitmap),
      .m_verdict_gap_opened(verdict_opened),
      .m_verdict_gap_closed(verdict_closed),
      .m_verdict_stale     (verdict_stale),
      .m_verdict_barred    (verdict_barred),
      .s_decide_valid      (decide_valid),
      .s_decide_ready      (decide_ready),
      .s_decide_commit     (decide_commit),
      .s_decide_mark       (decide_mark),
      .s_cmd_valid         (1'b0),
      .s_cmd_ready         (),
      .s_cmd_destroy       (1'b0),
      .s_cmd_conn          ('0),
      .s_cmd_psn           (24'd0),
      .s_cmd_gen           (8'd0),
      .s_query_valid       (1'b0),
      .s_query_ready       (),
      .s_query_conn        ('0),
      .m_query_valid       (),
      .m_query_expected    ()
  );

  logic [7:0] axi_awid, axi_bid, axi_arid, axi_rid;
  logic [63:0] axi_awaddr, axi_araddr, axi_wstrb;
  logic [7:0] axi_awlen, axi_arlen;
  logic [2:0] axi_awsize, axi_arsize;
  logic [1:0] axi_awburst, axi_arburst, axi_bresp, axi_rresp;
  logic axi_awvalid, axi_awready, axi_wvalid, axi_wready, axi_wlast, axi_bvalid, axi_bready;
  logic axi_arvalid, axi_arready, axi_rvalid, axi_rready, axi_rlast;
  logic [511:0] axi_wdata, axi_rdata;

  vtr_host_port #(
      .READ_TAGS(READ_TAGS)
  ) host (
      .clk             (clk),
      .rst             (rst),
      .init_done       (),
      .tag_busy        (),
      .s_desc_ar_valid (1'b0),
      .s_desc_ar_ready (),
      .s_desc_ar_addr  (64'd0),
      .s_desc_ar_bytes (9'd0),
      .s_desc_ar_cookie(8'd0),
      .m_desc_r_valid  (),
      .m_desc_r_ready  (1'b1),
      .m_desc_r_cookie (),
      .m_desc_r_data   (),
      .m_desc_r_last   (),
      .m_desc_r_error  (),
      .s_pay_ar_valid  (1'b0),
      .s_pay_ar_ready  (),
      .s_pay_ar_addr   (64'd0),
      .s_pay_ar_bytes  (9'd0),
      .s_pay_ar_cookie (8'd0),
      .m_pay_r_valid   (),
      .m_pay_r_ready   (1'b1),
      .m_pay_r_cookie  (),
      .m_pay_r_data    (),
      .m_pay_r_last    (),
      .m_pay_r_error   (),
      .s_walk_ar_valid (walk_ar_valid),
      .s_walk_ar_ready (walk_ar_ready),
      .s_walk_ar_addr  (walk_ar_addr),
      .s_walk_ar_bytes (walk_ar_bytes),
      .s_walk_ar_cookie(walk_ar_cookie),
      .m_walk_r_valid  (walk_r_valid),
      .m_walk_r_ready  (walk_r_ready),
      .m_walk_r_cookie (walk_r_cookie),
      .m_walk_r_data   (walk_r_data),
      .m_walk_r_last   (walk_r_last),
      .m_walk_r_error  (walk_r_error),
      .s_place_aw_valid(place_aw_valid),
      .s_place_aw_ready(place_aw_ready),
      .s_place_aw_addr (place_aw_addr),
      .s_place_aw_len  (place_aw_len),
      .s_place_w_valid (place_w_valid),
      .s_place_w_ready (place_w_ready),
      .s_place_w_data  (place_w_data),
      .s_place_w_strb  (place_w_strb),
      .s_place_w_last  (place_w_last),
      .m_place_b_valid (place_b_valid),
      .m_place_b_ready (place_b_ready),
      .m_place_b_error (place_b_error),
      .s_cqe_aw_valid  (1'b0),
      .s_cqe_aw_ready  (),
      .s_cqe_aw_addr   (64'd0),
      .s_cqe_aw_len    (8'd0),
      .s_cqe_w_valid   (1'b0),
      .s_cqe_w_ready   (),
      .s_cqe_w_data    (512'd0),
      .s_cqe_w_strb    (64'd0),
      .s_cqe_w_last    (1'b0),
      .m_cqe_b_valid   (),
      .m_cqe_b_ready   (1'b1),
      .m_cqe_b_error   (),
      .s_msix_aw_valid (1'b0),
      .s_msix_aw_ready (),
      .s_msix_aw_addr  (64'd0),
      .s_msix_aw_len   (8'd0),
      .s_msix_w_valid  (1'b0),
      .s_msix_w_ready  (),
      .s_msix_w_data   (512'd0),
      .s_msix_w_strb   (64'd0),
      .s_msix_w_last   (1'b0),
      .m_msix_b_valid  (),
      .m_msix_b_ready  (1'b1),
      .m_msix_b_error  (),
      .m_axi_awid      (axi_awid),
      .m_axi_awaddr    (axi_awaddr),
      .m_axi_awlen     (axi_awlen),
      .m_axi_awsize    (axi_awsize),
      .m_axi_awburst   (axi_awburst),
      .m_axi_awlock    (),
      .m_axi_awcache   (),
      .m_axi_awprot    (),
      .m_axi_awqos     (),
      .m_axi_awvalid   (axi_awvalid),
      .m_axi_awready   (axi_awready),
      .m_axi_wdata     (axi_wdata),
      .m_axi_wstrb     (axi_wstrb),
      .m_axi_wlast     (axi_wlast),
      .m_axi_wvalid    (axi_wvalid),
      .m_axi_wready    (axi_wready),
      .m_axi_bid       (axi_bid),
      .m_axi_bresp     (axi_bresp),
      .m_axi_bvalid    (axi_bvalid),
      .m_axi_bready    (axi_bready),
      .m_axi_arid      (axi_arid),
      .m_axi_araddr    (axi_araddr),
      .m_axi_arlen     (axi_arlen),
      .m_axi_arsize    (axi_arsize),
      .m_axi_arburst   (axi_arburst),
      .m_axi_arlock    (),
      .m_axi_arcache   (),
      .m_axi_arprot    (),
      .m_axi_arqos     (),
      .m_axi_arvalid   (axi_arvalid),
      .m_axi_arready   (axi_arready),
      .m_axi_rid       (axi_rid),
      .m_axi_rdata     (axi_rdata),
      .m_axi_rresp     (axi_rresp),
      .m_axi_rlast     (axi_rlast),
      .m_axi_rvalid    (axi_rvalid),
      .m_axi_rready    (axi_rready)
  );

  vtr_axi_mem mem (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (axi_awid),
      .s_axi_awaddr (axi_awaddr),
      .s_axi_awlen  (axi_awlen),
      .s_axi_awsize (axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_wdata  (axi_wdata),
      .s_axi_wstrb  (axi_wstrb),
      .s_axi_wlast  (axi_wlast),
      .s_axi_wvalid (axi_wvalid),
      .s_axi_wready (axi_wready),
      .s_axi_bid    (axi_bid),
      .s_axi_bresp  (axi_bresp),
      .s_axi_bvalid (axi_bvalid),
      .s_axi_bready (axi_bready),
      .s_axi_arid   (axi_arid),
      .s_axi_araddr (axi_araddr),
      .s_axi_arlen  (axi_arlen),
      .s_axi_arsize (axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_rid    (axi_rid),
      .s_axi_rdata  (axi_rdata),
      .s_axi_rresp  (axi_rresp),
      .s_axi_rlast  (axi_rlast),
      .s_axi_rvalid (axi_rvalid),
      .s_axi_rready (axi_rready)
  );

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================

  typedef struct {
    bit valid;
    bit [31:0] key;
    bit [15:0] pd;
    longint unsigned base;
    longint unsigned length;
    bit [3:0] rights;
    bit [1:0] page;
    longint unsigned table_base;
  } region_t;

  region_t regions[MISS_REGION+1];
  bit [15:0] conn_pd[CONNS_MADE];
  bit [1:0] conn_mtu[CONNS_MADE];
  bit dereg_pending[REGIONS_USED];

  function automatic int shift_of(bit [1:0] page);
    return page == `VTR_PAGE_64K ? 16 : (page == `VTR_PAGE_2M ? 21 : 12);
  endfunction

  // One line of region 0's page table answers its walks with SLVERR.
  localparam int SYN_HOST = 255;  // bench code for a walk host error
  longint unsigned walk_error_low;
  longint unsigned walk_error_high;

  function automatic bit walk_fails(int index, longint unsigned va);
    int s;
    longint unsigned entry_address;
    s = shift_of(regions[index].page);
    entry_address = regions[index].table_base + 8 * ((va >> s) - (regions[index].base >> s));
    return entry_address >= walk_error_low && entry_address < walk_error_high;
  endfunction

  // Translation of one byte, or -1 when its page is not present.
  function automatic longint translate(int index, longint unsigned va);
    int s;
    longint unsigned entry;
    s = shift_of(regions[index].page);
    entry = mem.read64(regions[index].table_base + 8 * ((va >> s) - (regions[index].base >> s)));
    if (!entry[0]) return -1;
    return longint'({entry[63:12], 12'd0} | (va & ((64'd1 << s) - 1)));
  endfunction

  // Key, domain, bounds, rights and presence of an access of len bytes.
  function automatic bit access_ok(bit [31:0] key, int conn, longint unsigned va,
                                   longint unsigned len, int right, bit need_pages);
    int index;
    index = key[9:0];
    if (len == 0) return 1;
    if (index > MISS_REGION) return 0;
    if (!regions[index].valid || regions[index].key != key) return 0;
    if (regions[index].pd != conn_pd[conn]) return 0;
    if (!regions[index].rights[right]) return 0;
    if (va < regions[index].base || va + len > regions[index].base + regions[index].length)
      return 0;
    if (need_pages) begin
      for (longint unsigned a = va; a < va + len; a += 4096) begin
        if (translate(index, a) < 0 || walk_fails(index, a)) return 0;
      end
      if (translate(index, va + len - 1) < 0 || walk_fails(index, va + len - 1)) return 0;
    end
    return 1;
  endfunction

  // A transmit check reads as a host error when its access passes every
  // region check and the first failing page, first then last, failed on the
  // walk read.
  function automatic bit txck_host_error(bit [31:0] key, int conn, longint unsigned va,
                                         longint unsigned len, int right);
    int index;
    longint unsigned last;
    index = key[9:0];
    if (len == 0 || !access_ok(key, conn, va, len, right, 0)) return 0;
    if (walk_fails(index, va)) return 1;
    if (translate(index, va) < 0) return 0;
    last = va + len - 1;
    if ((last >> shift_of(regions[index].page)) == (va >> shift_of(regions[index].page))) return 0;
    return walk_fails(index, last);
  endfunction

  // Gap state per connection: expected PSN and received PSNs above it.
  bit [23:0] expected[CONNS_MADE];
  bit [63:0] received[CONNS_MADE];

  // Refusal mark per connection: the PSN of its last access refusal, above
  // which packets are dropped with no NAK until that PSN is admitted.
  bit mark_valid[CONNS_MADE];
  bit [23:0] mark_psn[CONNS_MADE];

  // Receive descriptors: fixed table in region 1, sequence below 8 posted,
  // or the buffer streams of the SEND stream run.
  int send_region = 1;
  bit stream_on = 0;
  longint unsigned stream_buffer[CONNS_MADE][$];

  function automatic bit rdesc_posted(int conn, int seq);
    if (stream_on) return seq < stream_buffer[conn].size();
    return seq < 8;
  endfunction
  function automatic longint unsigned rdesc_buffer(int conn, int seq);
    if (stream_on) return stream_buffer[conn][seq];
    return regions[1].base + 64'h4000 * conn + 64'h800 * seq;
  endfunction

  typedef struct {
    int conn;
    bit [7:0] opcode;
    bit [7:0] flags;
    bit [23:0] psn;
    bit [31:0] msg_id;
    bit [31:0] offset;
    bit [31:0] msg_len;
    bit [31:0] key;
    longint unsigned vaddr;
    int len;
    int frame_start;
    int frame_beats;
    int header;
    byte unsigned data[];
    bit maybe;  // may be refused by a deregister in progress
    bit stray;  // thrown out of the window, never resent
    bit host_error;  // its walk fails, so it is placed as a write error
    bit unmatched;  // READ_RESPONSE whose read sequence the parser found not outstanding
    bit stale;  // of an earlier incarnation, so its lookup meets another generation
  } packet_t;

  packet_t sent[$];  // handed to placement, awaiting its decision
  packet_t committed[$];  // awaiting the placed event
  longint commit_cycle[$];
  bit [23:0] commit_snapshot[$];
  bit [7:0] expected_image[longint unsigned];
  bit touched_block[longint unsigned];
  int nak_expected[$];  // syndrome per expected NAK, in order
  bit [23:0] nak_psn_expected[$];
  bit nak_optional[$];
  int pend_drops = 0;
  int pend_reserves = 0;
  int host_errors = 0;
  int dup_expected = 0;
  int commits = 0;
  int naks = 0;
  int drops = 0;
  bit rslot_grants[$];
  bit drop_stale_expected[$];  // per drop in order, whether its packet was stale
  bit drop_barred_expected[$];  // per drop in order, whether it lay above a refused PSN
  int drop_cause_expected[$];  // per drop in order, the cause of a NAKed refusal or -1
  int naks_by_syndrome[4];
  int barred_drops = 0;
  int marks_set = 0;
  int stale_drops = 0;

  // INGRESS BUFFER
  logic [511:0] ingress[INGRESS_BEATS];
  int ingress_head = 0;  // next beat to allocate
  int ingress_used = 0;
  int frames_out[$];

  always @(posedge clk) begin
    if (ing_rd_en) ing_rd_data <= ingress[ing_rd_addr];
  end

  // Frees come back in order with the frame's beat count.
  assign free_ready = !rst;
  always @(posedge clk) begin
    if (!rst && free_valid && free_ready) begin
      if (frames_out.size() == 0) fail("free with no frame outstanding");
      else begin
        int beats;
        beats = frames_out.pop_front();
        if (beats != free_beats)
          fail($sformatf("free of %0d beats, expected %0d", free_beats, beats));
        ingress_used -= beats;
      end
    end
  end

  // DECISION MONITOR
  // Each decision belongs to the oldest packet handed over, and the model
  // judges it with the gap and region state of that moment.
  always @(posedge clk) begin
    if (!rst && decide_valid) begin
      packet_t p;
      int code;
      int syndrome;
      bit [23:0] d;
      bit accept_ok;
      bit pend_drop;
      bit optional_nak;
      bit barred;
      bit expect_mark;
      bit [23:0] above_mark;
      if (sent.size() == 0) begin
        fail("decision with no packet");
      end else begin
        p = sent.pop_front();
        d = p.psn - expected[p.conn];
        if (p.stale) code = `VTR_VERDICT_WINDOW;
        else if (d >= 24'h800000) code = `VTR_VERDICT_DUPLICATE;
        else if (d >= 64) code = `VTR_VERDICT_WINDOW;
        else if (d != 0 && received[p.conn][d]) code = `VTR_VERDICT_DUPLICATE;
        else if (needs_range(received[p.conn], d) && ranges_of(received[p.conn]) >= GAP_RANGES)
          code = `VTR_VERDICT_NO_RANGE;
        else code = `VTR_VERDICT_ACCEPT;
        if (verdict_code != code[1:0] || verdict_psn != p.psn)
          fail($sformatf(
               "verdict %0d for psn %0h, model %0d psn %0h", verdict_code, verdict_psn, code, p.psn
               ));
        if (verdict_stale != p.stale)
          fail($sformatf("psn %0h stale flag %0d, model %0d", p.psn, verdict_stale, p.stale));
        above_mark = p.psn - mark_psn[p.conn];
        barred = (code == `VTR_VERDICT_ACCEPT) && mark_valid[p.conn] && above_mark != 0 &&
            above_mark < 64;
        if (code == `VTR_VERDICT_ACCEPT && verdict_barred != barred)
          fail($sformatf(
               "conn %0d psn %0h barred %0d, model %0d (mark %0d at %0h)",
               p.conn,
               p.psn,
               verdict_barred,
               barred,
               mark_valid[p.conn],
               mark_psn[p.conn]
               ));
        if (!decide_commit) begin
          drop_stale_expected.push_back(p.stale);
          drop_barred_expected.push_back(barred);
        end
        syndrome = judge(p);
        // A READ_REQUEST whose slot was asked for before a deregister blocked
        // its region is admitted, and its slot request is the only sign of it.
        if (p.opcode == `VTR_OPC_READ_REQ && p.maybe && code == `VTR_VERDICT_ACCEPT && !barred &&
            syndrome == `VTR_SYN_ACCESS && rslot_grants.size() != 0)
          syndrome = `VTR_SYN_OK;
        accept_ok = (code == `VTR_VERDICT_ACCEPT) && !barred &&
            (syndrome == `VTR_SYN_OK || syndrome == SYN_HOST);
        pend_drop = accept_ok && d != 0 && !pend_free && (p.opcode == `VTR_OPC_READ_REQ ||
            (p.flags[`VTR_FLAG_LAST] && (p.opcode == `VTR_OPC_SEND || p.opcode == `VTR_OPC_READ_RESP)));
        optional_nak = 0;
        if (pend_drop) begin
          // A packet of a region being deregistered may be NAKed instead.
          accept_ok = 0;
          optional_nak = p.maybe;
          syndrome = `VTR_SYN_ACCESS;
        end
        if (p.opcode == `VTR_OPC_READ_REQ && accept_ok) begin
          if (rslot_grants.size() == 0) fail("no slot answer seen");
          else if (!rslot_grants.pop_front()) begin
            accept_ok = 0;
            syndrome  = `VTR_SYN_RNR;
          end
        end
        if (p.maybe && code == `VTR_VERDICT_ACCEPT && accept_ok && !decide_commit) begin
          accept_ok = 0;
          syndrome  = `VTR_SYN_ACCESS;
        end
        if (decide_commit != accept_ok)
          fail($sformatf(
               "conn %0d psn %0h opcode %0d commit %0d, model %0d (syndrome %0d)",
               p.conn,
               p.psn,
               p.opcode,
               decide_commit,
               accept_ok,
               syndrome
               ));
        if (code == `VTR_VERDICT_DUPLICATE) dup_expected++;
        if (barred) barred_drops++;

        // An access NAK marks its PSN. Where the model allows a NAK or a
        // no-range drop, the mark follows the outcome taken.
        expect_mark = (code == `VTR_VERDICT_ACCEPT) && !barred && !accept_ok && !pend_drop &&
            syndrome == `VTR_SYN_ACCESS;
        if (pend_drop && optional_nak) expect_mark = decide_mark;
        if (decide_mark != expect_mark)
          fail($sformatf(
               "conn %0d psn %0h refusal mark %0d, model %0d",
               p.conn,
               p.psn,
               decide_mark,
               expect_mark
               ));
        if (expect_mark) begin
          mark_valid[p.conn] = 1'b1;
          mark_psn[p.conn]   = p.psn;
          marks_set++;
        end
        if (decide_commit && mark_valid[p.conn] && p.psn == mark_psn[p.conn])
          mark_valid[p.conn] = 1'b0;

        if (code == `VTR_VERDICT_ACCEPT && !barred && !accept_ok && (!pend_drop || optional_nak)) begin
          nak_expected.push_back(syndrome);
          nak_psn_expected.push_back(p.psn);
          nak_optional.push_back(optional_nak);
        end
        if (!decide_commit) begin
          if (code == `VTR_VERDICT_ACCEPT && !barred && !accept_ok && !pend_drop && !p.maybe)
            drop_cause_expected.push_back(cause_of(syndrome));
          else drop_cause_expected.push_back(-1);
        end
        if (pend_drop) pend_drops++;
        if (!decide_commit && !p.stray && code != `VTR_VERDICT_DUPLICATE)
          resend.push_back(repair(p));
        if (pend_reserve != (decide_commit && d != 0 && (p.opcode == `VTR_OPC_READ_REQ ||
            (p.flags[`VTR_FLAG_LAST] && (p.opcode == `VTR_OPC_SEND || p.opcode == `VTR_OPC_READ_RESP)))))
          fail($sformatf("conn %0d psn %0h pending reservation %0d", p.conn, p.psn, pend_reserve));
        if (decide_commit) begin
          commits++;
          if (stream_timing) stream_commits.push_back(cycle);
          received[p.conn][d] = 1'b1;
          while (received[p.conn][0] || d == 0) begin
            received[p.conn] = received[p.conn] >> 1;
            expected[p.conn]++;
            d = 24'hFFFFFF;
          end
          if (verdict_expected != expected[p.conn])
            fail($sformatf("snapshot %0h, model %0h", verdict_expected, expected[p.conn]));
          p.host_error = (syndrome == SYN_HOST);
          if (p.host_error) host_errors++;
          else apply_writes(p);
          committed.push_back(p);
          commit_cycle.push_back(cycle);
          commit_snapshot.push_back(expected[p.conn]);
        end
      end
    end
  end

  // Missing ranges of the gap tracker: runs of missing PSNs below the highest
  // received one, and whether receiving offset d opens or splits one.
  function automatic int top_of(bit [63:0] map);
    for (int i = 63; i > 0; i--) if (map[i]) return i + 1;
    return 0;
  endfunction

  function automatic int ranges_of(bit [63:0] map);
    int count;
    count = 0;
    for (int i = 0; i < top_of(map); i++) if (!map[i] && (i == 0 || map[i-1])) count++;
    return count;
  endfunction

  function automatic bit needs_range(bit [63:0] map, int d);
    int top;
    top = top_of(map);
    if (d >= top) return d > top;
    return d > 0 && !map[d-1] && !map[d+1];
  endfunction

  // Admission refuses under the lowest-numbered cause that applies: RNR,
  // then ACCESS, then INVALID. Pages are translated only for a packet that
  // passed every other check.
  function automatic int cause_of(int syndrome);
    case (syndrome)
      `VTR_SYN_RNR:    return `VTR_DROP_RNR;
      `VTR_SYN_ACCESS: return `VTR_DROP_ACCESS;
      default:         return `VTR_DROP_INVALID;
    endcase
  endfunction

  function automatic int judge(packet_t p);
    int mtu;
    bit last;
    bit first;
    bit invalid;
    longint unsigned va;
    mtu   = 1024 << conn_mtu[p.conn];
    last  = p.flags[`VTR_FLAG_LAST];
    first = p.flags[`VTR_FLAG_FIRST];
    if (p.opcode == `VTR_OPC_READ_REQ) begin
      if (!access_ok(p.key, p.conn, p.vaddr, p.msg_len, `VTR_ACC_REMOTE_READ, 0))
        return `VTR_SYN_ACCESS;
      if (p.msg_len[31]) return `VTR_SYN_INVALID;
      return `VTR_SYN_OK;
    end
    invalid = (p.opcode == `VTR_OPC_READ_RESP && p.unmatched) || p.len > mtu ||
        (!last && p.len != mtu) || (p.offset % mtu) != 0 ||
        longint'(p.offset) + p.len > longint'(p.msg_len) || first != (p.offset == 0) ||
        last != (longint'(p.offset) + p.len == longint'(p.msg_len));
    if (p.opcode == `VTR_OPC_SEND) begin
      if (!rdesc_posted(p.conn, p.msg_id)) return `VTR_SYN_RNR;
      if (p.msg_len > 32'h800) return `VTR_SYN_ACCESS;
      va = rdesc_buffer(p.conn, p.msg_id) + p.offset;
      if (!access_ok(regions[send_region].key, p.conn, va, p.len, `VTR_ACC_LOCAL_WRITE, 0))
        return `VTR_SYN_ACCESS;
      if (invalid) return `VTR_SYN_INVALID;
      return pages_syndrome(send_region, va, p.len);
    end
    va = p.vaddr + p.offset;
    if (!access_ok(
            p.key,
            p.conn,
            va,
            p.len,
            p.opcode == `VTR_OPC_WRITE ? `VTR_ACC_REMOTE_WRITE : `VTR_ACC_LOCAL_WRITE,
            0
        ))
      return `VTR_SYN_ACCESS;
    if (invalid) return `VTR_SYN_INVALID;
    return pages_syndrome(p.key[9:0], va, p.len);
  endfunction

  // The first page and then the last is translated, and the first failure
  // decides: a host error on the walk read, or an absent page.
  function automatic int pages_syndrome(int index, longint unsigned va, int len);
    longint unsigned a;
    if (len == 0) return `VTR_SYN_OK;
    for (int k = 0; k < 2; k++) begin
      a = (k == 0) ? va : va + len - 1;
      if (walk_fails(index, a)) return SYN_HOST;
      if (translate(index, a) < 0) return `VTR_SYN_ACCESS;
    end
    return `VTR_SYN_OK;
  endfunction

  // RESENDS
  // A refused or dropped packet is sent again, as its sender would after the
  // NAK or the timeout, so the expected PSN keeps moving. A packet that no
  // resend could make acceptable is turned into a WRITE to region 1.
  packet_t resend[$];

  function automatic packet_t repair(packet_t p);
    packet_t r;
    int mtu;
    r = p;
    r.maybe = 0;
    r.unmatched = 0;
    r.stale = 0;
    mtu = 1024 << conn_mtu[p.conn];
    if (r.opcode != `VTR_OPC_READ_REQ) r.offset = r.offset & ~32'(mtu - 1);
    if (judge(r) == `VTR_SYN_OK) return r;
    if (r.opcode == `VTR_OPC_SEND) r.opcode = `VTR_OPC_WRITE;
    r.key   = regions[1].key;
    r.vaddr = regions[1].base + 64 * rng.below(256);
    return r;
  endfunction

  function automatic void apply_writes(packet_t p);
    longint unsigned va;
    int index;
    longint pa;
    if (p.opcode == `VTR_OPC_READ_REQ) return;
    if (p.opcode == `VTR_OPC_SEND) begin
      va = rdesc_buffer(p.conn, p.msg_id) + p.offset;
      index = send_region;
    end else begin
      va = p.vaddr + p.offset;
      index = p.key[9:0];
    end
    for (int i = 0; i < p.len; i++) begin
      pa = translate(index, va + i);
      expected_image[pa] = p.data[i];
    end
  endfunction

  // PLACED MONITOR
  // A placed event must follow the landing of every byte its packet wrote.

  always @(posedge clk) begin
    if (!rst && placed_valid && placed_ready) begin
      packet_t p;
      longint c;
      bit [23:0] snapshot;
      if (committed.size() == 0) fail("placed event with nothing committed");
      else begin
        p = committed.pop_front();
        c = commit_cycle.pop_front();
        snapshot = commit_snapshot.pop_front();
        if (placed_conn != p.conn || placed_psn != p.psn || placed_opcode != p.opcode)
          fail($sformatf(
               "placed conn %0d psn %0h, expected conn %0d psn %0h",
               placed_conn,
               placed_psn,
               p.conn,
               p.psn
               ));
        if (placed_snap_psn != snapshot) fail("placed snapshot differs from its commit");
        if (placed_error != p.host_error)
          fail($sformatf("psn %0h write error %0d, model %0d", p.psn, placed_error, p.host_error));
        if (!p.host_error) check_landed(p, c);
      end
    end
  end

  // LANDING MONITOR
  // Bytes of each placement burst are recorded from W and stamped with the
  // bench cycle of the burst's B response. One write ID keeps B in AW order.
  longint byte_landed[longint unsigned];
  longint unsigned burst_address[$];
  longint unsigned burst_bytes[$][$];
  longint unsigned open_bytes[$];
  int w_beat = 0;

  always @(posedge clk) begin
    if (rst) begin
      burst_address = {};
      burst_bytes = {};
      open_bytes = {};
      w_beat = 0;
    end else begin
      if (place_aw_valid && place_aw_ready) burst_address.push_back(place_aw_addr);
      if (place_w_valid && place_w_ready) begin
        longint unsigned beat_address;
        beat_address = ((burst_address[burst_bytes.size()] >> 6) + 64'(w_beat)) << 6;
        for (int lane = 0; lane < 64; lane++)
        if (place_w_strb[lane]) open_bytes.push_back(beat_address + 64'(lane));
        w_beat++;
        if (place_w_last) begin
          burst_bytes.push_back(open_bytes);
          open_bytes = {};
          w_beat = 0;
        end
      end
      if (place_b_valid && place_b_ready) begin
        if (burst_bytes.size() == 0) fail("placement B with no burst written");
        else begin
          foreach (burst_bytes[0][i]) byte_landed[burst_bytes[0][i]] = cycle;
          void'(burst_address.pop_front());
          burst_bytes.pop_front();
        end
      end
    end
  end

  function automatic bit landed_since(packet_t p, longint since);
    longint unsigned va;
    int index;
    if (p.opcode == `VTR_OPC_READ_REQ || p.len == 0 || p.host_error) return 1;
    va = p.vaddr + p.offset;
    index = p.key[9:0];
    for (int i = 0; i < p.len; i++)
    if (!byte_landed.exists(translate(index, va + i)) || byte_landed[translate(index, va + i)] < since)
      return 0;
    return 1;
  endfunction

  function automatic void check_landed(packet_t p, longint since);
    longint unsigned va;
    int index;
    longint pa;
    if (p.opcode == `VTR_OPC_READ_REQ || p.len == 0) return;
    if (p.opcode == `VTR_OPC_SEND) begin
      va = rdesc_buffer(p.conn, p.msg_id) + p.offset;
      index = send_region;
    end else begin
      va = p.vaddr + p.offset;
      index = p.key[9:0];
    end
    for (int i = 0; i < p.len; i++) begin
      pa = translate(index, va + i);
      if (!byte_landed.exists(pa) || byte_landed[pa] < since) begin
        fail($sformatf("placed psn %0h before byte %0d landed", p.psn, i));
        return;
      end
    end
  endfunction

  // NAK, DUPLICATE AND DROP MONITORS

  always @(posedge clk) begin
    if (!rst && nak_valid && nak_ready) begin
      naks++;
      if (nak_expected.size() == 0) fail("unexpected NAK");
      else begin
        int syndrome;
        bit [23:0] psn;
        while (nak_optional.size() > 1 && nak_optional[0] && nak_psn_expected[0] != nak_psn) begin
          void'(nak_expected.pop_front());
          void'(nak_psn_expected.pop_front());
          void'(nak_optional.pop_front());
        end
        syndrome = nak_expected.pop_front();
        psn = nak_psn_expected.pop_front();
        void'(nak_optional.pop_front());
        if (nak_syndrome < 4) naks_by_syndrome[nak_syndrome]++;
        if (nak_syndrome != syndrome[7:0] || nak_psn != psn)
          fail(
              $sformatf(
              "NAK syndrome %0d psn %0h, expected %0d psn %0h", nak_syndrome, nak_psn, syndrome, psn
              ));
      end
    end
    if (!rst && dup_valid && dup_ready) begin
      dup_expected--;
      if (dup_expected < 0) fail("unexpected duplicate ACK request");
    end
    if (!rst && drop_valid) begin
      drops++;
      if (drop_stale_expected.size() == 0) fail("drop with no decision");
      else if (drop_stale_expected.pop_front() != (drop_cause == `VTR_DROP_NOT_READY))
        fail($sformatf("drop cause %0d, stale generations alone are NOT_READY", drop_cause));
      if (drop_barred_expected.size() != 0 && drop_barred_expected.pop_front() &&
          drop_cause != `VTR_DROP_ACCESS)
        fail($sformatf("drop cause %0d above a refused PSN, expected ACCESS", drop_cause));
      if (drop_cause_expected.size() != 0) begin
        int cause;
        cause = drop_cause_expected.pop_front();
        if (cause >= 0 && drop_cause != cause[`VTR_DROP_W-1:0])
          fail($sformatf("drop cause %0d for a refusal, expected %0d", drop_cause, cause));
      end
      if (drop_cause == `VTR_DROP_NOT_READY) stale_drops++;
    end
  end

  // AW MONITOR, for the final image check
  always @(posedge clk) begin
    if (!rst && place_aw_valid && place_aw_ready) begin
      touched_block[place_aw_addr>>12] = 1'b1;
      if ((place_aw_addr & 64'hFFF) + (place_aw_len + 1) * 64 > 4096) fail("burst crosses 4 KiB");
    end
  end

  // ACK ENGINE STAND-IN
  // As in the ACK engine, only a reservation lowers pend_free. Entries come
  // back at random, standing in for the placed PSN passing them.
  localparam int PEND_LIMIT = 1;
  int pend_taken = 0;
  bit pend_hold = 0;  // keep every entry taken
  assign pend_free = !rst && (pend_taken < PEND_LIMIT);
  always @(posedge clk) begin
    if (!rst && pend_reserve) pend_reserves++;
    if (rst) pend_taken <= 0;
    else if (rng != null)
      pend_taken <= pend_taken + (pend_reserve ? 1 : 0) - ((pend_taken > 0 && !pend_hold && rng.percent(
          1
      )) ? 1 : 0);
  end

  // WORK-QUEUE FETCH STAND-IN
  // Lookups are taken back to back and answered in order rdesc_latency
  // cycles later, as the receive cache answers, with room for eight.
  typedef struct {
    longint due;
    bit hit;
    longint unsigned addr;
  } rdesc_answer_t;
  rdesc_answer_t rdesc_queue[$];
  int rdesc_latency = 2;
  assign rdesc_ready = !rst && rdesc_queue.size() < 8;
  always @(posedge clk) begin
    if (rst) begin
      rdesc_queue = {};
      rdesc_rsp_valid <= 1'b0;
    end else begin
      if (rdesc_rsp_valid && rdesc_rsp_ready) void'(rdesc_queue.pop_front());
      if (rdesc_valid && rdesc_ready) begin
        rdesc_answer_t answer;
        answer.due = cycle + rdesc_latency - 1;
        answer.hit = rdesc_posted(rdesc_conn, rdesc_seq);
        answer.addr = rdesc_buffer(rdesc_conn, rdesc_seq);
        rdesc_queue.push_back(answer);
      end
      rdesc_rsp_valid <= rdesc_queue.size() > 0 && rdesc_queue[0].due <= cycle;
      if (rdesc_queue.size() > 0) begin
        rdesc_hit  <= rdesc_queue[0].hit;
        rdesc_addr <= rdesc_queue[0].addr;
      end
      rdesc_key    <= regions[send_region].key;
      rdesc_length <= 32'h800;
    end
  end

  logic rslot_busy = 1'b0;
  assign rslot_ready = !rst && !rslot_busy;
  always @(posedge clk) begin
    if (rst) begin
      rslot_busy <= 1'b0;
      rslot_rsp_valid <= 1'b0;
    end else begin
      if (rslot_valid && rslot_ready) begin
        bit grant;
        grant = rng.percent(75);
        rslot_busy      <= 1'b1;
        rslot_rsp_valid <= 1'b1;
        rslot_granted   <= grant;
        rslot_grants.push_back(grant);
      end
      if (rslot_rsp_valid && rslot_rsp_ready) begin
        rslot_rsp_valid <= 1'b0;
        rslot_busy      <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================

  task automatic command(bit [1:0] op, int index, int conn);
    @(negedge clk);
    cmd_valid  <= 1'b1;
    cmd_op     <= op;
    cmd_region <= 10'(index);
    cmd_conn   <= CONN_W'(conn);
    if (op == `VTR_PLC_CMD_REGISTER) begin
      cmd_rights <= regions[index].rights;
      cmd_page   <= regions[index].page;
      cmd_key    <= regions[index].key;
      cmd_pd     <= regions[index].pd;
      cmd_base   <= regions[index].base;
      cmd_length <= regions[index].length;
      cmd_table  <= regions[index].table_base;
    end else begin
      cmd_pd  <= conn < CONNS_MADE ? conn_pd[conn] : 16'd0;
      cmd_mtu <= conn < CONNS_MADE ? conn_mtu[conn] : 2'd0;
    end
    do @(negedge clk); while (!cmd_fired);
    cmd_valid <= 1'b0;
    while (!cmd_done) @(negedge clk);
    if (cmd_status != 0) fail($sformatf("command %0d status %0d", op, cmd_status));
  endtask

  // Regions: 0 and 1 with 4 KiB pages, 2 with 64 KiB, 3 with 2 MiB, 4 without
  // remote write, 5 in another domain. Every 7th page of region 0 is absent.
  task automatic build_regions();
    longint unsigned frame;
    frame = PHYS_BASE;
    for (int r = 0; r < REGIONS_USED; r++) begin
      int s;
      int pages;
      regions[r].valid = 1;
      regions[r].key = {22'(rng.next32()), 10'(r)};
      regions[r].pd = (r == 5) ? 16'h77 : 16'h10;
      regions[r].page = (r == 2) ? `VTR_PAGE_64K : ((r == 3) ? `VTR_PAGE_2M : `VTR_PAGE_4K);
      s = shift_of(regions[r].page);
      regions[r].base = 64'h0000_1000_0000_0000 + 64'h0100_0000 * r + (rng.below(64) << 6) +
          ((r == 3) ? 64'h0 : 64'h0);
      regions[r].length = (r == 3) ? 64'h30_0000 : ((r == 2) ? 64'h2_8000 : 64'h1_0000);
      regions[r].rights = (r == 4) ? 4'b0111 : 4'b1111;
      regions[r].table_base = 64'h0000_0020_0000_0000 + 64'h10_0000 * r;
      pages = int'(((regions[r].base + regions[r].length - 1) >> s) - (regions[r].base >> s)) + 1;
      frame = (frame + (64'd1 << s) - 1) & ~((64'd1 << s) - 1);
      for (int p = 0; p < pages; p++) begin
        bit [63:0] entry;
        entry = frame + 64'(pages - 1 - p) * (64'd1 << s);
        entry[0] = !(r == 0 && (p % 7) == 3);
        mem.write64(regions[r].table_base + 8 * p, entry);
      end
      frame += 64'(pages) * (64'd1 << s);
      dereg_pending[r] = 0;
    end
    walk_error_low  = regions[0].table_base + 64;
    walk_error_high = regions[0].table_base + 128;
    mem.add_error(walk_error_low, walk_error_high, 2'b10, 1'b1, 1'b0);
  endtask

  task automatic setup();
    for (int c = 0; c < CONNS_USED; c++) begin
      expected[c]   = 24'd0;
      received[c]   = 64'd0;
      mark_valid[c] = 1'b0;
      command(`VTR_PLC_CMD_CONN, 0, c);
    end
    for (int r = 0; r < REGIONS_USED; r++) command(`VTR_PLC_CMD_REGISTER, r, 0);
  endtask

  // One packet into the ingress buffer and onto the packet port.
  task automatic send_packet(packet_t p);
    int beats;
    int position;
    p.header = rng.percent(50) ? `VTR_PAYLOAD_OFS4 : `VTR_PAYLOAD_OFS6;
    beats = (p.header + p.len + 4 + 63) / 64;
    @(negedge clk);
    while (ingress_used + beats > INGRESS_BEATS) @(negedge clk);
    p.frame_start = ingress_head;
    p.frame_beats = beats;
    for (int b = 0; b < beats; b++) ingress[(ingress_head+b)%INGRESS_BEATS] = {16{rng.next32()}};
    for (int i = 0; i < p.len; i++) begin
      position = (p.frame_start * 64 + p.header + i) % (INGRESS_BEATS * 64);
      ingress[position/64][8*(position%64)+:8] = p.data[i];
    end
    ingress_head = (ingress_head + beats) % INGRESS_BEATS;
    ingress_used += beats;
    if (rng.percent(50)) begin
      hint_valid <= 1'b1;
      hint_conn  <= CONN_W'(p.conn);
      hint_key   <= p.key;
      hint_vaddr <= p.vaddr + p.offset;
    end
    pkt_valid          <= 1'b1;
    pkt_conn           <= CONN_W'(p.conn);
    pkt_opcode         <= p.opcode;
    pkt_flags          <= p.flags;
    pkt_psn            <= p.psn;
    pkt_msg_id         <= p.msg_id;
    pkt_offset         <= p.offset;
    pkt_msg_len        <= p.msg_len;
    pkt_key            <= p.key;
    pkt_vaddr          <= p.vaddr;
    pkt_len            <= 13'(p.opcode == `VTR_OPC_READ_REQ ? 16 : p.len);
    pkt_beat           <= ADDR_W'((p.frame_start + p.header / 64) % INGRESS_BEATS);
    pkt_byte           <= 6'(p.header % 64);
    pkt_frame_beats    <= 7'(beats);
    pkt_read_unmatched <= p.unmatched;
    pkt_gen            <= p.stale ? 8'd1 : 8'd0;
    frames_out.push_back(beats);
    sent.push_back(p);
    do @(negedge clk); while (!pkt_fired);
    hint_valid <= 1'b0;
    pkt_valid  <= 1'b0;
    if (!send_gapless) repeat (rng.below(4)) @(negedge clk);
  endtask

  bit [23:0] next_psn[CONNS_MADE];
  int stale_made = 0;
  int packets_made = 0;
  bit [15:0] next_seq[CONNS_MADE];

  // A message of random kind and size, cut into packets; some packets are
  // faulted, swapped with the next, repeated or thrown out of the window.
  task automatic make_message(output packet_t list[$]);
    packet_t p;
    int conn;
    int mtu;
    int length;
    int kind;
    int region;
    longint unsigned room;
    list = {};
    conn = rng.below(CONNS_USED);
    mtu = 1024 << conn_mtu[conn];
    kind = rng.below(100);
    p.conn = conn;
    p.maybe = 0;
    p.stray = 0;
    p.host_error = 0;
    p.unmatched = 0;
    p.stale = 0;
    p.key = 0;
    p.vaddr = 0;
    p.msg_id = 0;
    if (kind < 60) begin
      p.opcode = (kind < 50) ? `VTR_OPC_WRITE : `VTR_OPC_READ_RESP;
      region = (rng.percent(8)) ? 4 + rng.below(2) : rng.below(4);
      p.key = regions[region].key;
      if (rng.percent(3)) p.key[31:10] = ~p.key[31:10];
      length = rng.percent(20) ? rng.below(3 * mtu) : rng.below(200);
      room = regions[region].length - length;
      p.vaddr = regions[region].base +
          (rng.percent(5) ? room + 64 : rng.below(int'(room & 32'hFFFFFFF)));
    end else if (kind < 85) begin
      p.opcode = `VTR_OPC_SEND;
      p.msg_id = rng.below(10);
      length   = rng.percent(10) ? 2048 + rng.below(2048) : rng.below(2048);
    end else begin
      p.opcode = `VTR_OPC_READ_REQ;
      region = rng.below(6);
      p.key = regions[region].key;
      length = rng.below(8192);
      p.vaddr = regions[region].base + rng.below(1024);
    end
    p.msg_len = length;
    if (p.opcode == `VTR_OPC_READ_REQ) begin
      p.offset = 0;
      p.flags = 8'h18;
      p.len = 0;
      p.psn = next_psn[conn]++;
      list.push_back(p);
      return;
    end
    for (int offset = 0; offset == 0 || offset < length; offset += mtu) begin
      p.offset = offset;
      p.len = (length - offset > mtu) ? mtu : length - offset;
      p.flags = 0;
      p.flags[`VTR_FLAG_FIRST] = (offset == 0);
      p.flags[`VTR_FLAG_LAST] = (offset + p.len == length);
      if (rng.percent(2)) p.offset += 4;
      p.unmatched = (p.opcode == `VTR_OPC_READ_RESP) && rng.percent(4);
      // The twentieth packet is stale if none was before, so every run
      // meets a lookup of another generation.
      p.stale = rng.percent(2) || (stale_made == 0 && packets_made >= 20);
      if (p.stale) stale_made++;
      packets_made++;
      p.data = new[p.len];
      foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
      p.psn = next_psn[conn]++;
      list.push_back(p);
      if (length == 0) break;
    end
  endtask

  task automatic traffic(int count);
    packet_t list[$];
    packet_t held[$];
    int done;
    done = 0;
    while (done < count) begin
      make_message(list);
      foreach (list[i]) held.push_back(list[i]);
      while (held.size() > 0 && done < count) begin
        packet_t p;
        if (held.size() > 1 && rng.percent(25)) begin
          p = held[1];
          held.delete(1);
        end else begin
          p = held.pop_front();
        end
        if (rng.percent(4)) begin
          packet_t stray;
          stray = p;
          stray.psn = p.psn + 24'd200;
          stray.stray = 1;
          send_packet(stray);
        end
        send_packet(p);
        if (rng.percent(5)) send_packet(p);
        if (resend.size() > 0 && rng.percent(60)) send_packet(resend.pop_front());
        done++;
      end
    end
    foreach (held[i]) send_packet(held[i]);
    while (resend.size() > 0 || sent.size() > 0) begin
      if (resend.size() > 0) send_packet(resend.pop_front());
      else @(negedge clk);
    end
  endtask

  // TRANSMIT CHECKS
  // With a region given, page n of that region is checked, to fill the cache.
  task automatic transmit_checks(int count, int only_region = -1);
    for (int n = 0; n < count; n++) begin
      int region;
      int conn;
      bit remote;
      longint unsigned va;
      int len;
      bit ok;
      longint pa;
      @(negedge clk);
      region = rng.below(REGIONS_USED);
      conn = rng.below(CONNS_USED);
      remote = rng.percent(50);
      len = rng.below(4097);
      va = regions[region].base + rng.below(int'(regions[region].length & 32'hFFFFFFF));
      if (only_region >= 0) begin
        region = only_region;
        len = 64;
        va = ((regions[region].base >> 12) + n) << 12;
        if (n == 0) va = regions[region].base;
      end
      txck_valid  <= 1'b1;
      txck_conn   <= CONN_W'(conn);
      // A fill run must fill every page, so only random checks take a bad key.
      txck_key    <= (rng.percent(5) && only_region < 0) ? regions[region].key ^ 32'h400 :
          regions[region].key;
      txck_vaddr  <= va;
      txck_len    <= 13'(len);
      txck_remote <= remote;
      do @(negedge clk); while (!txck_fired);
      txck_valid <= 1'b0;
      ok = access_ok(txck_key, conn, va, len, remote ? `VTR_ACC_REMOTE_READ : `VTR_ACC_LOCAL_READ,
                     1);
      while (!txck_answered) @(negedge clk);
      if (txck_answer_ok != ok)
        fail($sformatf("transmit check ok %0d, model %0d", txck_answer_ok, ok));
      if (txck_answer_error != txck_host_error(
              txck_key, conn, va, len, remote ? `VTR_ACC_REMOTE_READ : `VTR_ACC_LOCAL_READ
          ))
        fail($sformatf(
             "transmit check host error %0d, model %0d at %h",
             txck_answer_error,
             !txck_answer_error,
             va
             ));
      if (txck_answer_error) txck_host_errors++;
      if (ok && len > 0) begin
        pa = translate(region, va);
        if (txck_answer_paddr != pa)
          fail($sformatf("transmit paddr %0h, model %0h", txck_answer_paddr, pa));
        if (((va + len - 1) >> shift_of(
                regions[region].page
            )) != (va >> shift_of(
                regions[region].page
            ))) begin
          longint unsigned next_page;
          next_page = ((va >> shift_of(regions[region].page)) + 1) <<
              shift_of(regions[region].page);
          if (txck_answer_paddr_next != translate(region, next_page))
            fail("transmit next page differs");
        end
      end
    end
  endtask


  // TRANSMIT CHECK RATE
  // Checks of pages already in the cache are offered back to back with the
  // answers always taken, and every answer is compared in order.
  typedef struct {
    bit ok;
    bit error;
    longint unsigned paddr;
  } txck_expect_t;

  txck_expect_t rate_expected[$];
  bit rate_active = 0;
  int rate_answers = 0;
  int txck_host_errors = 0;
  longint rate_first_answer;
  longint rate_last_answer;
  longint rate_answer_cycles[$];
  int walks_most = 0;

  always @(posedge clk) begin
    if (!rst && rate_active && $countones(dut.walk_pending) > walks_most)
      walks_most = $countones(dut.walk_pending);
  end

  always @(posedge clk) begin
    if (!rst && rate_active && txck_rsp_valid && txck_rsp_ready) begin
      if (rate_expected.size() == 0) fail("transmit check answer with no check outstanding");
      else begin
        txck_expect_t wanted;
        wanted = rate_expected.pop_front();
        if (txck_ok != wanted.ok || txck_error != wanted.error ||
            (wanted.ok && txck_paddr != wanted.paddr))
          fail($sformatf(
               "transmit check ok %0d error %0d paddr %h, model %0d %0d %h",
               txck_ok,
               txck_error,
               txck_paddr,
               wanted.ok,
               wanted.error,
               wanted.paddr
               ));
      end
      if (rate_answers == 0) rate_first_answer = cycle;
      rate_answers++;
      rate_last_answer = cycle;
      rate_answer_cycles.push_back(cycle);
    end
  end

  task automatic transmit_rate(int count);
    longint unsigned va;
    longint first_cycle;
    longint cycles;
    int region;
    bit remote;
    region = 1;
    transmit_checks(17, region);
    rate_expected = {};
    rate_answers = 0;
    rate_active = 1;
    txck_ready_always = 1;
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      va = (((regions[region].base >> 12) + 1 + (n % 15)) << 12) + 64 * rng.below(63);
      remote = rng.percent(50);
      txck_valid  <= 1'b1;
      txck_conn   <= CONN_W'(n % CONNS_USED);
      txck_key    <= regions[region].key;
      txck_vaddr  <= va;
      txck_len    <= 13'd64;
      txck_remote <= remote;
      rate_expected.push_back('{1'b1, 1'b0, longint'(translate(region, va))});
      do @(negedge clk); while (!txck_fired);
      if (n == 0) first_cycle = cycle - 1;
    end
    txck_valid <= 1'b0;
    while (rate_answers < count) @(negedge clk);
    cycles = rate_last_answer - first_cycle + 1;
    $display(
        "MEASURE placement_txck_rate: %0d transmit checks on cache hits answered in %0d cycles, %0.2f a cycle (target 1, make test)",
        count, cycles, real'(count) / real'(cycles));
    if (cycles > count + 16) fail($sformatf("%0d transmit checks took %0d cycles", count, cycles));
    txck_ready_always = 0;

    // Misses, faults and host errors back to back: answers stay in order
    // while the walks behind a miss overlap.
    rate_answers = 0;
    for (int n = 0; n < 100; n++) begin
      int len;
      int right;
      bit [31:0] key;
      region = rng.below(REGIONS_USED);
      len = 1 + rng.below(4096);
      va = regions[region].base + rng.below(int'(regions[region].length & 32'hFFFFFFF));
      remote = rng.percent(50);
      key = rng.percent(5) ? regions[region].key ^ 32'h400 : regions[region].key;
      right = remote ? `VTR_ACC_REMOTE_READ : `VTR_ACC_LOCAL_READ;
      txck_valid  <= 1'b1;
      txck_conn   <= CONN_W'(n % CONNS_USED);
      txck_key    <= key;
      txck_vaddr  <= va;
      txck_len    <= 13'(len);
      txck_remote <= remote;
      rate_expected.push_back('{access_ok(key, n % CONNS_USED, va, len, right, 1),
                              txck_host_error(key, n % CONNS_USED, va, len, right),
                              longint'(translate(region, va))});
      do @(negedge clk); while (!txck_fired);
    end
    txck_valid <= 1'b0;
    while (rate_answers < 100) @(negedge clk);
    rate_active = 0;
  endtask

  // TRANSMIT CHECK RATE ON MISSES
  // Every check touches a page of its own at 1 us of host latency, the case
  // of one region for each paced connection. Only even pages are asked,
  // because a walk also fills the next page of its line.
  task automatic transmit_miss_rate(int count);
    longint unsigned va;
    longint first_cycle;
    longint span;
    real per_check;
    bit remote;

    miss_region_setup();
    mem.set_latency(333, 0);

    rate_expected = {};
    rate_answers = 0;
    walks_most = 0;
    rate_active = 1;
    txck_ready_always = 1;
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      va = regions[MISS_REGION].base + (64'(2 * n) << 12) + 64 * rng.below(63);
      remote = rng.percent(50);
      txck_valid  <= 1'b1;
      txck_conn   <= CONN_W'(n % CONNS_USED);
      txck_key    <= regions[MISS_REGION].key;
      txck_vaddr  <= va;
      txck_len    <= 13'd64;
      txck_remote <= remote;
      rate_expected.push_back('{1'b1, 1'b0, longint'(translate(MISS_REGION, va))});
      do @(negedge clk); while (!txck_fired);
      if (n == 0) first_cycle = cycle - 1;
    end
    txck_valid <= 1'b0;
    while (rate_answers < count) @(negedge clk);

    // The first answer waits one walk, so the rate is taken after it.
    span = rate_last_answer - rate_first_answer;
    per_check = real'(span) / real'(count - 1);
    $display(
        "MEASURE placement_txck_miss_rate: %0d transmit checks, each missing at 333 cycles of host latency, answered one every %0.2f cycles after the first at %0d cycles (target 20, make test)",
        count, per_check, rate_first_answer - first_cycle);
    $display("at most %0d walks outstanding", walks_most);
    if (span > 64'(20 * (count - 1)))
      fail($sformatf("transmit checks on misses took %0.2f cycles each", per_check));
    rate_active = 0;
    txck_ready_always = 0;
    mem.set_latency(latency, latency / 2);
  endtask

  // TRANSMIT PAGE STREAM
  // One stream of 4 KiB checks, each starting 65 bytes into its page, so
  // it ends in the next page. They are offered one every 223 cycles at 333
  // cycles of host latency, the pace of 50 Gb/s, over pages 900 on, and a
  // page opens a line of the page table at every eighth check. After the
  // first checks, each must be answered within a bound of its offer.
  task automatic transmit_page_stream(int count);
    localparam int START_PAGE = 900;
    localparam int INTERVAL = 223;
    localparam int SETTLE = 4;  // checks whose pages were not walked ahead
    localparam int WAIT_LIMIT = 20;
    longint unsigned va;
    longint offers[$];
    longint wait_cycles;
    longint wait_most;
    longint wait_least;
    int wait_most_at;

    miss_region_setup();
    mem.set_latency(333, 0);
    rate_expected = {};
    rate_answer_cycles = {};
    rate_answers = 0;
    rate_active = 1;
    txck_ready_always = 1;
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      va = regions[MISS_REGION].base + (64'(START_PAGE + n) << 12) + 64'h41;
      txck_valid  <= 1'b1;
      txck_conn   <= CONN_W'(0);
      txck_key    <= regions[MISS_REGION].key;
      txck_vaddr  <= va;
      txck_len    <= 13'd4096;
      txck_remote <= 1'b0;
      rate_expected.push_back('{1'b1, 1'b0, longint'(translate(MISS_REGION, va))});
      do @(negedge clk); while (!txck_fired);
      offers.push_back(cycle - 1);
      txck_valid <= 1'b0;
      repeat (INTERVAL - 1) @(negedge clk);
    end
    while (rate_answers < count) @(negedge clk);

    wait_most = 0;
    wait_least = 64'h7FFF_FFFF;
    wait_most_at = 0;
    for (int n = SETTLE; n < count; n++) begin
      wait_cycles = rate_answer_cycles[n] - offers[n];
      if (wait_cycles > wait_most) begin
        wait_most = wait_cycles;
        wait_most_at = n;
      end
      if (wait_cycles < wait_least) wait_least = wait_cycles;
    end
    $display(
        "MEASURE placement_txck_stream: %0d transmit checks of 4 KiB over consecutive pages, one every %0d cycles at 333 cycles of host latency, answered %0d to %0d cycles after their offer after the first %0d, the latest at page %0d (target %0d, make test)",
        count, INTERVAL, wait_least, wait_most, SETTLE, START_PAGE + wait_most_at + 1, WAIT_LIMIT);
    if (wait_most > WAIT_LIMIT)
      fail($sformatf("the check of pages %0d and %0d was answered %0d cycles after its offer",
                     START_PAGE + wait_most_at, START_PAGE + wait_most_at + 1, wait_most));
    rate_active = 0;
    txck_ready_always = 0;
    mem.set_latency(latency, latency / 2);
  endtask

  // A region of 4 MiB in 4 KiB pages, every page present.
  task automatic miss_region_setup();
    longint unsigned frame;
    if (regions[MISS_REGION].valid) return;
    regions[MISS_REGION].valid = 1;
    regions[MISS_REGION].key = {22'h2C5A3, 10'(MISS_REGION)};
    regions[MISS_REGION].pd = 16'h10;
    regions[MISS_REGION].page = `VTR_PAGE_4K;
    regions[MISS_REGION].base = 64'h0000_1000_0000_0000 + 64'h0100_0000 * MISS_REGION;
    regions[MISS_REGION].length = 64'(MISS_PAGES) << 12;
    regions[MISS_REGION].rights = 4'b1111;
    regions[MISS_REGION].table_base = 64'h0000_0020_0000_0000 + 64'h10_0000 * MISS_REGION;
    frame = PHYS_BASE + 64'h1_0000_0000;
    for (int p = 0; p < MISS_PAGES; p++) begin
      bit [63:0] entry;
      entry = frame + 64'(MISS_PAGES - 1 - p) * 64'h1000;
      entry[0] = 1'b1;
      mem.write64(regions[MISS_REGION].table_base + 8 * p, entry);
    end
    command(`VTR_PLC_CMD_REGISTER, MISS_REGION, 0);
  endtask

  // SEND STREAMS OVER PAGES
  // Each connection's receive buffers follow one another in the 4 MiB
  // region, each at a random byte of a 64-byte line with one free line after
  // it, and the connections' runs follow one another. Connection 0 starts on
  // the last line of page 7, whose entry ends its line of the page table.
  // After one SEND of each connection, the rest are offered round robin one
  // every six cycles at 333 cycles of host latency, and each must be
  // admitted within a bound of its offer, so none waits for a walk.
  bit stream_timing = 0;
  longint stream_commits[$];
  bit stream_filled[longint unsigned];  // module scope, so forks may write it in Verilator

  task automatic send_streams(int conns, int per_conn);
    localparam int LAG_LIMIT = 40;
    longint unsigned line;
    longint unsigned start;
    longint first_cycle;
    longint lag;
    longint lag_most;
    int lag_at;
    int admit_walks;
    int rewalks;
    int count;
    miss_region_setup();
    for (int c = CONNS_USED; c < conns; c++) begin
      expected[c]   = 24'd0;
      received[c]   = 64'd0;
      mark_valid[c] = 1'b0;
      next_psn[c]   = 24'd0;
      command(`VTR_PLC_CMD_CONN, 0, c);
    end
    drain();
    line = (regions[MISS_REGION].base >> 6) + 8 * 64 - 1;
    for (int c = 0; c < conns; c++) begin
      stream_buffer[c] = {};
      for (int n = 0; n < per_conn; n++) begin
        start = (line << 6) + 64'(c == 0 && n == 0 ? 1 + rng.below(63) : rng.below(64));
        stream_buffer[c].push_back(start);
        line = ((start + 63) >> 6) + 2;
      end
    end
    stream_on = 1;
    send_region = MISS_REGION;
    mem.set_latency(333, 0);
    send_gapless = 1;
    placed_ready_always = 1;

    for (int c = 0; c < conns; c++) send_stream_packet(c, 0);
    drain();

    stream_commits = {};
    stream_timing = 1;
    admit_walks = 0;
    rewalks = 0;
    stream_filled.delete();
    count = (per_conn - 1) * conns;
    @(negedge clk);
    first_cycle = cycle;
    // A walk that admission asks for a page the cache was filled with before
    // means the page was evicted while live or the fill was not seen.
    fork
      begin : count_walks
        forever begin
          @(posedge clk);
          if (dut.admit.m_walk_valid && dut.admit.m_walk_ready) begin
            admit_walks++;
            if (stream_filled.exists(dut.admit.m_walk_vpn)) rewalks++;
          end
          if (dut.xlat.fill_valid && dut.xlat.fill_region == MISS_REGION)
            stream_filled[dut.xlat.fill_vpn] = 1'b1;
        end
      end
    join_none
    for (int k = 0; k < count; k++) begin
      while (cycle < first_cycle + 6 * k) @(negedge clk);
      send_stream_packet(k % conns, 1 + k / conns);
    end
    while (stream_commits.size() < count) @(negedge clk);
    disable count_walks;
    stream_timing = 0;
    lag_most = 0;
    lag_at = 0;
    foreach (stream_commits[k]) begin
      lag = stream_commits[k] - (first_cycle + 6 * k);
      if (lag > lag_most) begin
        lag_most = lag;
        lag_at   = k;
      end
    end
    $display(
        "MEASURE placement_send_streams: %0d 64-byte SENDs over %0d buffer streams offered one every 6 cycles at 333 cycles of host latency, admitted at most %0d cycles after the offer (SEND %0d), %0d admission walks, %0d of pages filled before (target 40 cycles, make test)",
        count, conns, lag_most, lag_at, admit_walks, rewalks);
    if (lag_most > LAG_LIMIT)
      fail($sformatf("SEND %0d admitted %0d cycles after its offer", lag_at, lag_most));
    if (rewalks > 0) fail($sformatf("admission walked %0d pages that had been filled", rewalks));
    send_gapless = 0;
    placed_ready_always = 0;
    mem.set_latency(latency, latency / 2);
  endtask

  task automatic send_stream_packet(int conn, int number);
    packet_t p;
    p.conn = conn;
    p.opcode = `VTR_OPC_SEND;
    p.flags = 8'h18;
    p.psn = next_psn[conn]++;
    p.msg_id = 32'(number);
    p.offset = 0;
    p.msg_len = 64;
    p.key = 0;
    p.vaddr = 0;
    p.len = 64;
    p.maybe = 0;
    p.stray = 0;
    p.host_error = 0;
    p.unmatched = 0;
    p.stale = 0;
    p.data = new[64];
    foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
    send_packet(p);
  endtask

  // ADMISSION RATE
  // 64-byte WRITEs of one connection at consecutive PSNs to pages already in
  // the cache, offered back to back with placed events always taken.
  task automatic admit_rate(int count);
    packet_t p;
    longint first_cycle;
    longint last_cycle;
    int start_commits;
    int region;
    region = 1;
    if (expected[0] != next_psn[0]) fail("connection 0 has PSNs outstanding before the rate run");
    transmit_checks(17, region);
    drain();
    send_gapless = 1;
    placed_ready_always = 1;
    start_commits = commits;
    for (int n = 0; n < count; n++) begin
      p.conn = 0;
      p.opcode = `VTR_OPC_WRITE;
      p.flags = 8'h18;
      p.psn = next_psn[0]++;
      p.msg_id = 32'(n);
      p.offset = 0;
      p.msg_len = 64;
      p.key = regions[region].key;
      p.vaddr = (((regions[region].base >> 12) + 1 + (n % 15)) << 12) + 64 * (n % 63);
      p.len = 64;
      p.maybe = 0;
      p.stray = 0;
      p.host_error = 0;
      p.unmatched = 0;
      p.stale = 0;
      p.data = new[64];
      foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
      send_packet(p);
      if (n == 0) first_cycle = cycle - 1;
    end
    while (commits < start_commits + count) @(negedge clk);
    last_cycle = cycle;
    $display(
        "MEASURE placement_admit_rate: %0d 64-byte WRITEs of one connection admitted in %0d cycles, one every %0.2f cycles (target 6, make test)",
        count, last_cycle - first_cycle, real'(last_cycle - first_cycle) / real'(count));
    if (last_cycle - first_cycle > 64'(6 * count))
      fail("admission slower than one 64-byte packet every six cycles");
    send_gapless = 0;
    placed_ready_always = 0;
  endtask

  // SEND RATE
  // One-packet SENDs of connection 0 back to back, each looking up a posted
  // descriptor of region 1, whose pages the WRITE run has cached.
  task automatic admit_send_rate(int count);
    packet_t p;
    longint first_cycle;
    longint last_cycle;
    int start_commits;
    if (expected[0] != next_psn[0]) fail("connection 0 has PSNs outstanding before the SEND run");
    drain();
    send_gapless = 1;
    placed_ready_always = 1;
    start_commits = commits;
    for (int n = 0; n < count; n++) begin
      p.conn = 0;
      p.opcode = `VTR_OPC_SEND;
      p.flags = 8'h18;
      p.psn = next_psn[0]++;
      p.msg_id = 32'(n % 8);
      p.offset = 0;
      p.msg_len = 64;
      p.key = 0;
      p.vaddr = 0;
      p.len = 64;
      p.maybe = 0;
      p.stray = 0;
      p.host_error = 0;
      p.unmatched = 0;
      p.stale = 0;
      p.data = new[64];
      foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
      send_packet(p);
      if (n == 0) first_cycle = cycle - 1;
    end
    while (commits < start_commits + count) @(negedge clk);
    last_cycle = cycle;
    $display(
        "MEASURE placement_admit_send_rate: %0d 64-byte SENDs of one connection admitted in %0d cycles, one every %0.2f cycles, descriptor answers %0d cycles after the request (target 6, make test)",
        count, last_cycle - first_cycle, real'(last_cycle - first_cycle) / real'(count),
        rdesc_latency);
    if (last_cycle - first_cycle > 64'(6 * count))
      fail("admission slower than one 64-byte SEND every six cycles");
    send_gapless = 0;
    placed_ready_always = 0;
  endtask

  // REFUSAL MARK
  // One-packet WRITEs of connection 0 at PSNs n to n + 7, offered back to
  // back in the order below. The one at n + 3 leaves the region, so it is
  // NAKed and marks n + 3. Those above it are dropped as ACCESS with no NAK,
  // while n + 2, which comes late but lies below the mark, is still placed.
  // The resends then clear the mark with n + 3 and place the rest.
  task automatic refusal_scenario();
    int order[8] = '{0, 1, 3, 4, 5, 2, 6, 7};
    packet_t list[8];
    packet_t p;
    bit [23:0] first_psn;
    int start_naks;
    int start_barred;
    int start_commits;
    int start_marks;
    drain();
    while (resend.size() > 0) begin
      send_packet(resend.pop_front());
      drain();
    end
    if (expected[0] != next_psn[0])
      fail("connection 0 has PSNs outstanding before the refusal run");
    first_psn = next_psn[0];
    for (int n = 0; n < 8; n++) begin
      p.conn = 0;
      p.opcode = `VTR_OPC_WRITE;
      p.flags = 8'h18;
      p.psn = next_psn[0]++;
      p.msg_id = 32'(n);
      p.offset = 0;
      p.msg_len = 64;
      p.key = regions[1].key;
      p.vaddr = regions[1].base + 64 * n;
      if (n == 3) p.vaddr = regions[1].base + regions[1].length;
      p.len = 64;
      p.maybe = 0;
      p.stray = 0;
      p.host_error = 0;
      p.unmatched = 0;
      p.stale = 0;
      p.data = new[64];
      foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
      list[n] = p;
    end
    start_naks = naks;
    start_barred = barred_drops;
    start_commits = commits;
    start_marks = marks_set;
    send_gapless = 1;
    foreach (order[i]) send_packet(list[order[i]]);
    send_gapless = 0;
    drain();
    if (naks - start_naks != 1 || marks_set - start_marks != 1)
      fail($sformatf(
           "refusal run: %0d NAKs and %0d marks for one fault",
           naks - start_naks,
           marks_set - start_marks
           ));
    if (barred_drops - start_barred != 4)
      fail($sformatf(
           "refusal run: %0d packets barred above the refused PSN, expected 4",
           barred_drops - start_barred
           ));
    if (commits - start_commits != 3 || expected[0] != first_psn + 24'd3)
      fail($sformatf(
           "refusal run: %0d placed and expected PSN %0h, wanted 3 and %0h",
           commits - start_commits,
           expected[0],
           first_psn + 24'd3
           ));

    // The resends, back to back, clear the mark with the refused PSN
    start_barred = barred_drops;
    send_gapless = 1;
    while (resend.size() > 0) send_packet(resend.pop_front());
    send_gapless = 0;
    drain();
    if (barred_drops != start_barred || mark_valid[0] || expected[0] != next_psn[0])
      fail($sformatf(
           "refusal run: after the resends %0d more barred, mark %0d, expected %0h of %0h",
           barred_drops - start_barred,
           mark_valid[0],
           expected[0],
           next_psn[0]
           ));
    $display("refusal run: one NAK, 4 packets barred, all placed after the resends");
  endtask

  // ADMISSION CAUSES
  // Packets at the expected PSN of connection 0 that fail two admission
  // checks each. A WRITE with a wrong key tag at offset 5 is an ACCESS
  // refusal, and a SEND with no descriptor at offset 17 an RNR refusal.
  task automatic causes_scenario();
    packet_t p;
    int start_naks[4];
    drain();
    while (resend.size() > 0) begin
      send_packet(resend.pop_front());
      drain();
    end
    if (expected[0] != next_psn[0])
      fail("connection 0 has PSNs outstanding before the causes run");
    start_naks = naks_by_syndrome;
    for (int n = 0; n < 2; n++) begin
      p.conn = 0;
      p.psn = next_psn[0]++;
      p.flags = 8'h18;
      p.len = 64;
      p.maybe = 0;
      p.stray = 0;
      p.host_error = 0;
      p.unmatched = 0;
      p.stale = 0;
      p.data = new[64];
      foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
      if (n == 0) begin
        p.opcode = `VTR_OPC_WRITE;
        p.msg_id = 0;
        p.offset = 5;
        p.key = regions[1].key ^ 32'h0000_0400;
        p.vaddr = regions[1].base;
      end else begin
        p.opcode = `VTR_OPC_SEND;
        p.msg_id = 9;
        p.offset = 17;
        p.key = 0;
        p.vaddr = 0;
      end
      p.msg_len = 64;
      send_packet(p);
      drain();
      while (resend.size() > 0) begin
        send_packet(resend.pop_front());
        drain();
      end
    end
    if (naks_by_syndrome[`VTR_SYN_ACCESS] - start_naks[`VTR_SYN_ACCESS] != 1 ||
        naks_by_syndrome[`VTR_SYN_RNR] - start_naks[`VTR_SYN_RNR] != 1 ||
        naks_by_syndrome[`VTR_SYN_INVALID] != start_naks[`VTR_SYN_INVALID])
      fail($sformatf(
           "causes run: %0d RNR, %0d ACCESS and %0d INVALID NAKs, expected 1, 1 and 0",
           naks_by_syndrome[`VTR_SYN_RNR] - start_naks[`VTR_SYN_RNR],
           naks_by_syndrome[`VTR_SYN_ACCESS] - start_naks[`VTR_SYN_ACCESS],
           naks_by_syndrome[`VTR_SYN_INVALID] - start_naks[`VTR_SYN_INVALID]
           ));
    else $display("causes run: one ACCESS and one RNR NAK for two double faults");
  endtask

  // FULL PENDING TABLE
  // Run when the traffic met no full pending table. With the ACK engine's
  // entries held, one-packet SENDs at E + 1 and E + 2 take the last entry
  // and find none, and the one dropped is placed after E.
  task automatic pending_scenario();
    packet_t list[3];
    packet_t p;
    drain();
    while (resend.size() > 0) begin
      send_packet(resend.pop_front());
      drain();
    end
    if (expected[0] != next_psn[0])
      fail("connection 0 has PSNs outstanding before the pending run");
    for (int n = 0; n < 3; n++) begin
      p.conn = 0;
      p.opcode = `VTR_OPC_SEND;
      p.flags = 8'h18;
      p.psn = next_psn[0]++;
      p.msg_id = 32'(n);
      p.offset = 0;
      p.msg_len = 64;
      p.key = 0;
      p.vaddr = 0;
      p.len = 64;
      p.maybe = 0;
      p.stray = 0;
      p.host_error = 0;
      p.unmatched = 0;
      p.stale = 0;
      p.data = new[64];
      foreach (p.data[i]) p.data[i] = 8'(1 + rng.below(255));
      list[n] = p;
    end
    pend_hold = 1;
    send_gapless = 1;
    send_packet(list[1]);
    send_packet(list[2]);
    while (sent.size() != 0) @(posedge clk);
    pend_hold = 0;
    send_packet(list[0]);
    while (resend.size() > 0) send_packet(resend.pop_front());
    send_gapless = 0;
    drain();
    $display("pending run: %0d packets met a full pending table", pend_drops);
  endtask

  assign placed_ready = !rst && !placed_hold && (placed_ready_draw || placed_ready_always);

  // B HOLD
  // The B channel is shared with CQE writes, whose responses the consumer of
  // placed events can wait for, so a placement B must never wait for it.
  // With +b_hold the placed events stop for 600 cycles in every 1,500 of
  // the random traffic, and the rate runs after it go unhindered.
  always @(negedge clk) begin
    placed_hold <= b_hold_on && ((cycle % 1500) >= 900);
  end

  always @(posedge clk) begin
    if (!rst && init_done && place_b_valid && !place_b_ready)
      fail("a placement B response waited for the fence");
  end
  assign nak_ready = !rst && nak_ready_draw;
  assign dup_ready = !rst && dup_ready_draw;
  assign txck_rsp_ready = !rst && (txck_ready_draw || txck_ready_always);

  // FINAL IMAGE
  task automatic check_image();
    int checked;
    checked = 0;
    foreach (touched_block[block]) begin
      for (longint unsigned a = block << 12; a < (block + 1) << 12; a++) begin
        bit [7:0] want;
        want = expected_image.exists(a) ? expected_image[a] : 8'h00;
        if (mem.read_byte(a) != want) begin
          fail($sformatf("host byte %0h is %0h, expected %0h", a, mem.read_byte(a), want));
          return;
        end
        checked++;
      end
    end
    $display("image check: %0d bytes in %0d blocks", checked, touched_block.size());
  endtask

  function automatic int naks_owed();
    int count;
    count = 0;
    foreach (nak_optional[i]) if (!nak_optional[i]) count++;
    return count;
  endfunction

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((sent.size() != 0 || committed.size() != 0 || naks_owed() != 0 || !mem.idle()) &&
           wait_cycles < 200000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 200000)
      fail($sformatf(
           "pipeline did not drain: %0d sent, %0d committed, %0d NAKs owed, memory idle %0d",
           sent.size(),
           committed.size(),
           nak_expected.size(),
           mem.idle()
           ));
    repeat (50) @(posedge clk);
  endtask

  // DEREGISTER UNDER TRAFFIC
  task automatic dereg_scenario();
    packet_t p;
    int region;
    int pages;
    region = 0;
    transmit_checks(17, region);
    fork
      begin
        repeat (300) @(posedge clk);
        foreach (sent[i]) if (sent[i].key == regions[region].key) sent[i].maybe = 1;
        dereg_pending[region] = 1;
        cmd_valid <= 1'b1;
        cmd_op    <= `VTR_PLC_CMD_DEREGISTER;
        cmd_region <= 10'(region);
        do @(negedge clk); while (!cmd_fired);
        cmd_valid <= 1'b0;
        regions[region].valid = 0;
        $display("deregister taken at cycle %0d", cycle);
        while (!cmd_done) @(negedge clk);
        // Every write of the region has its B response by now. Its placed
        // event may still wait for the bench's ready.
        foreach (committed[i])
        if (committed[i].opcode != `VTR_OPC_SEND && committed[i].key == regions[region].key &&
            !landed_since(committed[i], commit_cycle[i]))
          fail($sformatf(
               "deregister completed before a write of the region landed (conn %0d psn %0h, committed at cycle %0d)",
               committed[i].conn,
               committed[i].psn,
               commit_cycle[i]
               ));
        $display("deregister completed at cycle %0d", cycle);
      end
      traffic(packets / 2);
    join

    // Register the region again over a new table and new frames, so a cache
    // entry that outlived the deregister would misplace data.
    drain();
    regions[region].table_base += 64'h8_0000;
    pages = int'(((regions[region].base + regions[region].length - 1) >> 12) -
                 (regions[region].base >> 12)) + 1;
    for (int page = 0; page < pages; page++)
      mem.write64(regions[region].table_base + 8 * page,
                  PHYS_BASE + 64'h1_0000_0000 + 64'(page) * 4096 + 64'd1);
    regions[region].valid = 1;
    dereg_pending[region] = 0;
    command(`VTR_PLC_CMD_REGISTER, region, 0);
    traffic(packets / 4);
  endtask

  // Packets to a region being deregistered may go either way.
  always @(posedge clk) begin
    foreach (dereg_pending[r])
    if (dereg_pending[r] && !regions[r].valid) begin
      foreach (sent[i]) if (sent[i].key == regions[r].key) sent[i].maybe = 1;
    end
  end

  // ==========================================================================
  // MAIN
  // ==========================================================================

  initial begin
    longint watchdog_limit;
    int stream_conns;
    int stream_per_conn;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("packets=%d", packets));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("rdesc_latency=%d", rdesc_latency));
    if (!$value$plusargs("stream_sends=%d", stream_per_conn)) stream_per_conn = 64;
    do_dereg = $test$plusargs("dereg");
    do_reset = $test$plusargs("reset");
    do_refusal = $test$plusargs("refusal");
    do_causes = $test$plusargs("causes");
    do_txck_miss = $test$plusargs("txck_miss");
    do_txck_stream = $test$plusargs("txck_stream");
    do_txck_traffic = $test$plusargs("txck_traffic");
    rng = new(seed, 64'h504C43);
    mem.set_latency(latency, latency / 2);
    mem.set_backpressure(80, 80, 90, 70, 80);
    cmd_valid = 0;
    pkt_valid = 0;
    pkt_read_unmatched = 0;
    pkt_gen = 8'd0;
    hint_valid = 0;
    txck_valid = 0;
    for (int c = 0; c < CONNS_MADE; c++) begin
      conn_pd[c]  = 16'h10;
      conn_mtu[c] = 2'(c % 3);
      next_psn[c] = 24'd0;
    end
    build_regions();
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // The first cycle after reset must see nothing accepted.
    pkt_valid <= 1'b1;
    @(posedge clk);
    if (pkt_ready || cmd_ready || txck_ready) fail("a port accepted work before initialization");
    pkt_valid <= 1'b0;
    while (!(init_done && gap_init_done)) @(posedge clk);

    setup();
    if (do_reset) begin
      fork
        traffic(packets / 3);
        begin
          repeat (400) @(posedge clk);
        end
      join_any
      disable fork;
      rst <= 1'b1;
      pkt_valid <= 1'b0;
      hint_valid <= 1'b0;
      @(posedge clk);
      sent = {};
      committed = {};
      commit_cycle = {};
      commit_snapshot = {};
      nak_expected = {};
      nak_psn_expected = {};
      nak_optional = {};
      frames_out = {};
      resend = {};
      rslot_grants = {};
      drop_stale_expected = {};
      drop_barred_expected = {};
      drop_cause_expected = {};
      dup_expected = 0;
      ingress_used = 0;
      ingress_head = 0;
      expected_image.delete();
      touched_block.delete();
      repeat (4) @(posedge clk);
      rst <= 1'b0;
      pkt_valid <= 1'b1;
      @(posedge clk);
      if (pkt_ready) fail("a packet was accepted in the first cycle after reset");
      pkt_valid <= 1'b0;
      while (!(init_done && gap_init_done)) @(posedge clk);
      repeat (latency * 3) @(posedge clk);
      // Writes that were abandoned by the reset may have landed, so the image
      // is checked only over blocks written after it.
      touched_block.delete();
      expected_image.delete();
      for (int c = 0; c < CONNS_USED; c++) next_psn[c] = 24'd0;
      setup();
    end
    if ($value$plusargs("streams=%d", stream_conns)) begin
      send_streams(stream_conns, stream_per_conn);
      drain();
      check_image();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    b_hold_on = $test$plusargs("b_hold");
    if (do_dereg) dereg_scenario();
    else if (do_txck_traffic) begin
      // Transmit checks beside the traffic, so a transmit look-ahead page
      // meets the page after a written access at the look-ahead path
      bit traffic_done;
      traffic_done = 0;
      fork
        begin
          traffic(packets);
          traffic_done = 1;
        end
        while (!traffic_done) transmit_checks(1);
      join
    end else traffic(packets);
    b_hold_on = 0;
    if (do_refusal) refusal_scenario();
    if (do_causes) causes_scenario();
    if (pend_drops == 0) pending_scenario();
    $display("traffic sent by cycle %0d", cycle);
    transmit_checks(60);
    transmit_checks(20, 0);
    $display("transmit checks done by cycle %0d, %0d host errors", cycle, txck_host_errors);
    if (!do_dereg && txck_host_errors == 0) fail("no transmit check met a walk host error");
    transmit_rate(200);
    admit_rate(200);
    admit_send_rate(200);
    if (do_txck_miss) transmit_miss_rate(400);
    if (do_txck_stream) transmit_page_stream(64);
    drain();
    if (!do_reset) check_image();
    if (dup_expected != 0) fail($sformatf("%0d duplicate ACK requests missing", dup_expected));
    $display("commits %0d NAKs %0d drops %0d, pending entries %0d taken, %0d wanting", commits,
             naks, drops, pend_reserves, pend_drops);
    if (pend_drops == 0) fail("no packet met a full pending table");
    $display("%0d packets placed as walk host errors", host_errors);
    if (!do_dereg && host_errors == 0) fail("no walk met a host error");
    if (commits < packets / 4) fail("too few packets committed");
    $display("%0d refusal marks set, %0d packets dropped above a refused PSN", marks_set,
             barred_drops);
    $display("%0d packets of a stale generation dropped as NOT_READY", stale_drops);
    if (stale_drops == 0) fail("no packet of a stale generation was dropped");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  initial begin
    int limit;
    limit = 400000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("FAIL watchdog expired: %0d sent, %0d committed, %0d NAKs owed, %0d frames out",
             sent.size(), committed.size(), nak_expected.size(), frames_out.size());
    $display("TEST FAILED");
    $finish;
  end

endmodule

// AXI4 host memory master shared by the descriptor, payload, walk, placement and completion clients.
`include "vtr_defs.vh"

module vtr_host_port #(
    parameter READ_TAGS = `VTR_TAG_MAX,      // 32 to 128, power of two
    parameter ID_W      = `VTR_AXI_ID_W,
    parameter TAG_W     = $clog2(READ_TAGS)  // derived
) (
    input  wire                 clk,
    input  wire                 rst,
    output wire                 init_done,
    output wire [READ_TAGS-1:0] tag_busy,   // reads outstanding, by tag

    // DESCRIPTOR READS
    input  wire         s_desc_ar_valid,
    output wire         s_desc_ar_ready,
    input  wire [ 63:0] s_desc_ar_addr,
    input  wire [  8:0] s_desc_ar_bytes,
    input  wire [  7:0] s_desc_ar_cookie,
    output wire         m_desc_r_valid,
    input  wire         m_desc_r_ready,
    output wire [  7:0] m_desc_r_cookie,
    output wire [511:0] m_desc_r_data,
    output wire         m_desc_r_last,
    output wire         m_desc_r_error,

    // PAYLOAD READS
    input  wire         s_pay_ar_valid,
    output wire         s_pay_ar_ready,
    input  wire [ 63:0] s_pay_ar_addr,
    input  wire [  8:0] s_pay_ar_bytes,
    input  wire [  7:0] s_pay_ar_cookie,
    output wire         m_pay_r_valid,
    input  wire         m_pay_r_ready,
    output wire [  7:0] m_pay_r_cookie,
    output wire [511:0] m_pay_r_data,
    output wire         m_pay_r_last,
    output wire         m_pay_r_error,

    // PAGE WALK READS
    input  wire         s_walk_ar_valid,
    output wire         s_walk_ar_ready,
    input  wire [ 63:0] s_walk_ar_addr,
    input  wire [  8:0] s_walk_ar_bytes,
    input  wire [  7:0] s_walk_ar_cookie,
    output wire         m_walk_r_valid,
    input  wire         m_walk_r_ready,
    output wire [  7:0] m_walk_r_cookie,
    output wire [511:0] m_walk_r_data,
    output wire         m_walk_r_last,
    output wire         m_walk_r_error,

    // PLACEMENT WRITES
    input  wire         s_place_aw_valid,
    output wire         s_place_aw_ready,
    input  wire [ 63:0] s_place_aw_addr,
    input  wire [  7:0] s_place_aw_len,
    input  wire         s_place_w_valid,
    output wire         s_place_w_ready,
    input  wire [511:0] s_place_w_data,
    input  wire [ 63:0] s_place_w_strb,
    input  wire         s_place_w_last,
    output wire         m_place_b_valid,
    input  wire         m_place_b_ready,
    output wire         m_place_b_error,

    // CQE WRITES
    input  wire         s_cqe_aw_valid,
    output wire         s_cqe_aw_ready,
    input  wire [ 63:0] s_cqe_aw_addr,
    input  wire [  7:0] s_cqe_aw_len,
    input  wire         s_cqe_w_valid,
    output wire         s_cqe_w_ready,
    input  wire [511:0] s_cqe_w_data,
    input  wire [ 63:0] s_cqe_w_strb,
    input  wire         s_cqe_w_last,
    output wire         m_cqe_b_valid,
    input  wire         m_cqe_b_ready,
    output wire         m_cqe_b_error,

    // INTERRUPT MESSAGE WRITES
    input  wire         s_msix_aw_valid,
    output wire         s_msix_aw_ready,
    input  wire [ 63:0] s_msix_aw_addr,
    input  wire [  7:0] s_msix_aw_len,
    input  wire         s_msix_w_valid,
    output wire         s_msix_w_ready,
    input  wire [511:0] s_msix_w_data,
    input  wire [ 63:0] s_msix_w_strb,
    input  wire         s_msix_w_last,
    output wire         m_msix_b_valid,
    input  wire         m_msix_b_ready,
    output wire         m_msix_b_error,

    // AXI4 MASTER
    output wire [ID_W-1:0] m_axi_awid,
    output wire [    63:0] m_axi_awaddr,
    output wire [     7:0] m_axi_awlen,
    output wire [     2:0] m_axi_awsize,
    output wire [     1:0] m_axi_awburst,
    output wire            m_axi_awlock,
    output wire [     3:0] m_axi_awcache,
    output wire [     2:0] m_axi_awprot,
    output wire [     3:0] m_axi_awqos,
    output wire            m_axi_awvalid,
    input  wire            m_axi_awready,
    output wire [   511:0] m_axi_wdata,
    output wire [    63:0] m_axi_wstrb,
    output wire            m_axi_wlast,
    output wire            m_axi_wvalid,
    input  wire            m_axi_wready,
    input  wire [ID_W-1:0] m_axi_bid,
    input  wire [     1:0] m_axi_bresp,
    input  wire            m_axi_bvalid,
    output wire            m_axi_bready,
    output wire [ID_W-1:0] m_axi_arid,
    output wire [    63:0] m_axi_araddr,
    output wire [     7:0] m_axi_arlen,
    output wire [     2:0] m_axi_arsize,
    output wire [     1:0] m_axi_arburst,
    output wire            m_axi_arlock,
    output wire [     3:0] m_axi_arcache,
    output wire [     2:0] m_axi_arprot,
    output wire [     3:0] m_axi_arqos,
    output wire            m_axi_arvalid,
    input  wire            m_axi_arready,
    input  wire [ID_W-1:0] m_axi_rid,
    input  wire [   511:0] m_axi_rdata,
    input  wire [     1:0] m_axi_rresp,
    input  wire            m_axi_rlast,
    input  wire            m_axi_rvalid,
    output wire            m_axi_rready
);

  // CLIENTS AND TAG POOLS
  localparam CLIENTS = 3;
  localparam CLIENT_DESC = 0;
  localparam CLIENT_PAY = 1;
  localparam CLIENT_WALK = 2;
  localparam RSVD = 2;  // tags held back for each of desc and walk
  localparam SHARED_DEPTH = 128;
  localparam RSVD_DEPTH = 2;
  localparam [TAG_W-1:0] WALK_TAG0 = RSVD;
  localparam [TAG_W-1:0] SHARED_TAG0 = 2 * RSVD;
  localparam [TAG_W-1:0] LAST_TAG = READ_TAGS[TAG_W-1:0] - 1'b1;
  localparam AR_W = 64 + 8 + TAG_W;  // address, length, tag
  localparam R_W = TAG_W + 512 + 2 + 1;
  localparam AW_W = ID_W + 64 + 8;
  localparam W_W = 512 + 64 + 1;
  localparam B_W = ID_W + 2;
  localparam [2:0] BEAT_SIZE = 3'd6;  // 64 bytes
  localparam [1:0] BURST_INCR = 2'b01;

  // INITIALIZATION
  // The sweep loads every tag into its free list; nothing is accepted before.
  // A tag advances only when its free list takes it, because the lists hold
  // ready low in the first cycle after reset.
  reg              init_done_reg;
  reg  [TAG_W-1:0] sweep_tag_reg;
  wire             sweep_active;
  wire             sweep_taken;

  assign init_done    = init_done_reg;
  assign sweep_active = !init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
      sweep_tag_reg <= {TAG_W{1'b0}};
    end else if (sweep_active && sweep_taken) begin
      sweep_tag_reg <= sweep_tag_reg + 1'b1;
      if (sweep_tag_reg == LAST_TAG) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // FREE TAG LISTS
  wire             free_valid;  // a tag returns at the last R beat taken
  wire [TAG_W-1:0] free_tag;
  wire             push_desc;
  wire             push_walk;
  wire             push_shared;
  wire [TAG_W-1:0] push_tag;
  wire             desc_tag_valid;
  wire [TAG_W-1:0] desc_tag;
  wire             desc_tag_pop;
  wire             walk_tag_valid;
  wire [TAG_W-1:0] walk_tag;
  wire             walk_tag_pop;
  wire             shared_tag_valid;
  wire [TAG_W-1:0] shared_tag;
  wire             shared_tag_pop;
  wire             desc_push_ready;
  wire             walk_push_ready;
  wire             shared_push_ready;

  assign push_tag = sweep_active ? sweep_tag_reg : free_tag;
  assign push_desc = (sweep_active || free_valid) && (push_tag < WALK_TAG0);
  assign push_walk   = (sweep_active || free_valid) && (push_tag >= WALK_TAG0) &&
      (push_tag < SHARED_TAG0);
  assign push_shared = (sweep_active || free_valid) && (push_tag >= SHARED_TAG0);
  assign sweep_taken = (push_desc && desc_push_ready) || (push_walk && walk_push_ready) ||
      (push_shared && shared_push_ready);

  vtr_fifo #(
      .WIDTH  (TAG_W),
      .DEPTH  (RSVD_DEPTH),
      .STORAGE("FLOP")
  ) desc_tags (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push_desc),
      .s_ready    (desc_push_ready),
      .s_data     (push_tag),
      .m_valid    (desc_tag_valid),
      .m_ready    (desc_tag_pop),
      .m_data     (desc_tag),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (TAG_W),
      .DEPTH  (RSVD_DEPTH),
      .STORAGE("FLOP")
  ) walk_tags (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push_walk),
      .s_ready    (walk_push_ready),
      .s_data     (push_tag),
      .m_valid    (walk_tag_valid),
      .m_ready    (walk_tag_pop),
      .m_data     (walk_tag),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (TAG_W),
      .DEPTH  (SHARED_DEPTH),
      .STORAGE("FLOP")
  ) shared_tags (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push_shared),
      .s_ready    (shared_push_ready),
      .s_data     (push_tag),
      .m_valid    (shared_tag_valid),
      .m_ready    (shared_tag_pop),
      .m_data     (shared_tag),
      .count      (),
      .almost_full()
  );

  // READ REQUEST ARBITRATION
  // A client competes only when a tag it may use is free. Descriptor and walk
  // reads use their own reserve first, then the shared pool.
  wire [CLIENTS-1:0] ar_request;
  wire [CLIENTS-1:0] ar_grant;
  wire [        1:0] ar_grant_index;
  wire               ar_grant_valid;
  wire               ar_out_ready;
  wire               ar_accept;
  reg  [       63:0] ar_addr;
  reg  [        8:0] ar_bytes;
  reg  [        7:0] ar_cookie;
  reg  [  TAG_W-1:0] ar_tag;
  wire [        9:0] ar_end_offset;
  wire [        7:0] ar_len;

  // Descriptor and walk reads also need room for all their beats in their
  // client's R buffer, so a stalled client never holds the shared R channel.
  localparam DESC_BUFFER = 32;
  localparam WALK_BUFFER = 32;  // one beat for each walk the walker keeps in flight
  localparam CREDIT_W = 6;
  localparam BUFFER_W = 8 + 512 + 2;  // cookie, data, last, error

  reg  [CREDIT_W-1:0] desc_credit_reg;
  reg  [CREDIT_W-1:0] walk_credit_reg;
  wire [         9:0] desc_end_offset;
  wire [         9:0] walk_end_offset;
  wire [CREDIT_W-1:0] desc_beats;
  wire [CREDIT_W-1:0] walk_beats;
  wire                desc_pop;
  wire                walk_pop;

  assign desc_end_offset = {4'd0, s_desc_ar_addr[5:0]} + {1'b0, s_desc_ar_bytes} - 10'd1;
  assign walk_end_offset = {4'd0, s_walk_ar_addr[5:0]} + {1'b0, s_walk_ar_bytes} - 10'd1;
  assign desc_beats = {2'b0, desc_end_offset[9:6]} + 1'b1;
  assign walk_beats = {2'b0, walk_end_offset[9:6]} + 1'b1;

  assign ar_request[CLIENT_DESC] = init_done_reg && s_desc_ar_valid &&
      (desc_tag_valid || shared_tag_valid) && (desc_credit_reg >= desc_beats);
  assign ar_request[CLIENT_PAY] = init_done_reg && s_pay_ar_valid && shared_tag_valid;
  assign ar_request[CLIENT_WALK] = init_done_reg && s_walk_ar_valid &&
      (walk_tag_valid || shared_tag_valid) && (walk_credit_reg >= walk_beats);

  vtr_rr_arb #(
      .N(CLIENTS)
  ) ar_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (ar_request),
      .accept     (ar_accept),
      .lock       (1'b0),
      .grant      (ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  assign ar_accept = ar_grant_valid && ar_out_ready;

  // The pool chosen for a waiting grant is held, so a reserve tag freed in
  // the meantime cannot change the tag under the waiting request.
  reg        ar_wait_reg;
  reg  [1:0] ar_wait_index_reg;
  reg        ar_wait_reserve_reg;
  wire       desc_held;
  wire       walk_held;
  wire       desc_use_reserve;
  wire       walk_use_reserve;

  assign desc_held = ar_wait_reg && (ar_wait_index_reg == CLIENT_DESC);
  assign walk_held = ar_wait_reg && (ar_wait_index_reg == CLIENT_WALK);
  assign desc_use_reserve = desc_held ? ar_wait_reserve_reg : desc_tag_valid;
  assign walk_use_reserve = walk_held ? ar_wait_reserve_reg : walk_tag_valid;

  always @(posedge clk) begin
    if (rst) begin
      ar_wait_reg         <= 1'b0;
      ar_wait_index_reg   <= 2'd0;
      ar_wait_reserve_reg <= 1'b0;
    end else begin
      ar_wait_reg <= ar_grant_valid && !ar_accept;
      ar_wait_index_reg <= ar_grant_index;
      ar_wait_reserve_reg <= (ar_grant_index == CLIENT_DESC) ? desc_use_reserve : walk_use_reserve;
    end
  end

  always @* begin
    case (ar_grant_index)
      CLIENT_DESC: begin
        ar_addr   = s_desc_ar_addr;
        ar_bytes  = s_desc_ar_bytes;
        ar_cookie = s_desc_ar_cookie;
        ar_tag    = desc_use_reserve ? desc_tag : shared_tag;
      end
      CLIENT_WALK: begin
        ar_addr   = s_walk_ar_addr;
        ar_bytes  = s_walk_ar_bytes;
        ar_cookie = s_walk_ar_cookie;
        ar_tag    = walk_use_reserve ? walk_tag : shared_tag;
      end
      default: begin
        ar_addr   = s_pay_ar_addr;
        ar_bytes  = s_pay_ar_bytes;
        ar_cookie = s_pay_ar_cookie;
        ar_tag    = shared_tag;
      end
    endcase
  end

  assign s_desc_ar_ready = ar_accept && ar_grant[CLIENT_DESC];
  assign s_pay_ar_ready = ar_accept && ar_grant[CLIENT_PAY];
  assign s_walk_ar_ready = ar_accept && ar_grant[CLIENT_WALK];

  assign desc_tag_pop = s_desc_ar_ready && desc_use_reserve;
  assign walk_tag_pop = s_walk_ar_ready && walk_use_reserve;
  assign shared_tag_pop = s_pay_ar_ready || (s_desc_ar_ready && !desc_use_reserve) ||
      (s_walk_ar_ready && !walk_use_reserve);

  // Beats covered from the 64-byte-aligned start to the last byte
  assign ar_end_offset = {4'd0, ar_addr[5:0]} + {1'b0, ar_bytes} - 10'd1;
  assign ar_len = {4'd0, ar_end_offset[9:6]};

  // R BUFFER CREDITS
  always @(posedge clk) begin
    if (rst) begin
      desc_credit_reg <= DESC_BUFFER[CREDIT_W-1:0];
      walk_credit_reg <= WALK_BUFFER[CREDIT_W-1:0];
    end else begin
      desc_credit_reg <= desc_credit_reg - ((s_desc_ar_valid && s_desc_ar_ready) ?
          desc_beats : {CREDIT_W{1'b0}}) + {{(CREDIT_W - 1) {1'b0}}, desc_pop};
      walk_credit_reg <= walk_credit_reg - ((s_walk_ar_valid && s_walk_ar_ready) ?
          walk_beats : {CREDIT_W{1'b0}}) + {{(CREDIT_W - 1) {1'b0}}, walk_pop};
    end
  end

  // TAG TABLE
  reg  [          1:0] tag_client_reg[0:READ_TAGS-1];
  reg  [          7:0] tag_cookie_reg[0:READ_TAGS-1];
  reg  [READ_TAGS-1:0] tag_busy_reg;
  wire [READ_TAGS-1:0] tag_set;
  wire [READ_TAGS-1:0] tag_clear;

  always @(posedge clk) begin
    if (ar_accept) begin
      tag_client_reg[ar_tag] <= ar_grant_index;
      tag_cookie_reg[ar_tag] <= ar_cookie;
    end
  end

  // AR OUTPUT
  wire            ar_skid_valid;
  wire [AR_W-1:0] ar_skid_data;

  vtr_skid #(
      .WIDTH(AR_W)
  ) ar_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ar_grant_valid),
      .s_ready(ar_out_ready),
      .s_data ({{ar_addr[63:6], 6'd0}, ar_len, ar_tag}),
      .m_valid(ar_skid_valid),
      .m_ready(m_axi_arready),
      .m_data (ar_skid_data)
  );

  assign m_axi_arvalid = ar_skid_valid;
  assign m_axi_araddr  = ar_skid_data[AR_W-1-:64];
  assign m_axi_arlen   = ar_skid_data[TAG_W+:8];
  assign m_axi_arid    = {{(ID_W - TAG_W) {1'b0}}, ar_skid_data[TAG_W-1:0]};
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'd0;

  // READ DATA ROUTING
  wire             r_in_valid;
  wire             r_in_ready;
  wire [  R_W-1:0] r_in_data;
  wire [TAG_W-1:0] r_tag;
  wire [    511:0] r_data;
  wire [      1:0] r_resp;
  wire             r_last;
  wire [      1:0] r_client;
  wire             r_take;

  vtr_skid #(
      .WIDTH(R_W)
  ) r_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axi_rvalid),
      .s_ready(m_axi_rready),
      .s_data ({m_axi_rid[TAG_W-1:0], m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .m_valid(r_in_valid),
      .m_ready(r_in_ready),
      .m_data (r_in_data)
  );

  assign r_tag = r_in_data[R_W-1-:TAG_W];
  assign r_data = r_in_data[3+:512];
  assign r_resp = r_in_data[2:1];
  assign r_last = r_in_data[0];
  assign r_client = tag_client_reg[r_tag];

  wire                r_error;
  wire [BUFFER_W-1:0] r_entry;
  wire                desc_r_push;
  wire                desc_buffer_ready;
  wire                walk_r_push;
  wire                walk_buffer_ready;
  wire [BUFFER_W-1:0] desc_entry;
  wire [BUFFER_W-1:0] walk_entry;

  assign r_error = (r_resp != `VTR_RESP_OKAY);
  assign r_entry = {tag_cookie_reg[r_tag], r_data, r_last, r_error};
  assign desc_r_push = r_in_valid && (r_client == CLIENT_DESC);
  assign walk_r_push = r_in_valid && (r_client == CLIENT_WALK);

  // Payload beats go straight to the builder, which takes them as they come.
  assign m_pay_r_valid = r_in_valid && (r_client == CLIENT_PAY);
  assign m_pay_r_cookie = tag_cookie_reg[r_tag];
  assign m_pay_r_data = r_data;
  assign m_pay_r_last = r_last;
  assign m_pay_r_error = r_error;

  vtr_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(DESC_BUFFER)
  ) desc_buffer (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (desc_r_push),
      .s_ready    (desc_buffer_ready),
      .s_data     (r_entry),
      .m_valid    (m_desc_r_valid),
      .m_ready    (m_desc_r_ready),
      .m_data     (desc_entry),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(WALK_BUFFER)
  ) walk_buffer (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (walk_r_push),
      .s_ready    (walk_buffer_ready),
      .s_data     (r_entry),
      .m_valid    (m_walk_r_valid),
      .m_ready    (m_walk_r_ready),
      .m_data     (walk_entry),
      .count      (),
      .almost_full()
  );

  assign m_desc_r_cookie = desc_entry[BUFFER_W-1-:8];
  assign m_desc_r_data = desc_entry[2+:512];
  assign m_desc_r_last = desc_entry[1];
  assign m_desc_r_error = desc_entry[0];
  assign m_walk_r_cookie = walk_entry[BUFFER_W-1-:8];
  assign m_walk_r_data = walk_entry[2+:512];
  assign m_walk_r_last = walk_entry[1];
  assign m_walk_r_error = walk_entry[0];
  assign desc_pop = m_desc_r_valid && m_desc_r_ready;
  assign walk_pop = m_walk_r_valid && m_walk_r_ready;

  assign r_in_ready = (r_client == CLIENT_DESC) ? desc_buffer_ready :
      (r_client == CLIENT_PAY) ? m_pay_r_ready : walk_buffer_ready;
  assign r_take = r_in_valid && r_in_ready;

  assign free_valid = r_take && r_last;
  assign free_tag = r_tag;

  // Busy tags, for the checker and for destroy's wait on outstanding reads
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < READ_TAGS; tag_index = tag_index + 1) begin : g_busy
      assign tag_set[tag_index]   = ar_accept && (ar_tag == tag_index);
      assign tag_clear[tag_index] = free_valid && (free_tag == tag_index);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      tag_busy_reg <= {READ_TAGS{1'b0}};
    end else begin
      tag_busy_reg <= (tag_busy_reg | tag_set) & ~tag_clear;
    end
  end

  // WRITE ADDRESS ARBITRATION
  localparam W_ORDER_DEPTH = 16;
  wire [CLIENTS-1:0] aw_request;
  wire [CLIENTS-1:0] aw_grant;
  wire [        1:0] aw_grant_index;
  wire               aw_grant_valid;
  wire               aw_out_ready;
  wire               aw_accept;
  wire               w_order_ready;
  wire               w_order_valid;
  wire [        1:0] w_order_client;
  wire               w_order_pop;
  reg  [       63:0] aw_addr;
  reg  [        7:0] aw_len;

  assign aw_request = {s_msix_aw_valid, s_cqe_aw_valid, s_place_aw_valid} &
      {CLIENTS{init_done_reg && w_order_ready}};

  vtr_rr_arb #(
      .N(CLIENTS)
  ) aw_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (aw_request),
      .accept     (aw_accept),
      .lock       (1'b0),
      .grant      (aw_grant),
      .grant_index(aw_grant_index),
      .grant_valid(aw_grant_valid)
  );

  assign aw_accept = aw_grant_valid && aw_out_ready;

  always @* begin
    case (aw_grant_index)
      2'd1: begin
        aw_addr = s_cqe_aw_addr;
        aw_len  = s_cqe_aw_len;
      end
      2'd2: begin
        aw_addr = s_msix_aw_addr;
        aw_len  = s_msix_aw_len;
      end
      default: begin
        aw_addr = s_place_aw_addr;
        aw_len  = s_place_aw_len;
      end
    endcase
  end

  assign s_place_aw_ready = aw_accept && aw_grant[0];
  assign s_cqe_aw_ready   = aw_accept && aw_grant[1];
  assign s_msix_aw_ready  = aw_accept && aw_grant[2];

  // W beats follow the order in which their AW was accepted.
  vtr_fifo #(
      .WIDTH  (2),
      .DEPTH  (W_ORDER_DEPTH),
      .STORAGE("FLOP")
  ) w_order (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (aw_accept),
      .s_ready    (w_order_ready),
      .s_data     (aw_grant_index),
      .m_valid    (w_order_valid),
      .m_ready    (w_order_pop),
      .m_data     (w_order_client),
      .count      (),
      .almost_full()
  );

  wire            aw_skid_valid;
  wire [AW_W-1:0] aw_skid_data;

  vtr_skid #(
      .WIDTH(AW_W)
  ) aw_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(aw_grant_valid),
      .s_ready(aw_out_ready),
      .s_data ({{{(ID_W - 2) {1'b0}}, aw_grant_index}, aw_addr, aw_len}),
      .m_valid(aw_skid_valid),
      .m_ready(m_axi_awready),
      .m_data (aw_skid_data)
  );

  assign m_axi_awvalid = aw_skid_valid;
  assign m_axi_awid    = aw_skid_data[AW_W-1-:ID_W];
  assign m_axi_awaddr  = aw_skid_data[8+:64];
  assign m_axi_awlen   = aw_skid_data[7:0];
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;

  // WRITE DATA
  reg            w_valid;
  reg  [  511:0] w_data;
  reg  [   63:0] w_strb;
  reg            w_last;
  wire           w_out_ready;
  wire           w_take;
  wire           w_skid_valid;
  wire [W_W-1:0] w_skid_data;

  always @* begin
    case (w_order_client)
      2'd1: begin
        w_valid = s_cqe_w_valid;
        w_data  = s_cqe_w_data;
        w_strb  = s_cqe_w_strb;
        w_last  = s_cqe_w_last;
      end
      2'd2: begin
        w_valid = s_msix_w_valid;
        w_data  = s_msix_w_data;
        w_strb  = s_msix_w_strb;
        w_last  = s_msix_w_last;
      end
      default: begin
        w_valid = s_place_w_valid;
        w_data  = s_place_w_data;
        w_strb  = s_place_w_strb;
        w_last  = s_place_w_last;
      end
    endcase
  end

  assign w_take = w_order_valid && w_valid && w_out_ready;
  assign w_order_pop = w_take && w_last;

  assign s_place_w_ready = w_order_valid && w_out_ready && (w_order_client == 2'd0);
  assign s_cqe_w_ready = w_order_valid && w_out_ready && (w_order_client == 2'd1);
  assign s_msix_w_ready = w_order_valid && w_out_ready && (w_order_client == 2'd2);

  vtr_skid #(
      .WIDTH(W_W)
  ) w_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(w_order_valid && w_valid),
      .s_ready(w_out_ready),
      .s_data ({w_data, w_strb, w_last}),
      .m_valid(w_skid_valid),
      .m_ready(m_axi_wready),
      .m_data (w_skid_data)
  );

  assign m_axi_wvalid = w_skid_valid;
  assign m_axi_wdata  = w_skid_data[W_W-1-:512];
  assign m_axi_wstrb  = w_skid_data[1+:64];
  assign m_axi_wlast  = w_skid_data[0];

  // WRITE RESPONSE ROUTING
  wire           b_in_valid;
  wire           b_in_ready;
  wire [B_W-1:0] b_in_data;
  wire [    1:0] b_client;
  wire           b_error;

  vtr_skid #(
      .WIDTH(B_W)
  ) b_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axi_bvalid),
      .s_ready(m_axi_bready),
      .s_data ({m_axi_bid, m_axi_bresp}),
      .m_valid(b_in_valid),
      .m_ready(b_in_ready),
      .m_data (b_in_data)
  );

  assign b_client = b_in_data[3:2];
  assign b_error = (b_in_data[1:0] != `VTR_RESP_OKAY);

  assign m_place_b_valid = b_in_valid && (b_client == 2'd0);
  assign m_cqe_b_valid = b_in_valid && (b_client == 2'd1);
  assign m_msix_b_valid = b_in_valid && (b_client == 2'd2);
  assign m_place_b_error = b_error;
  assign m_cqe_b_error = b_error;
  assign m_msix_b_error = b_error;

  // A response for an ID no client owns is taken and dropped; the checker
  // flags it.
  assign b_in_ready = (b_client == 2'd0) ? m_place_b_ready :
      (b_client == 2'd1) ? m_cqe_b_ready : (b_client == 2'd2) ? m_msix_b_ready : 1'b1;

  assign tag_busy = tag_busy_reg;

endmodule

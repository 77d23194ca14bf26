// Formal harness for the host port at 8 read tags.
`include "vtr_defs.vh"

module vtr_host_port_formal (
    input logic       clk,
    input logic       rst,
    // Read clients: descriptor, payload, walk
    input logic [2:0] s_ar_valid,
    input logic [8:0] s_ar_bytes  [4],
    input logic [2:0] s_ar_cookie [4],
    input logic [2:0] m_r_ready,
    // Write clients: placement, CQE, message
    input logic [2:0] s_aw_valid,
    input logic [1:0] s_aw_len    [4],
    input logic [2:0] s_w_valid,
    input logic [2:0] m_b_ready,
    // Bus
    input logic       m_axi_awready,
    input logic       m_axi_wready,
    input logic [1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic       m_axi_bvalid,
    input logic       m_axi_arready,
    input logic [2:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_rvalid
);

  localparam int READ_TAGS = 8;
  localparam int TAG_W = 3;
  localparam int ID_W = `VTR_AXI_ID_W;
  localparam int COOKIES = 8;
  localparam int CLIENT_DESC = 0;
  localparam int CLIENT_PAY = 1;
  localparam int CLIENT_WALK = 2;

  // Read states of one client's cookie
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] REQUESTED = 2'd1;  // accepted at the client port
  localparam logic [1:0] ISSUED = 2'd2;  // AR accepted on the bus
  localparam logic [1:0] RETURNED = 2'd3;  // last R beat taken on the bus

  // DEVICE UNDER TEST
  // The client and its cookie ride in the top address bits, so every bus
  // request names the client request it came from. Addresses are 4 KiB
  // aligned and data is zero.
  logic            init_done;
  logic [     2:0] s_ar_ready;
  logic [    63:0] s_ar_addr      [4];
  logic [     2:0] m_r_valid;
  logic [     7:0] m_r_cookie     [4];
  logic [     2:0] m_r_last;
  logic [     2:0] m_r_error;
  logic [     2:0] s_aw_ready;
  logic [    63:0] s_aw_addr      [4];
  logic [     7:0] s_aw_len_full  [4];
  logic [     2:0] s_w_ready;
  logic [     2:0] s_w_last;
  logic [     2:0] m_b_valid;
  logic [     2:0] m_b_error;

  logic [ID_W-1:0] m_axi_awid;
  logic [    63:0] m_axi_awaddr;
  logic [     7:0] m_axi_awlen;
  logic            m_axi_awvalid;
  logic            m_axi_wlast;
  logic            m_axi_wvalid;
  logic            m_axi_bready;
  logic [ID_W-1:0] m_axi_arid;
  logic [    63:0] m_axi_araddr;
  logic [     7:0] m_axi_arlen;
  logic            m_axi_arvalid;
  logic            m_axi_rlast;
  logic            m_axi_rready;

  always @* begin
    for (int c = 0; c < 3; c++) begin
      s_ar_addr[c]     = {c[1:0], 5'd0, s_ar_cookie[c], 54'd0};
      s_aw_addr[c]     = {c[1:0], 62'd0};
      s_aw_len_full[c] = {6'd0, s_aw_len[c]};
    end
  end

  vtr_host_port #(
      .READ_TAGS(READ_TAGS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .tag_busy        (),
      .s_desc_ar_valid (s_ar_valid[0]),
      .s_desc_ar_ready (s_ar_ready[0]),
      .s_desc_ar_addr  (s_ar_addr[0]),
      .s_desc_ar_bytes (s_ar_bytes[0]),
      .s_desc_ar_cookie({5'd0, s_ar_cookie[0]}),
      .m_desc_r_valid  (m_r_valid[0]),
      .m_desc_r_ready  (m_r_ready[0]),
      .m_desc_r_cookie (m_r_cookie[0]),
      .m_desc_r_data   (),
      .m_desc_r_last   (m_r_last[0]),
      .m_desc_r_error  (m_r_error[0]),
      .s_pay_ar_valid  (s_ar_valid[1]),
      .s_pay_ar_ready  (s_ar_ready[1]),
      .s_pay_ar_addr   (s_ar_addr[1]),
      .s_pay_ar_bytes  (s_ar_bytes[1]),
      .s_pay_ar_cookie ({5'd0, s_ar_cookie[1]}),
      .m_pay_r_valid   (m_r_valid[1]),
      .m_pay_r_ready   (m_r_ready[1]),
      .m_pay_r_cookie  (m_r_cookie[1]),
      .m_pay_r_data    (),
      .m_pay_r_last    (m_r_last[1]),
      .m_pay_r_error   (m_r_error[1]),
      .s_walk_ar_valid (s_ar_valid[2]),
      .s_walk_ar_ready (s_ar_ready[2]),
      .s_walk_ar_addr  (s_ar_addr[2]),
      .s_walk_ar_bytes (s_ar_bytes[2]),
      .s_walk_ar_cookie({5'd0, s_ar_cookie[2]}),
      .m_walk_r_valid  (m_r_valid[2]),
      .m_walk_r_ready  (m_r_ready[2]),
      .m_walk_r_cookie (m_r_cookie[2]),
      .m_walk_r_data   (),
      .m_walk_r_last   (m_r_last[2]),
      .m_walk_r_error  (m_r_error[2]),
      .s_place_aw_valid(s_aw_valid[0]),
      .s_place_aw_ready(s_aw_ready[0]),
      .s_place_aw_addr (s_aw_addr[0]),
      .s_place_aw_len  (s_aw_len_full[0]),
      .s_place_w_valid (s_w_valid[0]),
      .s_place_w_ready (s_w_ready[0]),
      .s_place_w_data  (512'd0),
      .s_place_w_strb  ({64{1'b1}}),
      .s_place_w_last  (s_w_last[0]),
      .m_place_b_valid (m_b_valid[0]),
      .m_place_b_ready (m_b_ready[0]),
      .m_place_b_error (m_b_error[0]),
      .s_cqe_aw_valid  (s_aw_valid[1]),
      .s_cqe_aw_ready  (s_aw_ready[1]),
      .s_cqe_aw_addr   (s_aw_addr[1]),
      .s_cqe_aw_len    (s_aw_len_full[1]),
      .s_cqe_w_valid   (s_w_valid[1]),
      .s_cqe_w_ready   (s_w_ready[1]),
      .s_cqe_w_data    (512'd0),
      .s_cqe_w_strb    ({64{1'b1}}),
      .s_cqe_w_last    (s_w_last[1]),
      .m_cqe_b_valid   (m_b_valid[1]),
      .m_cqe_b_ready   (m_b_ready[1]),
      .m_cqe_b_error   (m_b_error[1]),
      .s_msix_aw_valid (s_aw_valid[2]),
      .s_msix_aw_ready (s_aw_ready[2]),
      .s_msix_aw_addr  (s_aw_addr[2]),
      .s_msix_aw_len   (s_aw_len_full[2]),
      .s_msix_w_valid  (s_w_valid[2]),
      .s_msix_w_ready  (s_w_ready[2]),
      .s_msix_w_data   (512'd0),
      .s_msix_w_strb   ({64{1'b1}}),
      .s_msix_w_last   (s_w_last[2]),
      .m_msix_b_valid  (m_b_valid[2]),
      .m_msix_b_ready  (m_b_ready[2]),
      .m_msix_b_error  (m_b_error[2]),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (),
      .m_axi_awburst   (),
      .m_axi_awlock    (),
      .m_axi_awcache   (),
      .m_axi_awprot    (),
      .m_axi_awqos     (),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (),
      .m_axi_wstrb     (),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       ({6'd0, m_axi_bid}),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (),
      .m_axi_arburst   (),
      .m_axi_arlock    (),
      .m_axi_arcache   (),
      .m_axi_arprot    (),
      .m_axi_arqos     (),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       ({5'd0, m_axi_rid}),
      .m_axi_rdata     (512'd0),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // HANDSHAKES
  logic [2:0] ar_take;
  logic [2:0] r_take;
  logic [2:0] aw_take;
  logic [2:0] w_take;
  logic [2:0] b_take;
  logic       bus_ar_take;
  logic       bus_r_take;
  logic       bus_aw_take;
  logic       bus_b_take;
  logic [1:0] bus_ar_client;
  logic [2:0] bus_ar_cookie;
  logic [TAG_W-1:0] bus_arid;

  assign ar_take       = s_ar_valid & s_ar_ready;
  assign r_take        = m_r_valid & m_r_ready;
  assign aw_take       = s_aw_valid & s_aw_ready;
  assign w_take        = s_w_valid & s_w_ready;
  assign b_take        = m_b_valid & m_b_ready;
  assign bus_ar_take   = m_axi_arvalid && m_axi_arready;
  assign bus_r_take    = m_axi_rvalid && m_axi_rready;
  assign bus_aw_take   = m_axi_awvalid && m_axi_awready;
  assign bus_b_take    = m_axi_bvalid && m_axi_bready;
  assign bus_ar_client = m_axi_araddr[63:62];
  assign bus_ar_cookie = m_axi_araddr[56:54];
  assign bus_arid      = m_axi_arid[TAG_W-1:0];

  // READ TRACKING
  logic [        1:0] read_state [4][COOKIES];
  logic [        1:0] read_beats [4][COOKIES];  // beats minus one, from the request
  logic [READ_TAGS-1:0] in_flight;
  logic [        1:0] tag_client [READ_TAGS];
  logic [        2:0] tag_cookie [READ_TAGS];
  logic [        1:0] tag_left   [READ_TAGS];  // beats still to come, minus one

  always @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
      for (int c = 0; c < 3; c++) begin
        for (int k = 0; k < COOKIES; k++) begin
          read_state[c][k] <= IDLE;
          read_beats[c][k] <= '0;
        end
      end
      for (int t = 0; t < READ_TAGS; t++) begin
        tag_client[t] <= '0;
        tag_cookie[t] <= '0;
        tag_left[t]   <= '0;
      end
    end else begin
      for (int c = 0; c < 3; c++) begin
        if (ar_take[c]) begin
          read_state[c][s_ar_cookie[c]] <= REQUESTED;
          read_beats[c][s_ar_cookie[c]] <= (s_ar_bytes[c] == 9'd256) ? 2'd3 :
              s_ar_bytes[c][7:6] - {1'b0, s_ar_bytes[c][5:0] == 6'd0};
        end
        if (r_take[c] && m_r_last[c]) read_state[c][m_r_cookie[c][2:0]] <= IDLE;
      end
      if (bus_ar_take) begin
        read_state[bus_ar_client][bus_ar_cookie] <= ISSUED;
        in_flight[bus_arid]  <= 1'b1;
        tag_client[bus_arid] <= bus_ar_client;
        tag_cookie[bus_arid] <= bus_ar_cookie;
        tag_left[bus_arid]   <= m_axi_arlen[1:0];
      end
      if (bus_r_take) begin
        tag_left[m_axi_rid] <= tag_left[m_axi_rid] - 2'd1;
        if (m_axi_rlast) begin
          in_flight[m_axi_rid] <= 1'b0;
          read_state[tag_client[m_axi_rid]][tag_cookie[m_axi_rid]] <= RETURNED;
        end
      end
    end
  end

  // WRITE TRACKING
  // Each client's accepted AW lengths wait in a short queue until their W
  // beats are sent. B responses per ID wait in order with their error bit.
  logic [3:0] aw_lens     [4];  // two queued lengths
  logic [1:0] aw_queued   [4];
  logic [1:0] w_sent      [4];  // beats sent of the head write
  logic [3:0] client_aws  [4];
  logic [3:0] bus_aws     [4];
  logic [3:0] bus_bs      [4];
  logic [3:0] b_errors    [4];  // bus B error bits not yet delivered, oldest first
  logic [2:0] b_waiting   [4];

  always @* begin
    for (int c = 0; c < 3; c++) s_w_last[c] = w_sent[c] == aw_lens[c][1:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < 3; c++) begin
        aw_lens[c]    <= '0;
        aw_queued[c]  <= '0;
        w_sent[c]     <= '0;
        client_aws[c] <= '0;
        bus_aws[c]    <= '0;
        bus_bs[c]     <= '0;
        b_errors[c]   <= '0;
        b_waiting[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < 3; c++) begin
        logic [1:0] queued;
        logic [3:0] lens;
        logic [2:0] waiting;
        logic [3:0] errors;
        queued  = aw_queued[c];
        lens    = aw_lens[c];
        waiting = b_waiting[c];
        errors  = b_errors[c];
        if (w_take[c]) begin
          if (s_w_last[c]) begin
            lens   = lens >> 2;
            queued = queued - 2'd1;
            w_sent[c] <= '0;
          end else begin
            w_sent[c] <= w_sent[c] + 2'd1;
          end
        end
        if (aw_take[c]) begin
          lens[queued*2+:2] = s_aw_len[c];
          queued = queued + 2'd1;
          client_aws[c] <= client_aws[c] + 4'd1;
        end
        if (b_take[c]) begin
          errors  = errors >> 1;
          waiting = waiting - 3'd1;
        end
        if (bus_b_take && m_axi_bid == c) begin
          errors[waiting] = m_axi_bresp[1];
          waiting = waiting + 3'd1;
          bus_bs[c] <= bus_bs[c] + 4'd1;
        end
        if (bus_aw_take && m_axi_awid == c) bus_aws[c] <= bus_aws[c] + 4'd1;
        aw_lens[c]   <= lens;
        aw_queued[c] <= queued;
        b_waiting[c] <= waiting;
        b_errors[c]  <= errors;
      end
    end
  end

  // ENVIRONMENT
  // One reset at the start. Client requests and bus responses hold until
  // taken. A client uses each cookie once at a time, reads stay within 256
  // bytes, and writes are at most four beats with at most two waiting for W.
  // The memory answers only tags in flight, with the burst's beat count, and
  // B only for IDs with an AW on the bus. EXOKAY is never returned, because
  // no access is exclusive.
  logic       first_cycle = 1'b1;
  logic [2:0] ar_wait;
  logic [8:0] ar_bytes_reg [4];
  logic [2:0] ar_cookie_reg[4];
  logic [2:0] aw_wait;
  logic [1:0] aw_len_reg   [4];
  logic [2:0] w_wait;
  logic       r_wait;
  logic [2:0] rid_reg;
  logic [1:0] rresp_reg;
  logic       b_wait;
  logic [1:0] bid_reg;
  logic [1:0] bresp_reg;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    ar_wait     <= s_ar_valid & ~s_ar_ready;
    aw_wait     <= s_aw_valid & ~s_aw_ready;
    w_wait      <= s_w_valid & ~s_w_ready;
    r_wait      <= m_axi_rvalid && !m_axi_rready;
    rid_reg     <= m_axi_rid;
    rresp_reg   <= m_axi_rresp;
    b_wait      <= m_axi_bvalid && !m_axi_bready;
    bid_reg     <= m_axi_bid;
    bresp_reg   <= m_axi_bresp;
    for (int c = 0; c < 3; c++) begin
      ar_bytes_reg[c]  <= s_ar_bytes[c];
      ar_cookie_reg[c] <= s_ar_cookie[c];
      aw_len_reg[c]    <= s_aw_len[c];
    end
  end

  always @* begin
    if (first_cycle) assume (rst);
    else assume (!rst);
    for (int c = 0; c < 3; c++) begin
      if (!first_cycle && ar_wait[c]) begin
        assume (s_ar_valid[c]);
        assume (s_ar_bytes[c] == ar_bytes_reg[c]);
        assume (s_ar_cookie[c] == ar_cookie_reg[c]);
      end
      if (s_ar_valid[c]) begin
        assume (s_ar_bytes[c] != 9'd0 && s_ar_bytes[c] <= 9'd256);
        assume (read_state[c][s_ar_cookie[c]] == IDLE);
      end
      if (!first_cycle && aw_wait[c]) begin
        assume (s_aw_valid[c]);
        assume (s_aw_len[c] == aw_len_reg[c]);
      end
      if (s_aw_valid[c]) assume (aw_queued[c] < 2'd2);
      if (!first_cycle && w_wait[c]) assume (s_w_valid[c]);
      if (s_w_valid[c]) assume (aw_queued[c] != 2'd0);
    end
    if (!first_cycle && r_wait) begin
      assume (m_axi_rvalid);
      assume (m_axi_rid == rid_reg);
      assume (m_axi_rresp == rresp_reg);
    end
    if (m_axi_rvalid) assume (in_flight[m_axi_rid] && m_axi_rresp != 2'b01);
    if (!first_cycle && b_wait) begin
      assume (m_axi_bvalid);
      assume (m_axi_bid == bid_reg);
      assume (m_axi_bresp == bresp_reg);
    end
    if (m_axi_bvalid)
      assume (m_axi_bid != 2'd3 && bus_aws[m_axi_bid] != bus_bs[m_axi_bid] && m_axi_bresp != 2'b01);
  end

  assign m_axi_rlast = tag_left[m_axi_rid] == 2'd0;

  // PROPERTIES
  always @(posedge clk) begin
    if (!rst) begin
      if (!init_done) begin
        assert (s_ar_ready == '0 && s_aw_ready == '0);
        assert (!m_axi_arvalid && !m_axi_awvalid);
      end

      // Read tags
      if (m_axi_arvalid) begin
        assert (m_axi_arid < READ_TAGS);
        assert (!in_flight[bus_arid]);
        assert (bus_ar_client != 2'd3);
        assert (read_state[bus_ar_client][bus_ar_cookie] == REQUESTED);
        assert (m_axi_arlen[7:2] == '0 &&
                m_axi_arlen[1:0] == read_beats[bus_ar_client][bus_ar_cookie]);
        if (bus_ar_client == CLIENT_PAY) assert (bus_arid >= 3'd4);
        if (bus_ar_client == CLIENT_DESC) assert (bus_arid != 3'd2 && bus_arid != 3'd3);
        if (bus_ar_client == CLIENT_WALK) assert (bus_arid != 3'd0 && bus_arid != 3'd1);
      end

      // Return to the issuing client, exactly once
      for (int c = 0; c < 3; c++) begin
        if (m_r_valid[c]) begin
          assert (m_r_cookie[c][7:3] == '0);
          assert (read_state[c][m_r_cookie[c][2:0]] == ISSUED ||
                  read_state[c][m_r_cookie[c][2:0]] == RETURNED);
          if (m_r_last[c]) assert (read_state[c][m_r_cookie[c][2:0]] == RETURNED);
        end
      end

      // Write IDs and B routing in order
      if (m_axi_awvalid) begin
        assert (m_axi_awaddr[63:62] != 2'd3);
        assert (m_axi_awid == {6'd0, m_axi_awaddr[63:62]});
        assert (bus_aws[m_axi_awaddr[63:62]] != client_aws[m_axi_awaddr[63:62]] ||
                aw_take[m_axi_awaddr[63:62]]);
      end
      for (int c = 0; c < 3; c++) begin
        if (m_b_valid[c]) begin
          assert (b_waiting[c] != 3'd0);
          assert (m_b_error[c] == b_errors[c][0]);
        end
      end
    end
  end

  // REACHABILITY
  // The reach task expects this assertion to fail, which shows that a read
  // returned to its client and a routed B response lie within the depth.
  logic read_returned;
  logic write_answered;

  always @(posedge clk) begin
    if (rst) begin
      read_returned  <= 1'b0;
      write_answered <= 1'b0;
    end else begin
      if (r_take[CLIENT_PAY] && m_r_last[CLIENT_PAY]) read_returned <= 1'b1;
      if (b_take != '0) write_answered <= 1'b1;
    end
  end

`ifdef REACH
  always @(posedge clk) begin
    if (!rst) assert (!(read_returned && write_answered));
  end
`endif

endmodule

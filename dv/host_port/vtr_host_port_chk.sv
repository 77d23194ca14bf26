// AXI4 master rules and tag bookkeeping for the host port.
module vtr_host_port_chk #(
    parameter int READ_TAGS = 128,
    parameter int ID_W      = 8,
    parameter int TAG_W     = 7
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    // Internal
    input logic [          2:0] ar_grant,
    input logic                 ar_accept,
    input logic [    TAG_W-1:0] ar_tag,
    input logic [READ_TAGS-1:0] tag_busy_reg,
    input logic                 aw_accept,
    input logic [          7:0] aw_len,

    // Client handshakes
    input logic s_desc_ar_ready,
    input logic s_pay_ar_ready,
    input logic s_walk_ar_ready,
    input logic s_place_aw_ready,
    input logic s_cqe_aw_ready,
    input logic s_msix_aw_ready,
    input logic s_place_w_ready,
    input logic s_cqe_w_ready,
    input logic s_msix_w_ready,

    // AXI4
    input logic [ID_W-1:0] m_axi_awid,
    input logic [    63:0] m_axi_awaddr,
    input logic [     7:0] m_axi_awlen,
    input logic [     2:0] m_axi_awsize,
    input logic [     1:0] m_axi_awburst,
    input logic            m_axi_awlock,
    input logic [     3:0] m_axi_awcache,
    input logic [     2:0] m_axi_awprot,
    input logic [     3:0] m_axi_awqos,
    input logic            m_axi_awvalid,
    input logic            m_axi_awready,
    input logic [   511:0] m_axi_wdata,
    input logic [    63:0] m_axi_wstrb,
    input logic            m_axi_wlast,
    input logic            m_axi_wvalid,
    input logic            m_axi_wready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic            m_axi_bvalid,
    input logic            m_axi_bready,
    input logic [ID_W-1:0] m_axi_arid,
    input logic [    63:0] m_axi_araddr,
    input logic [     7:0] m_axi_arlen,
    input logic [     2:0] m_axi_arsize,
    input logic [     1:0] m_axi_arburst,
    input logic            m_axi_arlock,
    input logic [     3:0] m_axi_arcache,
    input logic [     2:0] m_axi_arprot,
    input logic [     3:0] m_axi_arqos,
    input logic            m_axi_arvalid,
    input logic            m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic            m_axi_rlast,
    input logic            m_axi_rvalid,
    input logic            m_axi_rready
);

  localparam int RSVD = 2;
  localparam int CLIENT_PAY = 1;
  localparam int CLIENT_WALK = 2;

  // FIXED ATTRIBUTES
  // Every burst is INCR of 64-byte beats, normal non-exclusive, modifiable
  // and bufferable, unprivileged secure data, with no QoS.
  a_aw_attributes :
  assert property (@(posedge clk) disable iff (rst) !rst && m_axi_awvalid |->
      m_axi_awsize == 3'b110 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awqos == 4'd0)
  else $error("%m: AW attributes differ from the fixed values");

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (rst) !rst && m_axi_arvalid |->
      m_axi_arsize == 3'b110 && m_axi_arburst == 2'b01 && !m_axi_arlock &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_arqos == 4'd0)
  else $error("%m: AR attributes differ from the fixed values");

  // HANDSHAKE RULES
  vtr_handshake_chk #(
      .WIDTH(ID_W + 64 + 8)
  ) u_aw (
      .clk  (clk),
      .rst  (rst),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  vtr_handshake_chk #(
      .WIDTH(512 + 64 + 1)
  ) u_w (
      .clk  (clk),
      .rst  (rst),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  vtr_handshake_chk #(
      .WIDTH(ID_W + 64 + 8)
  ) u_ar (
      .clk  (clk),
      .rst  (rst),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  // RESET AND INITIALIZATION
  a_quiet_in_reset :
  assert property (@(posedge clk) rst ##1 rst |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
  else $error("%m: a valid or ready output is high in reset");

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !(s_desc_ar_ready ||
      s_pay_ar_ready || s_walk_ar_ready || s_place_aw_ready || s_cqe_aw_ready ||
      s_msix_aw_ready || s_place_w_ready || s_cqe_w_ready || s_msix_w_ready))
  else $error("%m: a request was taken before the sweep ended");

  // BURST SHAPE
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      (m_axi_awaddr[5:0] == 6'd0) && ({1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]} < 7'd64) &&
      (m_axi_awlen < 8'd64))
  else
    $error(
        "%m: write burst at %h length %0d is misaligned or crosses 4 KiB", m_axi_awaddr, m_axi_awlen
    );

  a_ar_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      (m_axi_araddr[5:0] == 6'd0) && (m_axi_arlen < 8'd4) &&
      ({1'b0, m_axi_araddr[11:6]} + {1'b0, m_axi_arlen[5:0]} < 7'd64))
  else
    $error(
        "%m: read burst at %h length %0d is misaligned or crosses 4 KiB", m_axi_araddr, m_axi_arlen
    );

  a_aw_id :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awid < 3)
  else $error("%m: AWID %0d names no client", m_axi_awid);

  a_ar_id :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arid < READ_TAGS)
  else $error("%m: ARID %0d is not a tag", m_axi_arid);

  // TAG RESERVES
  a_tag_free :
  assert property (@(posedge clk) disable iff (rst) ar_accept |-> !tag_busy_reg[ar_tag])
  else $error("%m: tag %0d given out while busy", ar_tag);

  a_payload_shared :
  assert property (@(posedge clk) disable iff (rst) ar_accept && ar_grant[CLIENT_PAY] |->
      ar_tag >= 2 * RSVD)
  else $error("%m: a payload read took reserved tag %0d", ar_tag);

  a_desc_tags :
  assert property (@(posedge clk) disable iff (rst) ar_accept && ar_grant[0] |->
      (ar_tag < RSVD) || (ar_tag >= 2 * RSVD))
  else $error("%m: a descriptor read took walk tag %0d", ar_tag);

  a_walk_tags :
  assert property (@(posedge clk) disable iff (rst) ar_accept && ar_grant[CLIENT_WALK] |->
      (ar_tag >= RSVD))
  else $error("%m: a walk read took descriptor tag %0d", ar_tag);

  // OUTSTANDING BOOKKEEPING
  // Reads by ID at the bus, writes by ID, and burst lengths in AW order.
  bit       read_open  [READ_TAGS];
  int       write_open [        3];
  int       beat_count;
  bit [7:0] burst_lens [        $];

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (read_open[index]) read_open[index] <= 1'b0;
      foreach (write_open[index]) write_open[index] <= 0;
      beat_count <= 0;
      burst_lens.delete();
    end else begin
      int opened[3];
      foreach (opened[index]) opened[index] = 0;

      if (m_axi_arvalid && m_axi_arready) begin
        a_arid_unique :
        assert (!read_open[m_axi_arid])
        else $error("%m: ARID %0d reused while in flight", m_axi_arid);
        read_open[m_axi_arid] <= 1'b1;
      end

      if (m_axi_rvalid && m_axi_rready) begin
        a_r_known :
        assert (m_axi_rid < READ_TAGS && read_open[m_axi_rid[TAG_W-1:0]])
        else $error("%m: R beat for ID %0d with no read in flight", m_axi_rid);
        if (m_axi_rlast && m_axi_rid < READ_TAGS) read_open[m_axi_rid[TAG_W-1:0]] <= 1'b0;
      end

      if (m_axi_awvalid && m_axi_awready && m_axi_awid < 3) opened[m_axi_awid] = 1;

      if (m_axi_bvalid && m_axi_bready) begin
        a_b_known :
        assert (m_axi_bid < 3 && write_open[m_axi_bid[1:0]] + opened[m_axi_bid[1:0]] > 0)
        else $error("%m: B response for ID %0d with no write outstanding", m_axi_bid);
        if (m_axi_bid < 3) opened[m_axi_bid[1:0]] -= 1;
      end
      foreach (write_open[index]) write_open[index] <= write_open[index] + opened[index];

      // WLAST on the last beat of the burst in AW order
      if (aw_accept) burst_lens.push_back(aw_len);
      if (m_axi_wvalid && m_axi_wready) begin
        if (burst_lens.size() == 0) begin
          a_w_owner :
          assert (0)
          else $error("%m: W beat with no burst accepted");
        end else begin
          a_wlast :
          assert (m_axi_wlast == (beat_count == int'(burst_lens[0])))
          else
            $error(
                "%m: WLAST %0d on beat %0d of a %0d-beat burst",
                m_axi_wlast,
                beat_count,
                int'(burst_lens[0]) + 1
            );
          if (m_axi_wlast) begin
            void'(burst_lens.pop_front());
            beat_count <= 0;
          end else begin
            beat_count <= beat_count + 1;
          end
        end
      end
    end
  end

endmodule

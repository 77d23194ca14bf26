// Port properties of the host port: read tag ownership, return to the issuing client and B routing.
module vtr_host_port_props #(
    parameter READ_TAGS = 128,
    parameter ID_W      = 8
) (
    input logic            clk,
    input logic            rst,
    input logic            init_done,
    input logic            s_desc_ar_valid,
    input logic            s_desc_ar_ready,
    input logic [    63:0] s_desc_ar_addr,
    input logic [     8:0] s_desc_ar_bytes,
    input logic [     7:0] s_desc_ar_cookie,
    input logic            m_desc_r_valid,
    input logic            m_desc_r_ready,
    input logic [     7:0] m_desc_r_cookie,
    input logic            m_desc_r_last,
    input logic            s_pay_ar_valid,
    input logic            s_pay_ar_ready,
    input logic [    63:0] s_pay_ar_addr,
    input logic [     8:0] s_pay_ar_bytes,
    input logic [     7:0] s_pay_ar_cookie,
    input logic            m_pay_r_valid,
    input logic            m_pay_r_ready,
    input logic [     7:0] m_pay_r_cookie,
    input logic            m_pay_r_last,
    input logic            s_walk_ar_valid,
    input logic            s_walk_ar_ready,
    input logic [    63:0] s_walk_ar_addr,
    input logic [     8:0] s_walk_ar_bytes,
    input logic [     7:0] s_walk_ar_cookie,
    input logic            m_walk_r_valid,
    input logic            m_walk_r_ready,
    input logic [     7:0] m_walk_r_cookie,
    input logic            m_walk_r_last,
    input logic            s_place_aw_valid,
    input logic            s_place_aw_ready,
    input logic [    63:0] s_place_aw_addr,
    input logic            m_place_b_valid,
    input logic            m_place_b_ready,
    input logic            m_place_b_error,
    input logic            s_cqe_aw_valid,
    input logic            s_cqe_aw_ready,
    input logic [    63:0] s_cqe_aw_addr,
    input logic            m_cqe_b_valid,
    input logic            m_cqe_b_ready,
    input logic            m_cqe_b_error,
    input logic            s_msix_aw_valid,
    input logic            s_msix_aw_ready,
    input logic [    63:0] s_msix_aw_addr,
    input logic            m_msix_b_valid,
    input logic            m_msix_b_ready,
    input logic            m_msix_b_error,
    input logic [ID_W-1:0] m_axi_awid,
    input logic [    63:0] m_axi_awaddr,
    input logic            m_axi_awvalid,
    input logic            m_axi_awready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [     1:0] m_axi_bresp,
    input logic            m_axi_bvalid,
    input logic            m_axi_bready,
    input logic [ID_W-1:0] m_axi_arid,
    input logic [    63:0] m_axi_araddr,
    input logic [     7:0] m_axi_arlen,
    input logic            m_axi_arvalid,
    input logic            m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic            m_axi_rlast,
    input logic            m_axi_rvalid,
    input logic            m_axi_rready
);

  localparam CLIENT_DESC = 0;
  localparam CLIENT_PAY = 1;
  localparam CLIENT_WALK = 2;
  localparam RESERVED_TAGS = 4;

  // CLIENT VIEWS
  // Read clients are descriptor, payload and walk, write clients placement,
  // CQE and message, in that order.
  logic [ 2:0] s_ar_valid;
  logic [ 2:0] s_ar_ready;
  logic [63:0] s_ar_addr   [3];
  logic [ 8:0] s_ar_bytes  [3];
  logic [ 7:0] s_ar_cookie [3];
  logic [ 2:0] m_r_valid;
  logic [ 2:0] m_r_ready;
  logic [ 7:0] m_r_cookie  [3];
  logic [ 2:0] m_r_last;
  logic [ 2:0] s_aw_valid;
  logic [ 2:0] s_aw_ready;
  logic [63:0] s_aw_addr   [3];
  logic [ 2:0] m_b_valid;
  logic [ 2:0] m_b_ready;
  logic [ 2:0] m_b_error;

  assign s_ar_valid = {s_walk_ar_valid, s_pay_ar_valid, s_desc_ar_valid};
  assign s_ar_ready = {s_walk_ar_ready, s_pay_ar_ready, s_desc_ar_ready};
  assign m_r_valid  = {m_walk_r_valid, m_pay_r_valid, m_desc_r_valid};
  assign m_r_ready  = {m_walk_r_ready, m_pay_r_ready, m_desc_r_ready};
  assign m_r_last   = {m_walk_r_last, m_pay_r_last, m_desc_r_last};
  assign s_aw_valid = {s_msix_aw_valid, s_cqe_aw_valid, s_place_aw_valid};
  assign s_aw_ready = {s_msix_aw_ready, s_cqe_aw_ready, s_place_aw_ready};
  assign m_b_valid  = {m_msix_b_valid, m_cqe_b_valid, m_place_b_valid};
  assign m_b_ready  = {m_msix_b_ready, m_cqe_b_ready, m_place_b_ready};
  assign m_b_error  = {m_msix_b_error, m_cqe_b_error, m_place_b_error};
  assign s_ar_addr[0] = s_desc_ar_addr;
  assign s_ar_addr[1] = s_pay_ar_addr;
  assign s_ar_addr[2] = s_walk_ar_addr;
  assign s_ar_bytes[0] = s_desc_ar_bytes;
  assign s_ar_bytes[1] = s_pay_ar_bytes;
  assign s_ar_bytes[2] = s_walk_ar_bytes;
  assign s_ar_cookie[0] = s_desc_ar_cookie;
  assign s_ar_cookie[1] = s_pay_ar_cookie;
  assign s_ar_cookie[2] = s_walk_ar_cookie;
  assign m_r_cookie[0] = m_desc_r_cookie;
  assign m_r_cookie[1] = m_pay_r_cookie;
  assign m_r_cookie[2] = m_walk_r_cookie;
  assign s_aw_addr[0] = s_place_aw_addr;
  assign s_aw_addr[1] = s_cqe_aw_addr;
  assign s_aw_addr[2] = s_msix_aw_addr;

  typedef struct {
    logic [63:0] addr;
    logic [7:0]  len;
    logic [7:0]  cookie;
  } read_t;

  read_t       waiting_reads [3][$];  // accepted at a client, not yet on the bus
  logic [63:0] waiting_writes[3][$];
  logic        b_errors      [3][$];  // bus B error bits not yet delivered
  int          returned      [3][int];  // last beats taken on the bus, by client and cookie
  logic        in_flight     [READ_TAGS];
  int          tag_client    [READ_TAGS];
  logic [7:0]  tag_cookie    [READ_TAGS];
  logic        started;

  function automatic logic [7:0] len_of(input logic [63:0] addr, input logic [8:0] bytes);
    logic [9:0] end_byte;
    end_byte = {4'd0, addr[5:0]} + {1'b0, bytes} - 10'd1;
    return {4'd0, end_byte[9:6]};
  endfunction

  // BUS REQUEST OWNERS
  int ar_client;
  int ar_index;
  int aw_index;

  always_comb begin
    ar_client = -1;
    ar_index  = -1;
    for (int c = 2; c >= 0; c--) begin
      for (int index = waiting_reads[c].size() - 1; index >= 0; index--) begin
        if (waiting_reads[c][index].addr == m_axi_araddr && waiting_reads[c][index].len == m_axi_arlen) begin
          ar_client = c;
          ar_index  = index;
        end
      end
    end
    aw_index = -1;
    if (m_axi_awid < 3) begin
      for (int index = waiting_writes[int'(m_axi_awid)].size() - 1; index >= 0; index--) begin
        if (waiting_writes[int'(m_axi_awid)][index] == m_axi_awaddr) aw_index = index;
      end
    end
  end

  logic [2:0] return_known;
  logic [2:0] b_owed;
  logic [2:0] b_in_order;

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      return_known[c] = returned[c].exists(int'(m_r_cookie[c])) && returned[c][int'(m_r_cookie[c])] > 0;
      b_owed[c]       = b_errors[c].size() != 0;
      b_in_order[c]   = b_owed[c] && m_b_error[c] == b_errors[c][0];
    end
  end

  // TRACKING
  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      for (int c = 0; c < 3; c++) begin
        waiting_reads[c].delete();
        waiting_writes[c].delete();
        b_errors[c].delete();
        returned[c].delete();
      end
      for (int t = 0; t < READ_TAGS; t++) begin
        in_flight[t]  <= 1'b0;
        tag_client[t] <= -1;
        tag_cookie[t] <= '0;
      end
    end else begin
      for (int c = 0; c < 3; c++) begin
        if (s_ar_valid[c] && s_ar_ready[c]) begin
          read_t read;
          read.addr   = {s_ar_addr[c][63:6], 6'd0};
          read.len    = len_of(s_ar_addr[c], s_ar_bytes[c]);
          read.cookie = s_ar_cookie[c];
          waiting_reads[c].push_back(read);
        end
        if (s_aw_valid[c] && s_aw_ready[c]) waiting_writes[c].push_back({s_aw_addr[c][63:6], 6'd0});
        if (m_r_valid[c] && m_r_ready[c] && m_r_last[c] && return_known[c])
          returned[c][int'(m_r_cookie[c])]--;
        if (m_b_valid[c] && m_b_ready[c] && b_owed[c]) void'(b_errors[c].pop_front());
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid < READ_TAGS) begin
        in_flight[int'(m_axi_arid)]  <= 1'b1;
        tag_client[int'(m_axi_arid)] <= ar_client;
        if (ar_client >= 0) begin
          tag_cookie[int'(m_axi_arid)] <= waiting_reads[ar_client][ar_index].cookie;
          waiting_reads[ar_client].delete(ar_index);
        end
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid < READ_TAGS) begin
        in_flight[int'(m_axi_rid)] <= 1'b0;
        if (tag_client[int'(m_axi_rid)] >= 0) begin
          int c;
          int cookie;
          c = tag_client[int'(m_axi_rid)];
          cookie = int'(tag_cookie[int'(m_axi_rid)]);
          if (returned[c].exists(cookie)) returned[c][cookie]++;
          else returned[c][cookie] = 1;
        end
      end
      if (m_axi_awvalid && m_axi_awready && aw_index >= 0) waiting_writes[int'(m_axi_awid)].delete(aw_index);
      if (m_axi_bvalid && m_axi_bready && m_axi_bid < 3) b_errors[int'(m_axi_bid)].push_back(m_axi_bresp[1]);
    end
  end

  // PROPERTIES
  a_props_no_request_in_init :
  assert property (@(posedge clk) started && !rst && !init_done |->
      s_ar_ready == '0 && s_aw_ready == '0 && !m_axi_arvalid && !m_axi_awvalid)
  else $error("%m: request taken or issued before init_done");

  a_arid_range :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arid < READ_TAGS)
  else $error("%m: ARID %0d out of range", m_axi_arid);

  a_arid_free :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && m_axi_arid < READ_TAGS |->
      !in_flight[int'(m_axi_arid)])
  else $error("%m: ARID %0d reused while its read is in flight", m_axi_arid);

  a_ar_from_client :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> ar_client >= 0)
  else $error("%m: bus read matches no client request");

  a_payload_shared_tag :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && ar_client == CLIENT_PAY |->
      m_axi_arid >= RESERVED_TAGS)
  else $error("%m: payload read holds reserved tag %0d", m_axi_arid);

  a_descriptor_tag :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && ar_client == CLIENT_DESC |->
      m_axi_arid != 2 && m_axi_arid != 3)
  else $error("%m: descriptor read holds walk tag %0d", m_axi_arid);

  a_walk_tag :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && ar_client == CLIENT_WALK |->
      m_axi_arid != 0 && m_axi_arid != 1)
  else $error("%m: walk read holds descriptor tag %0d", m_axi_arid);

  a_write_id :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awid < 3 && aw_index >= 0)
  else $error("%m: AW with ID %0d matches no request of that client", m_axi_awid);

  genvar client;
  generate
    for (client = 0; client < 3; client++) begin : g_client
      a_return_once :
      assert property (@(posedge clk) disable iff (rst)
          m_r_valid[client] && m_r_last[client] |-> return_known[client])
      else $error("%m: last beat of cookie %0d not returned on the bus for this client",
                  m_r_cookie[client]);

      a_b_routed :
      assert property (@(posedge clk) disable iff (rst) m_b_valid[client] |-> b_in_order[client])
      else $error("%m: B response not owed to this client or out of order");
    end
  endgenerate

endmodule

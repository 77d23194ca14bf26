// Port properties of the context store: lock ownership, forwarded values and snapshot latency.
`include "vtr_defs.vh"

module vtr_ctx_store_props #(
    parameter CONN_COUNT   = 4096,
    parameter CLIENT_COUNT = 5,
    parameter RESP_DEPTH   = 4,
    parameter CONN_W       = 12
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   init_done,
    input logic [               CLIENT_COUNT-1:0] s_req_valid,
    input logic [               CLIENT_COUNT-1:0] s_req_ready,
    input logic [ CLIENT_COUNT*`VTR_CTX_OP_W-1:0] s_req_op,
    input logic [CLIENT_COUNT*`VTR_CTX_REC_W-1:0] s_req_rec,
    input logic [        CLIENT_COUNT*CONN_W-1:0] s_req_conn,
    input logic [    CLIENT_COUNT*`VTR_CFG_W-1:0] s_req_data,
    input logic [               CLIENT_COUNT-1:0] s_write_valid,
    input logic [               CLIENT_COUNT-1:0] s_write_ready,
    input logic [ CLIENT_COUNT*`VTR_CTX_OP_W-1:0] s_write_op,
    input logic [CLIENT_COUNT*`VTR_CTX_REC_W-1:0] s_write_rec,
    input logic [        CLIENT_COUNT*CONN_W-1:0] s_write_conn,
    input logic [    CLIENT_COUNT*`VTR_CFG_W-1:0] s_write_data,
    input logic [               CLIENT_COUNT-1:0] m_rsp_valid,
    input logic [               CLIENT_COUNT-1:0] m_rsp_ready,
    input logic [    CLIENT_COUNT*`VTR_CFG_W-1:0] m_rsp_data,
    input logic [               CLIENT_COUNT-1:0] m_rsp_mismatch
);

  localparam OP_W = `VTR_CTX_OP_W;
  localparam REC_W = `VTR_CTX_REC_W;
  localparam DATA_W = `VTR_CFG_W;
  localparam SNAPSHOT_BOUND = 3;  // ready cycles from acceptance with an empty FIFO

  typedef struct {
    logic              lock;
    int                record;
    logic [DATA_W-1:0] value;  // a snapshot's value at acceptance
    int                ahead;
    int                ready_cycles;
  } entry_t;

  entry_t            queue          [CLIENT_COUNT][$];
  logic [DATA_W-1:0] model          [int];  // record values by record key, zero when absent
  int                granted_client [int];  // lock owners by record key
  logic              started;

  function automatic int key_of(input logic [REC_W-1:0] rec, input logic [CONN_W-1:0] conn);
    return int'(rec) * CONN_COUNT + int'(conn);
  endfunction

  function automatic logic [DATA_W-1:0] masked(input logic [REC_W-1:0] rec,
                                                input logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] mask;
    mask = '1;
    if (rec == `VTR_CTX_REC_REQ) mask = {{(DATA_W - `VTR_REQ_W) {1'b0}}, {`VTR_REQ_W{1'b1}}};
    if (rec == `VTR_CTX_REC_RSP) mask = {{(DATA_W - `VTR_RSP_W) {1'b0}}, {`VTR_RSP_W{1'b1}}};
    return data & mask;
  endfunction

  function automatic logic [DATA_W-1:0] value_of(input int key);
    return model.exists(key) ? model[key] : '0;
  endfunction

  // RESPONSE VIEW
  // Each client's head entry says what its shown response must be.
  logic [CLIENT_COUNT-1:0] owed;
  logic [CLIENT_COUNT-1:0] head_grant;
  logic [CLIENT_COUNT-1:0] grant_free;
  logic [CLIENT_COUNT-1:0] value_right;
  logic [CLIENT_COUNT-1:0] snapshot_late;
  logic [CLIENT_COUNT-1:0] over_credit;

  always_comb begin
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      entry_t head;
      logic [DATA_W-1:0] seen;
      head             = '{default: 0};
      seen             = m_rsp_data[c*DATA_W+:DATA_W];
      owed[c]          = queue[c].size() != 0;
      head_grant[c]    = 1'b0;
      grant_free[c]    = 1'b1;
      value_right[c]   = 1'b1;
      snapshot_late[c] = 1'b0;
      over_credit[c]   = queue[c].size() > RESP_DEPTH;
      if (m_rsp_valid[c] && owed[c]) begin
        head = queue[c][0];
        if (head.lock && !m_rsp_mismatch[c]) begin
          head_grant[c]  = 1'b1;
          grant_free[c]  = !granted_client.exists(head.record) || granted_client[head.record] == c;
          value_right[c] = seen == value_of(head.record);
        end else if (!head.lock) begin
          value_right[c] = seen == head.value;
        end
      end
      for (int index = 0; index < queue[c].size(); index++) begin
        if (!queue[c][index].lock && m_rsp_ready[c] &&
            queue[c][index].ready_cycles + 1 >= queue[c][index].ahead + SNAPSHOT_BOUND &&
            !(index == 0 && m_rsp_valid[c]))
          snapshot_late[c] = 1'b1;
      end
    end
  end

  // TRACKING
  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      for (int c = 0; c < CLIENT_COUNT; c++) queue[c].delete();
      model.delete();
      granted_client.delete();
    end else begin
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        if (m_rsp_ready[c]) begin
          for (int index = 0; index < queue[c].size(); index++) queue[c][index].ready_cycles++;
        end
        if (head_grant[c] && !granted_client.exists(queue[c][0].record))
          granted_client[queue[c][0].record] = c;
        if (m_rsp_valid[c] && m_rsp_ready[c] && owed[c]) void'(queue[c].pop_front());
      end

      // Snapshots and locks first
      // A configuration snapshot accepted in the cycle of a configuration
      // write returns the old record, whichever client made the write.
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        if (s_req_valid[c] && s_req_ready[c]) begin
          logic [OP_W-1:0] op;
          int key;
          op  = s_req_op[c*OP_W+:OP_W];
          key = key_of(s_req_rec[c*REC_W+:REC_W], s_req_conn[c*CONN_W+:CONN_W]);
          if (op == `VTR_CTX_OP_SNAPSHOT || op == `VTR_CTX_OP_LOCK) begin
            entry_t entry;
            entry.lock         = op == `VTR_CTX_OP_LOCK;
            entry.record       = key;
            entry.value        = value_of(key);
            entry.ahead        = queue[c].size();
            entry.ready_cycles = 0;
            queue[c].push_back(entry);
          end
        end
      end

      // Writebacks and releases
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        if (s_req_valid[c] && s_req_ready[c]) begin
          logic [OP_W-1:0] op;
          logic [REC_W-1:0] rec;
          int key;
          op  = s_req_op[c*OP_W+:OP_W];
          rec = s_req_rec[c*REC_W+:REC_W];
          key = key_of(rec, s_req_conn[c*CONN_W+:CONN_W]);
          if (op == `VTR_CTX_OP_WRITEBACK || op == `VTR_CTX_OP_RELEASE) begin
            if (op == `VTR_CTX_OP_WRITEBACK) model[key] = masked(rec, s_req_data[c*DATA_W+:DATA_W]);
            if (rec != `VTR_CTX_REC_CFG) granted_client.delete(key);
          end
        end
        if (s_write_valid[c] && s_write_ready[c]) begin
          logic [REC_W-1:0] rec;
          int key;
          rec = s_write_rec[c*REC_W+:REC_W];
          key = key_of(rec, s_write_conn[c*CONN_W+:CONN_W]);
          if (s_write_op[c*OP_W+:OP_W] == `VTR_CTX_OP_WRITEBACK)
            model[key] = masked(rec, s_write_data[c*DATA_W+:DATA_W]);
          granted_client.delete(key);
        end
      end
    end
  end

  // PROPERTIES
  a_props_no_accept_in_init :
  assert property (@(posedge clk) started && !rst && !init_done |-> s_req_ready == '0)
  else $error("%m: request accepted before init_done");

  // ONE ACCEPT A CYCLE IN EACH PIPELINE
  logic [CLIENT_COUNT-1:0] accept_config;
  logic [CLIENT_COUNT-1:0] accept_record;

  always_comb begin
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      accept_config[c] = s_req_valid[c] && s_req_ready[c] &&
          s_req_op[c*OP_W+:OP_W] == `VTR_CTX_OP_SNAPSHOT &&
          s_req_rec[c*REC_W+:REC_W] == `VTR_CTX_REC_CFG;
      accept_record[c] = (s_req_valid[c] && s_req_ready[c] && !accept_config[c]) ||
          (s_write_valid[c] && s_write_ready[c]);
    end
  end

  a_props_one_accept :
  assert property (@(posedge clk) disable iff (rst)
      $onehot0(accept_record) && $onehot0(accept_config))
  else $error("%m: two requests accepted in one cycle by one pipeline");

  genvar client;
  generate
    for (client = 0; client < CLIENT_COUNT; client++) begin : g_client
      a_response_owed :
      assert property (@(posedge clk) disable iff (rst) m_rsp_valid[client] |-> owed[client])
      else $error("%m: response with no snapshot or lock outstanding");

      a_within_credit :
      assert property (@(posedge clk) disable iff (rst) !over_credit[client])
      else $error("%m: more than %0d snapshots and locks outstanding", RESP_DEPTH);

      a_lock_exclusive :
      assert property (@(posedge clk) disable iff (rst) head_grant[client] |-> grant_free[client])
      else $error("%m: lock granted while another client holds the record");

      a_lock_value :
      assert property (@(posedge clk) disable iff (rst) m_rsp_valid[client] |-> value_right[client])
      else $error("%m: response does not carry the last written-back value");

      a_snapshot_latency :
      assert property (@(posedge clk) disable iff (rst) !snapshot_late[client])
      else $error("%m: snapshot not answered within %0d ready cycles", SNAPSHOT_BOUND);

      // Two grants of one record shown at once
      for (genvar other = client + 1; other < CLIENT_COUNT; other++) begin : g_pair
        a_grants_apart :
        assert property (@(posedge clk) disable iff (rst)
            head_grant[client] && head_grant[other] |->
            queue[client][0].record != queue[other][0].record)
        else $error("%m: one record granted to two clients");
      end
    end
  endgenerate

endmodule

// Bound checker for vtr_ctx_store: port rules, lock ownership and hold time.
`include "vtr_defs.vh"

module vtr_ctx_store_chk #(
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
    input logic [    CLIENT_COUNT*`VTR_GEN_W-1:0] s_req_gen,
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
    input logic [               CLIENT_COUNT-1:0] m_rsp_mismatch,
    // Internal
    input logic [               CLIENT_COUNT-1:0] rsp_push,
    input logic [               CLIENT_COUNT-1:0] record_push,
    input logic [               CLIENT_COUNT-1:0] config_push,
    input logic [               CLIENT_COUNT-1:0] config_grant,
    input logic                                   config_write_pending,
    input logic                                   grant_parked,
    input logic                                   l_park,
    input logic                                   l_alloc,
    input logic                                   l_evict,
    input logic                                   r_undo,
    input logic                                   r_cache_forward_reg,
    input logic                                   r_sram_forward_reg
);

  localparam OP_W = `VTR_CTX_OP_W;
  localparam REC_W = `VTR_CTX_REC_W;
  localparam LOCK_CYCLES = `VTR_CTX_LOCK_CYCLES;

  typedef struct {
    logic [REC_W-1:0]  rec;
    logic [CONN_W-1:0] conn;
    logic              lock;
  } pending_t;

  typedef struct {
    logic [REC_W-1:0]  rec;
    logic [CONN_W-1:0] conn;
    longint            since;
    bit                reported;
  } held_t;

  pending_t pending[CLIENT_COUNT][$];
  held_t held[CLIENT_COUNT][$];
  int outstanding[CLIENT_COUNT];
  longint cycle;
  logic started;
  bit expect_lock_timeout;
  int lock_timeout_count;  // read by the testbench in expected-violation runs

  initial begin
    expect_lock_timeout = $test$plusargs("ctx_expect_lock_timeout");
    started             = 1'b0;
    lock_timeout_count  = 0;
    cycle               = 0;
  end

  function automatic logic [OP_W-1:0] op_of(int client);
    return s_req_op[client*OP_W+:OP_W];
  endfunction

  function automatic logic [REC_W-1:0] rec_of(int client);
    return s_req_rec[client*REC_W+:REC_W];
  endfunction

  function automatic logic [CONN_W-1:0] conn_of(int client);
    return s_req_conn[client*CONN_W+:CONN_W];
  endfunction

  // ACCEPTANCE
  // Registers hold leftover values until the first edge in reset, so these
  // start from the second edge.
  always @(posedge clk) begin
    started <= 1'b1;
  end

  a_no_accept_in_init :
  assert property (@(posedge clk) started && !init_done |-> s_req_ready == '0 &&
      s_write_ready == '0)
  else $error("%m: request accepted before init_done");

  a_no_response_in_init :
  assert property (@(posedge clk) started && !init_done |-> m_rsp_valid == '0)
  else $error("%m: response valid before init_done");

  // One configuration snapshot and one other request can be accepted in a
  // cycle.
  logic [CLIENT_COUNT-1:0] config_read;
  always_comb begin
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      config_read[c] = s_req_rec[c*REC_W+:REC_W] == `VTR_CTX_REC_CFG &&
          (s_req_op[c*OP_W+:OP_W] == `VTR_CTX_OP_SNAPSHOT ||
           s_req_op[c*OP_W+:OP_W] == `VTR_CTX_OP_LOCK);
    end
  end

  a_one_accept :
  assert property (@(posedge clk) disable iff (rst)
      $onehot0({s_write_ready, s_req_ready & ~config_read}))
  else $error("%m: more than one record request accepted");

  a_one_config_accept :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_req_ready & config_read))
  else $error("%m: more than one configuration snapshot accepted");

  a_config_grant_kind :
  assert property (@(posedge clk) disable iff (rst) (config_grant & ~config_read) == '0)
  else $error("%m: configuration pipeline took another request");

  // A configuration write is accepted in cycle w and written in w + 2, so
  // no snapshot is accepted in w + 1.
  a_config_write_gap :
  assert property (@(posedge clk) disable iff (rst) config_write_pending |-> config_grant == '0)
  else $error("%m: configuration snapshot accepted behind a configuration write");

  a_push_apart :
  assert property (@(posedge clk) disable iff (rst) (record_push & config_push) == '0)
  else $error("%m: record and configuration answers pushed together");

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) (s_req_ready & ~s_req_valid) == '0 &&
      (s_write_ready & ~s_write_valid) == '0)
  else $error("%m: ready without valid");

  a_no_park_grant_with_accept :
  assert property (@(posedge clk) disable iff (rst) grant_parked |->
      (s_req_ready & ~config_grant) == '0 && s_write_ready == '0)
  else $error("%m: port accepted while a parked lock was granted");

  // CLIENT RULES AND STREAMS
  genvar client;
  generate
    for (client = 0; client < CLIENT_COUNT; client++) begin : g_client
      wire [OP_W+REC_W+CONN_W+`VTR_GEN_W+`VTR_CFG_W-1:0] request_fields = {
        s_req_op[client*OP_W+:OP_W],
        s_req_rec[client*REC_W+:REC_W],
        s_req_conn[client*CONN_W+:CONN_W],
        s_req_gen[client*`VTR_GEN_W+:`VTR_GEN_W],
        s_req_data[client*`VTR_CFG_W+:`VTR_CFG_W]
      };

      vtr_handshake_chk #(
          .WIDTH(OP_W + REC_W + CONN_W + `VTR_GEN_W + `VTR_CFG_W)
      ) u_request_chk (
          .clk  (clk),
          .rst  (rst),
          .valid(s_req_valid[client]),
          .ready(s_req_ready[client]),
          .data (request_fields)
      );

      wire [OP_W+REC_W+CONN_W+`VTR_CFG_W-1:0] write_fields = {
        s_write_op[client*OP_W+:OP_W],
        s_write_rec[client*REC_W+:REC_W],
        s_write_conn[client*CONN_W+:CONN_W],
        s_write_data[client*`VTR_CFG_W+:`VTR_CFG_W]
      };

      vtr_handshake_chk #(
          .WIDTH(OP_W + REC_W + CONN_W + `VTR_CFG_W)
      ) u_write_chk (
          .clk  (clk),
          .rst  (rst),
          .valid(s_write_valid[client]),
          .ready(s_write_ready[client]),
          .data (write_fields)
      );

      vtr_handshake_chk #(
          .WIDTH(`VTR_CFG_W + 1)
      ) u_response_chk (
          .clk  (clk),
          .rst  (rst),
          .valid(m_rsp_valid[client]),
          .ready(m_rsp_ready[client]),
          .data ({m_rsp_mismatch[client], m_rsp_data[client*`VTR_CFG_W+:`VTR_CFG_W]})
      );

      a_no_cfg_lock :
      assert property (@(posedge clk) disable iff (rst) s_req_valid[client] &&
          (s_req_op[client*OP_W+:OP_W] == `VTR_CTX_OP_LOCK ||
           s_req_op[client*OP_W+:OP_W] == `VTR_CTX_OP_RELEASE) |->
          s_req_rec[client*REC_W+:REC_W] != `VTR_CTX_REC_CFG)
      else $error("%m: lock or release of a configuration record");

      a_record_known :
      assert property (@(posedge clk) disable iff (rst) s_req_valid[client] |->
          s_req_rec[client*REC_W+:REC_W] != 2'd3)
      else $error("%m: unknown record type");

      a_conn_range :
      assert property (@(posedge clk) disable iff (rst) s_req_valid[client] |->
          32'(s_req_conn[client*CONN_W+:CONN_W]) < CONN_COUNT)
      else $error("%m: connection index out of range");

      a_write_kind :
      assert property (@(posedge clk) disable iff (rst) s_write_valid[client] |->
          (s_write_op[client*OP_W+:OP_W] == `VTR_CTX_OP_WRITEBACK ||
           s_write_op[client*OP_W+:OP_W] == `VTR_CTX_OP_RELEASE) &&
          (s_write_rec[client*REC_W+:REC_W] == `VTR_CTX_REC_REQ ||
           s_write_rec[client*REC_W+:REC_W] == `VTR_CTX_REC_RSP) &&
          32'(s_write_conn[client*CONN_W+:CONN_W]) < CONN_COUNT)
      else $error("%m: writeback port carries another operation or a configuration record");

      // Writebacks win arbitration, so one waits at most one turn of the
      // round-robin among clients.
      a_writeback_progress :
      assert property (@(posedge clk) disable iff (rst || !init_done) s_req_valid[client] &&
          (s_req_op[client*OP_W+:OP_W] == `VTR_CTX_OP_WRITEBACK ||
           s_req_op[client*OP_W+:OP_W] == `VTR_CTX_OP_RELEASE) |->
          ##[0:CLIENT_COUNT-1] s_req_ready[client])
      else $error("%m: writeback waited more than %0d cycles", CLIENT_COUNT - 1);

      a_write_progress :
      assert property (@(posedge clk) disable iff (rst || !init_done) s_write_valid[client] |->
          ##[0:CLIENT_COUNT-1] s_write_ready[client])
      else $error("%m: writeback port waited more than %0d cycles", CLIENT_COUNT - 1);
    end
  endgenerate

  // LOCK OWNERSHIP AND HOLD TIME
  // Pending snapshots and locks are matched to responses in order; a lock
  // answered without a mismatch is held from the cycle its response is taken.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        pending[c].delete();
        held[c].delete();
        outstanding[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CLIENT_COUNT; c++) begin

        // Responses
        if (m_rsp_valid[c] && m_rsp_ready[c]) begin
          a_response_expected :
          assert (pending[c].size() != 0)
          else $error("%m: client %0d got a response it did not ask for", c);
          if (pending[c].size() != 0) begin
            pending_t entry;
            entry = pending[c].pop_front();
            if (entry.lock && !m_rsp_mismatch[c]) begin
              held_t hold;
              hold.rec      = entry.rec;
              hold.conn     = entry.conn;
              hold.since    = cycle;
              hold.reported = 0;
              held[c].push_back(hold);
            end
          end
        end

        // Requests
        if (s_req_valid[c] && s_req_ready[c]) begin
          logic [OP_W-1:0] op;
          int found;
          op    = op_of(c);
          found = -1;
          for (int index = 0; index < held[c].size(); index++) begin
            if (held[c][index].rec == rec_of(c) && held[c][index].conn == conn_of(c)) begin
              found = index;
            end
          end
          if (op == `VTR_CTX_OP_SNAPSHOT || op == `VTR_CTX_OP_LOCK) begin
            pending_t entry;
            entry.rec  = rec_of(c);
            entry.conn = conn_of(c);
            entry.lock = (op == `VTR_CTX_OP_LOCK);
            pending[c].push_back(entry);
            a_no_relock :
            assert (!(entry.lock && found >= 0))
            else
              $error(
                  "%m: client %0d locks record %0d of %0d, which it holds", c, entry.rec, entry.conn
              );
          end else if (rec_of(c) != `VTR_CTX_REC_CFG) begin
            a_writeback_held :
            assert (found >= 0)
            else
              $error(
                  "%m: client %0d writes back record %0d of %0d without its lock",
                  c,
                  rec_of(
                      c
                  ),
                  conn_of(
                      c
                  )
              );
            if (found >= 0) begin
              held[c].delete(found);
            end
          end
        end

        // Writeback port
        if (s_write_valid[c] && s_write_ready[c]) begin
          int found;
          found = -1;
          for (int index = 0; index < held[c].size(); index++) begin
            if (held[c][index].rec == s_write_rec[c*REC_W+:REC_W] &&
                held[c][index].conn == s_write_conn[c*CONN_W+:CONN_W]) begin
              found = index;
            end
          end
          a_write_held :
          assert (found >= 0)
          else
            $error(
                "%m: client %0d writes back record %0d of %0d without its lock at the writeback port",
                c,
                s_write_rec[c*REC_W+:REC_W],
                s_write_conn[c*CONN_W+:CONN_W]
            );
          if (found >= 0) begin
            held[c].delete(found);
          end
        end

        // Hold time
        for (int index = 0; index < held[c].size(); index++) begin
          if (!held[c][index].reported && cycle - held[c][index].since >= LOCK_CYCLES) begin
            held[c][index].reported = 1;
            if (expect_lock_timeout) begin
              lock_timeout_count++;
              $display("%m: expected lock hold violation by client %0d", c);
            end else begin
              a_lock_hold :
              assert (0)
              else
                $error(
                    "%m: client %0d held record %0d of %0d past %0d cycles",
                    c,
                    held[c][index].rec,
                    held[c][index].conn,
                    LOCK_CYCLES
                );
            end
          end
        end

        // Response credit
        outstanding[c] <= outstanding[c] + int'(rsp_push[c]) - int'(m_rsp_valid[c] && m_rsp_ready[c]);
        a_fifo_room :
        assert (outstanding[c] <= RESP_DEPTH)
        else $error("%m: client %0d has %0d responses queued", c, outstanding[c]);
      end
    end
  end

  // COVERAGE
  c_park :
  cover property (@(posedge clk) disable iff (rst) l_park);

  c_parked_grant :
  cover property (@(posedge clk) disable iff (rst) grant_parked);

  c_eviction :
  cover property (@(posedge clk) disable iff (rst) l_evict);

  c_allocation :
  cover property (@(posedge clk) disable iff (rst) l_alloc);

  c_undo :
  cover property (@(posedge clk) disable iff (rst) r_undo);

  c_cache_bypass :
  cover property (@(posedge clk) disable iff (rst) r_cache_forward_reg);

  c_config_and_record :
  cover property (@(posedge clk) disable iff (rst) (config_grant != '0) &&
      ((s_req_ready & ~config_grant) != '0));

  c_config_write_gap :
  cover property (@(posedge clk) disable iff (rst) config_write_pending &&
      ((s_req_valid & config_read) != '0));

  c_sram_bypass :
  cover property (@(posedge clk) disable iff (rst) r_sram_forward_reg);

  c_config_and_write :
  cover property (@(posedge clk) disable iff (rst) (config_grant & s_write_ready) != '0);

  c_write_beside_lock :
  cover property (@(posedge clk) disable iff (rst) (s_write_ready & s_req_valid & ~s_req_ready) !=
      '0);

endmodule

// Formal harness for the context store at 4 clients (2 active), 2 connections, 2 lines and 2 response entries.
`include "vtr_defs.vh"

module vtr_ctx_store_formal (
    input logic        clk,
    input logic        rst,
    input logic [ 3:0] s_req_valid,
    input logic [ 7:0] s_req_op,
    input logic [ 7:0] s_req_rec,
    input logic [ 3:0] s_req_conn,
    input logic [ 3:0] s_req_gen,      // generation bit 0 of each request
    input logic [ 7:0] s_req_value,    // writeback data, bits 1:0 of each record
    input logic [ 3:0] m_rsp_ready,
    input logic [ 1:0] watch_rec,      // watched record, held constant
    input logic        watch_conn,
    input logic        probe_pick      // picks the snapshot whose latency is bounded
);

  localparam int CLIENTS = 4;
  localparam int ACTIVE_CLIENTS = 2;  // clients 2 and 3 stay idle to keep the depth reachable
  localparam int CONN_COUNT = 2;
  localparam int CONN_W = 1;
  localparam int LINE_COUNT = 2;
  localparam int RESP_DEPTH = 2;
  localparam int DATA_W = `VTR_CFG_W;
  localparam int VALUE_W = 2;
  localparam int QUEUE_DEPTH = 4;
  localparam int SNAPSHOT_BOUND = 3;  // ready cycles from acceptance with an empty FIFO
  localparam int RECORDS = 2 * CONN_COUNT;  // lockable records, requester then responder
  localparam int RECORD_W = CONN_W + 1;

  localparam logic [1:0] OP_SNAPSHOT = `VTR_CTX_OP_SNAPSHOT;
  localparam logic [1:0] OP_LOCK = `VTR_CTX_OP_LOCK;
  localparam logic [1:0] OP_WRITEBACK = `VTR_CTX_OP_WRITEBACK;
  localparam logic [1:0] OP_RELEASE = `VTR_CTX_OP_RELEASE;
  localparam logic [1:0] REC_CFG = `VTR_CTX_REC_CFG;
  localparam logic [1:0] REC_REQ = `VTR_CTX_REC_REQ;
  localparam logic [1:0] REC_RSP = `VTR_CTX_REC_RSP;

  // DEVICE UNDER TEST
  logic                       init_done;
  logic [        CLIENTS-1:0] s_req_ready;
  logic [ CLIENTS*DATA_W-1:0] s_req_data;
  logic [      CLIENTS*8-1:0] s_req_gen_full;
  logic [        CLIENTS-1:0] m_rsp_valid;
  logic [ CLIENTS*DATA_W-1:0] m_rsp_data;
  logic [        CLIENTS-1:0] m_rsp_mismatch;

  // Records are driven with a free low byte and zero above, which keeps the
  // compared state small without changing the control paths.
  genvar client;
  generate
    for (client = 0; client < CLIENTS; client++) begin : g_data
      assign s_req_data[client*DATA_W+:DATA_W] = {{(DATA_W - VALUE_W) {1'b0}},
                                                  s_req_value[client*VALUE_W+:VALUE_W]};
      assign s_req_gen_full[client*8+:8] = {7'd0, s_req_gen[client]};
    end
  endgenerate

  vtr_ctx_store #(
      .CONN_COUNT  (CONN_COUNT),
      .CLIENT_COUNT(CLIENTS),
      .LINE_COUNT  (LINE_COUNT),
      .RESP_DEPTH  (RESP_DEPTH)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .s_req_valid   (s_req_valid),
      .s_req_ready   (s_req_ready),
      .s_req_op      (s_req_op),
      .s_req_rec     (s_req_rec),
      .s_req_conn    (s_req_conn),
      .s_req_gen     (s_req_gen_full),
      .s_req_data    (s_req_data),
      .s_write_valid ('0),
      .s_write_ready (),
      .s_write_op    ({CLIENTS{OP_WRITEBACK}}),
      .s_write_rec   ({CLIENTS{REC_REQ}}),
      .s_write_conn  ('0),
      .s_write_data  ('0),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_data    (m_rsp_data),
      .m_rsp_mismatch(m_rsp_mismatch)
  );

  // FIELDS
  logic [       1:0] op       [CLIENTS];
  logic [       1:0] rec      [CLIENTS];
  logic [CONN_W-1:0] conn     [CLIENTS];
  logic [RECORD_W-1:0] record [CLIENTS];
  logic              accepted [CLIENTS];
  logic              taken    [CLIENTS];
  logic              watched  [CLIENTS];
  logic [CLIENTS-1:0] accept_config;
  logic [CLIENTS-1:0] accept_record;

  always @* begin
    for (int c = 0; c < CLIENTS; c++) begin
      op[c]       = s_req_op[c*2+:2];
      rec[c]      = s_req_rec[c*2+:2];
      conn[c]     = s_req_conn[c*CONN_W+:CONN_W];
      record[c]   = {rec[c] == REC_RSP, conn[c]};
      accepted[c] = s_req_valid[c] && s_req_ready[c];
      taken[c]    = m_rsp_valid[c] && m_rsp_ready[c];
      watched[c]  = rec[c] == watch_rec && conn[c] == watch_conn;
      accept_config[c] = accepted[c] && op[c] == OP_SNAPSHOT && rec[c] == REC_CFG;
      accept_record[c] = accepted[c] && !accept_config[c];
    end
  end

  // OUTSTANDING RESPONSES
  // One queue per client of the snapshots and locks still to be answered, in
  // acceptance order. A snapshot of the watched record keeps the value it must
  // return.
  logic [              2:0] count      [CLIENTS];
  logic [  QUEUE_DEPTH-1:0] entry_lock [CLIENTS];
  logic [  QUEUE_DEPTH-1:0] entry_watch[CLIENTS];
  logic [QUEUE_DEPTH*RECORD_W-1:0] entry_rec  [CLIENTS];
  logic [ QUEUE_DEPTH*VALUE_W-1:0] entry_value[CLIENTS];

  // Shadow of the watched record, updated when its writeback is accepted
  logic [VALUE_W-1:0] model_value;

  // Lock owners: granted from the first cycle the answer is shown, held from
  // the cycle it is taken, both until the writeback or release is accepted
  logic [RECORDS-1:0] granted;
  logic [        1:0] granted_client[RECORDS];
  logic [RECORDS-1:0] held;
  logic [RECORDS-1:0] pending_lock  [CLIENTS];

  logic               head_lock     [CLIENTS];
  logic [ RECORD_W-1:0] head_record [CLIENTS];
  logic               head_watch    [CLIENTS];
  logic [VALUE_W-1:0] head_value    [CLIENTS];
  logic               head_grant    [CLIENTS];

  always @* begin
    for (int c = 0; c < CLIENTS; c++) begin
      head_lock[c]   = entry_lock[c][0];
      head_record[c] = entry_rec[c][RECORD_W-1:0];
      head_watch[c]  = entry_watch[c][0];
      head_value[c]  = entry_value[c][VALUE_W-1:0];
      head_grant[c]  = m_rsp_valid[c] && head_lock[c] && !m_rsp_mismatch[c];
    end
  end

  logic first_cycle = 1'b1;
  logic [1:0] watch_rec_reg;
  logic [CONN_W-1:0] watch_conn_reg;

  always @(posedge clk) begin
    first_cycle    <= 1'b0;
    watch_rec_reg  <= watch_rec;
    watch_conn_reg <= watch_conn;
  end

  always @(posedge clk) begin
    if (rst) begin
      model_value <= '0;
      granted     <= '0;
      held        <= '0;
      for (int c = 0; c < CLIENTS; c++) begin
        count[c]        <= '0;
        entry_lock[c]   <= '0;
        entry_watch[c]  <= '0;
        entry_rec[c]    <= '0;
        entry_value[c]  <= '0;
        pending_lock[c] <= '0;
      end
      for (int r = 0; r < RECORDS; r++) granted_client[r] <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        logic [2:0] level;
        level = count[c];
        if (taken[c]) begin
          entry_lock[c]  <= entry_lock[c] >> 1;
          entry_watch[c] <= entry_watch[c] >> 1;
          entry_rec[c]   <= entry_rec[c] >> RECORD_W;
          entry_value[c] <= entry_value[c] >> VALUE_W;
          level = level - 3'd1;
          if (head_lock[c]) pending_lock[c][head_record[c]] <= 1'b0;
          if (head_grant[c]) held[head_record[c]] <= 1'b1;
        end
        if (head_grant[c] && !granted[head_record[c]]) begin
          granted[head_record[c]]        <= 1'b1;
          granted_client[head_record[c]] <= c[1:0];
        end
        // The shift above has already moved the queue when a response is taken
        if (accepted[c] && (op[c] == OP_SNAPSHOT || op[c] == OP_LOCK) && level < QUEUE_DEPTH) begin
          entry_lock[c][level]       <= op[c] == OP_LOCK;
          entry_watch[c][level]      <= watched[c];
          entry_rec[c][level*RECORD_W+:RECORD_W] <= record[c];
          entry_value[c][level*VALUE_W+:VALUE_W] <= model_value;
        end
        if (accepted[c] && (op[c] == OP_SNAPSHOT || op[c] == OP_LOCK)) level = level + 3'd1;
        count[c] <= level;
        if (accepted[c] && op[c] == OP_LOCK && rec[c] != REC_CFG)
          pending_lock[c][record[c]] <= 1'b1;
        if (accepted[c] && (op[c] == OP_WRITEBACK || op[c] == OP_RELEASE) && rec[c] != REC_CFG) begin
          granted[record[c]] <= 1'b0;
          held[record[c]]    <= 1'b0;
        end
        if (accepted[c] && op[c] == OP_WRITEBACK && watched[c])
          model_value <= s_req_value[c*VALUE_W+:VALUE_W];
      end
    end
  end

  // ENVIRONMENT
  // One reset at the start. Requests hold until accepted. Clients keep the
  // lock rules of the design note: no lock of a record already held or asked
  // for, and writeback or release only by the holder.
  logic [CLIENTS-1:0] waiting;
  logic [        7:0] op_reg;
  logic [        7:0] rec_reg;
  logic [        7:0] conn_reg;
  logic [        3:0] gen_reg;
  logic [        7:0] value_reg;

  always @(posedge clk) begin
    waiting   <= s_req_valid & ~s_req_ready;
    op_reg    <= s_req_op;
    rec_reg   <= s_req_rec;
    conn_reg  <= s_req_conn;
    gen_reg   <= s_req_gen;
    value_reg <= s_req_value;
  end

  always @* begin
    if (first_cycle) assume (rst);
    else begin
      assume (!rst);
      assume (watch_rec == watch_rec_reg);
      assume (watch_conn == watch_conn_reg);
    end
    assume (watch_rec == REC_REQ || watch_rec == REC_RSP);
`ifdef FORWARD
    // Matching generations and no configuration records leave the lock
    // paths alone, so the forwarding case fits in the depth
    assume (s_req_gen == '0);
    for (int c = 0; c < CLIENTS; c++) if (s_req_valid[c]) assume (rec[c] != REC_CFG);
`endif
    for (int c = 0; c < CLIENTS; c++) begin
      if (c >= ACTIVE_CLIENTS) assume (!s_req_valid[c]);
      if (!first_cycle && !rst && waiting[c]) begin
        assume (s_req_valid[c]);
        assume (s_req_op[c*2+:2] == op_reg[c*2+:2]);
        assume (s_req_rec[c*2+:2] == rec_reg[c*2+:2]);
        assume (s_req_conn[c*CONN_W+:CONN_W] == conn_reg[c*CONN_W+:CONN_W]);
        assume (s_req_gen[c] == gen_reg[c]);
        assume (s_req_value[c*VALUE_W+:VALUE_W] == value_reg[c*VALUE_W+:VALUE_W]);
      end
      if (s_req_valid[c]) begin
        assume (rec[c] != 2'd3);
        if (op[c] == OP_LOCK || op[c] == OP_RELEASE) assume (rec[c] != REC_CFG);
        if (op[c] == OP_LOCK)
          assume (!(held[record[c]] && granted_client[record[c]] == c) && !pending_lock[c][record[c]]);
        if (op[c] == OP_RELEASE || (op[c] == OP_WRITEBACK && rec[c] != REC_CFG))
          assume (held[record[c]] && granted_client[record[c]] == c);
      end
    end
  end

  // SNAPSHOT LATENCY PROBE
  // One snapshot, picked freely, must be answered by the time its client has
  // shown ready for the responses queued ahead of it plus three cycles.
  logic       probe_active;
  logic [1:0] probe_client;
  logic [2:0] probe_position;
  logic [3:0] probe_ready_cycles;
  logic [2:0] probe_ahead;
  logic       probe_start;
  logic [1:0] probe_start_client;

  always @* begin
    probe_start        = 1'b0;
    probe_start_client = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (accepted[c] && op[c] == OP_SNAPSHOT) begin
        probe_start        = probe_pick && !probe_active;
        probe_start_client = c[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      probe_active <= 1'b0;
      probe_client <= '0;
      probe_position <= '0;
      probe_ready_cycles <= '0;
      probe_ahead <= '0;
    end else if (probe_start) begin
      probe_active <= 1'b1;
      probe_client <= probe_start_client;
      probe_position <= count[probe_start_client] - {2'd0, taken[probe_start_client]};
      probe_ahead <= count[probe_start_client] - {2'd0, taken[probe_start_client]};
      probe_ready_cycles <= '0;
    end else if (probe_active) begin
      if (m_rsp_ready[probe_client]) probe_ready_cycles <= probe_ready_cycles + 4'd1;
      if (taken[probe_client]) begin
        if (probe_position == 3'd0) probe_active <= 1'b0;
        else probe_position <= probe_position - 3'd1;
      end
    end
  end

  // PROPERTIES
  logic probe_late;
  assign probe_late = probe_active && m_rsp_ready[probe_client] &&
      !(taken[probe_client] && probe_position == 3'd0) &&
      ({1'b0, probe_ready_cycles} + 5'd1 >= {2'd0, probe_ahead} + SNAPSHOT_BOUND);

  always @(posedge clk) begin
    if (!rst) begin
      if (!init_done) assert (s_req_ready == '0);
      // One record request and one configuration snapshot a cycle at most
      assert ((accept_record & (accept_record - 4'd1)) == 4'd0);
      assert ((accept_config & (accept_config - 4'd1)) == 4'd0);
      assert (!probe_late);
      for (int c = 0; c < CLIENTS; c++) begin
        assert (count[c] <= RESP_DEPTH);
        if (m_rsp_valid[c]) assert (count[c] != 3'd0);

        // Exclusive ownership
        if (head_grant[c]) begin
          assert (!granted[head_record[c]] || granted_client[head_record[c]] == c);
          for (int other = 0; other < CLIENTS; other++) begin
            if (other != c) assert (!(head_grant[other] && head_record[other] == head_record[c]));
          end
        end

        // Forwarded and snapshot values. Only the driven low byte is compared,
        // so the record bits above it drop out of the proof.
        if (head_grant[c] && head_watch[c]) assert (m_rsp_data[c*DATA_W+:VALUE_W] == model_value);
        if (m_rsp_valid[c] && !head_lock[c] && head_watch[c])
          assert (m_rsp_data[c*DATA_W+:VALUE_W] == head_value[c]);
      end
    end
  end

  // REACHABILITY
  // The reach task expects this assertion to fail, which shows that a lock
  // answered with a value written back by an earlier holder lies within the
  // proof's depth.
  logic watched_written;

  always @(posedge clk) begin
    if (rst) watched_written <= 1'b0;
    else if (model_value != '0) watched_written <= 1'b1;
  end

`ifdef REACH
  always @(posedge clk) begin
    if (!rst) begin
      for (int c = 0; c < CLIENTS; c++) assert (!(head_grant[c] && head_watch[c] && watched_written));
    end
  end
`endif

endmodule

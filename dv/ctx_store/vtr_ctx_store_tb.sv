// Unit testbench for the context store, checked against a record model.
`include "vtr_defs.vh"

`ifndef CTX_CONN_COUNT
`define CTX_CONN_COUNT 256
`endif
`ifndef CTX_LINE_COUNT
`define CTX_LINE_COUNT 64
`endif
`ifndef CTX_CLIENT_COUNT
`define CTX_CLIENT_COUNT 5
`endif

module vtr_ctx_store_tb;

  localparam CONN_COUNT = `CTX_CONN_COUNT;
  localparam LINE_COUNT = `CTX_LINE_COUNT;
  localparam CLIENT_COUNT = `CTX_CLIENT_COUNT;
  localparam RESP_DEPTH = 4;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam OP_W = `VTR_CTX_OP_W;
  localparam REC_W = `VTR_CTX_REC_W;
  localparam GEN_W = `VTR_GEN_W;
  localparam DATA_W = `VTR_CFG_W;
  localparam COMMAND_CLIENT = CLIENT_COUNT - 1;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int WAIT_LIMIT = 2000;  // cycles one handshake may take

  localparam int OP_SNAPSHOT = `VTR_CTX_OP_SNAPSHOT;
  localparam int OP_LOCK = `VTR_CTX_OP_LOCK;
  localparam int OP_WRITEBACK = `VTR_CTX_OP_WRITEBACK;
  localparam int OP_RELEASE = `VTR_CTX_OP_RELEASE;

  localparam int REC_CFG = `VTR_CTX_REC_CFG;
  localparam int REC_REQ = `VTR_CTX_REC_REQ;
  localparam int REC_RSP = `VTR_CTX_REC_RSP;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================

  logic   clk;
  logic   rst;
  logic   init_done;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [CLIENT_COUNT-1:0] req_valid;
  logic [CLIENT_COUNT-1:0] req_ready;
  logic [OP_W-1:0] req_op[CLIENT_COUNT];
  logic [REC_W-1:0] req_rec[CLIENT_COUNT];
  logic [CONN_W-1:0] req_conn[CLIENT_COUNT];
  logic [GEN_W-1:0] req_gen[CLIENT_COUNT];
  logic [DATA_W-1:0] req_data[CLIENT_COUNT];
  logic [CLIENT_COUNT-1:0] write_valid;
  logic [CLIENT_COUNT-1:0] write_ready;
  logic [OP_W-1:0] write_op[CLIENT_COUNT];
  logic [REC_W-1:0] write_rec[CLIENT_COUNT];
  logic [CONN_W-1:0] write_conn[CLIENT_COUNT];
  logic [DATA_W-1:0] write_data[CLIENT_COUNT];
  logic [CLIENT_COUNT-1:0] rsp_valid;
  logic [CLIENT_COUNT-1:0] rsp_ready;
  logic [CLIENT_COUNT*DATA_W-1:0] rsp_data_flat;
  logic [CLIENT_COUNT-1:0] rsp_mismatch;

  logic [CLIENT_COUNT*OP_W-1:0] req_op_flat;
  logic [CLIENT_COUNT*REC_W-1:0] req_rec_flat;
  logic [CLIENT_COUNT*CONN_W-1:0] req_conn_flat;
  logic [CLIENT_COUNT*GEN_W-1:0] req_gen_flat;
  logic [CLIENT_COUNT*DATA_W-1:0] req_data_flat;
  logic [CLIENT_COUNT*OP_W-1:0] write_op_flat;
  logic [CLIENT_COUNT*REC_W-1:0] write_rec_flat;
  logic [CLIENT_COUNT*CONN_W-1:0] write_conn_flat;
  logic [CLIENT_COUNT*DATA_W-1:0] write_data_flat;

  always_comb begin
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      req_op_flat[c*OP_W+:OP_W]         = req_op[c];
      req_rec_flat[c*REC_W+:REC_W]      = req_rec[c];
      req_conn_flat[c*CONN_W+:CONN_W]   = req_conn[c];
      req_gen_flat[c*GEN_W+:GEN_W]      = req_gen[c];
      req_data_flat[c*DATA_W+:DATA_W]   = req_data[c];
      write_op_flat[c*OP_W+:OP_W]       = write_op[c];
      write_rec_flat[c*REC_W+:REC_W]    = write_rec[c];
      write_conn_flat[c*CONN_W+:CONN_W] = write_conn[c];
      write_data_flat[c*DATA_W+:DATA_W] = write_data[c];
    end
  end

  vtr_ctx_store #(
      .CONN_COUNT  (CONN_COUNT),
      .CLIENT_COUNT(CLIENT_COUNT),
      .LINE_COUNT  (LINE_COUNT),
      .RESP_DEPTH  (RESP_DEPTH)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .s_req_valid   (req_valid),
      .s_req_ready   (req_ready),
      .s_req_op      (req_op_flat),
      .s_req_rec     (req_rec_flat),
      .s_req_conn    (req_conn_flat),
      .s_req_gen     (req_gen_flat),
      .s_req_data    (req_data_flat),
      .s_write_valid (write_valid),
      .s_write_ready (write_ready),
      .s_write_op    (write_op_flat),
      .s_write_rec   (write_rec_flat),
      .s_write_conn  (write_conn_flat),
      .s_write_data  (write_data_flat),
      .m_rsp_valid   (rsp_valid),
      .m_rsp_ready   (rsp_ready),
      .m_rsp_data    (rsp_data_flat),
      .m_rsp_mismatch(rsp_mismatch)
  );

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================

  typedef struct {
    int                op;
    int                rec;
    int                conn;
    logic [GEN_W-1:0]  gen;
    logic [DATA_W-1:0] snapshot;
    bit                gen_ok;
    bit                cfg_changed;
    longint            accepted;
    longint            writes_seen;  // record writebacks accepted before this request
  } expect_t;

  typedef struct {
    int                rec;
    int                conn;
    logic [DATA_W-1:0] data;
    longint            order;
  } write_t;

  logic [DATA_W-1:0] model[3][CONN_COUNT];
  int holder[3][CONN_COUNT];
  expect_t expected[CLIENT_COUNT][$];
  write_t write_log[$];  // record writebacks that a pending lock may still see
  longint write_count;
  int errors;
  int responses;
  int locks_granted;
  int mismatches;
  int held_count;
  int accepted_count;
  int bypass_count;
  int sram_bypass_count;
  int park_count;
  int evict_count;
  int undo_count;
  int overtaken_count;  // refused locks whose record was written back before the answer
  int config_count;  // configuration snapshots accepted
  int config_beside_write;  // snapshots accepted with a write of their record

  int write_beside_lock;  // writeback port accepted while its client's lock waited
  int config_beside_own_write;  // configuration snapshots accepted with their client's writeback
  int longest_hold;  // cycles from a lock answer to its writeback, overlap clients

  // Handshake results, set at the clock edge and read by clients at the falling edge
  bit accepted_flag[CLIENT_COUNT];
  bit write_accepted_flag[CLIENT_COUNT];
  bit use_write_port[CLIENT_COUNT];
  bit lock_done_flag[CLIENT_COUNT];
  bit lock_held_flag[CLIENT_COUNT];
  longint lock_response_cycle[CLIENT_COUNT];
  longint last_response_cycle[CLIENT_COUNT];

  function automatic logic [DATA_W-1:0] record_mask(int rec);
    case (rec)
      REC_REQ: return {{(DATA_W - `VTR_REQ_W) {1'b0}}, {`VTR_REQ_W{1'b1}}};
      REC_RSP: return {{(DATA_W - `VTR_RSP_W) {1'b0}}, {`VTR_RSP_W{1'b1}}};
      default: return {DATA_W{1'b1}};
    endcase
  endfunction

  function automatic logic [GEN_W-1:0] model_gen(int conn);
    return model[REC_CFG][conn][`VTR_CFG_GEN];
  endfunction

  task automatic model_clear();
    for (int rec = 0; rec < 3; rec++) begin
      for (int conn = 0; conn < CONN_COUNT; conn++) begin
        model[rec][conn]  = '0;
        holder[rec][conn] = -1;
      end
    end
    held_count = 0;
    write_log.delete();
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      expected[c].delete();
      lock_done_flag[c] = 0;
      lock_held_flag[c] = 0;
    end
  endtask

  task automatic fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // A lock answered with the mismatch flag holds no lock, so another client
  // can write the record back before the answer is taken. Its answer is then
  // any value the record held between acceptance and that moment.
  function automatic bit written_since(expect_t entry, logic [DATA_W-1:0] data);
    foreach (write_log[index]) begin
      if (write_log[index].order > entry.writes_seen && write_log[index].rec == entry.rec &&
          write_log[index].conn == entry.conn && write_log[index].data === data) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic trim_write_log();
    longint oldest;
    oldest = write_count;
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      foreach (expected[c][index]) begin
        if (expected[c][index].writes_seen < oldest) begin
          oldest = expected[c][index].writes_seen;
        end
      end
    end
    while (write_log.size() != 0 && write_log[0].order <= oldest) begin
      void'(write_log.pop_front());
    end
  endtask

  task automatic check_response(int c);
    expect_t entry;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] want;
    bit mismatch;
    data     = rsp_data_flat[c*DATA_W+:DATA_W];
    mismatch = rsp_mismatch[c];
    responses++;
    last_response_cycle[c] = cycle;
    if (expected[c].size() == 0) begin
      fail($sformatf("client %0d response with nothing pending", c));
      return;
    end
    entry = expected[c].pop_front();

    // A held lock returns the value after the last writeback, which can only
    // come from the previous holder, so the model as it stands now is the
    // answer. A lock refused for its generation holds nothing.
    want  = (entry.op == OP_LOCK) ? model[entry.rec][entry.conn] : entry.snapshot;
    if (entry.op == OP_LOCK && mismatch === 1'b1) begin
      want = (data !== entry.snapshot && written_since(entry, data)) ? data : entry.snapshot;
      if (data !== model[entry.rec][entry.conn]) begin
        overtaken_count++;
      end
    end
    if (data !== want) begin
      fail($sformatf(
           "client %0d %s rec %0d conn %0d data %h, expected %h",
           c,
           entry.op == OP_LOCK ? "lock" : "snapshot",
           entry.rec,
           entry.conn,
           data,
           want
           ));
    end
    if (entry.op == OP_LOCK && entry.cfg_changed) begin
      // The generation changed while this lock was parked, either flag is right.
    end else if (mismatch !== !entry.gen_ok) begin
      fail($sformatf(
           "client %0d rec %0d conn %0d mismatch %0b, expected %0b",
           c,
           entry.rec,
           entry.conn,
           mismatch,
           !entry.gen_ok
           ));
    end
    if (mismatch) begin
      mismatches++;
    end
    if (entry.op == OP_LOCK) begin
      if (!mismatch) begin
        if (holder[entry.rec][entry.conn] != -1) begin
          fail($sformatf(
               "client %0d granted rec %0d conn %0d held by client %0d",
               c,
               entry.rec,
               entry.conn,
               holder[entry.rec][entry.conn]
               ));
        end
        holder[entry.rec][entry.conn] = c;
        locks_granted++;
        held_count++;
      end
      lock_done_flag[c]      = 1;
      lock_held_flag[c]      = !mismatch;
      lock_response_cycle[c] = cycle;
    end
    trim_write_log();
  endtask

  task automatic apply_request(int c);
    expect_t entry;
    int op;
    int rec;
    int conn;
    op   = req_op[c];
    rec  = req_rec[c];
    conn = req_conn[c];
    case (op)
      OP_SNAPSHOT, OP_LOCK: begin
        entry.op          = op;
        entry.rec         = rec;
        entry.conn        = conn;
        entry.gen         = req_gen[c];
        entry.snapshot    = model[rec][conn];
        entry.gen_ok      = (req_gen[c] == model_gen(conn));
        entry.cfg_changed = 0;
        entry.accepted    = cycle;
        entry.writes_seen = write_count;
        expected[c].push_back(entry);
      end
      OP_WRITEBACK: begin
        if (rec == REC_CFG) begin
          model[REC_CFG][conn] = req_data[c];
          for (int other = 0; other < CLIENT_COUNT; other++) begin
            for (int index = 0; index < expected[other].size(); index++) begin
              if (expected[other][index].conn == conn) begin
                expected[other][index].cfg_changed = 1;
              end
            end
          end
        end else begin
          apply_record_write(c, op, rec, conn, req_data[c]);
        end
      end
      default: apply_record_write(c, op, rec, conn, req_data[c]);
    endcase
  endtask

  task automatic apply_record_write(int c, int op, int rec, int conn, logic [DATA_W-1:0] data);
    if (holder[rec][conn] != c) begin
      fail($sformatf("testbench: client %0d writes back rec %0d conn %0d unheld", c, rec, conn));
    end
    holder[rec][conn] = -1;
    held_count--;
    if (op == OP_WRITEBACK) begin
      model[rec][conn] = data & record_mask(rec);
      write_count++;
      write_log.push_back('{rec, conn, model[rec][conn], write_count});
    end
  endtask

  // MONITOR
  // Responses are taken before requests, because a response popped in a cycle
  // never depends on a request accepted in that same cycle.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        accepted_flag[c] <= 0;
        write_accepted_flag[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        if (rsp_valid[c] && rsp_ready[c]) begin
          check_response(c);
        end
      end
      // A configuration snapshot accepted in the cycle of a configuration
      // write returns the record before the write, so snapshots go first.
      for (int pass = 0; pass < 2; pass++) begin
        for (int c = 0; c < CLIENT_COUNT; c++) begin
          if (req_valid[c] && req_ready[c] &&
              ((req_rec[c] == REC_CFG && req_op[c] != OP_WRITEBACK) == (pass == 0))) begin
            apply_request(c);
          end
          if (pass == 1 && write_valid[c] && write_ready[c]) begin
            apply_record_write(c, write_op[c], write_rec[c], write_conn[c], write_data[c]);
          end
        end
      end
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        accepted_flag[c] <= req_valid[c] && req_ready[c];
        write_accepted_flag[c] <= write_valid[c] && write_ready[c];
      end
    end
  end

  // ==========================================================================
  // CLIENT DRIVERS
  // ==========================================================================

  int backpressure_percent;
  bit stop_traffic;
  int conn_pool;  // connections 0 to conn_pool-1 are used
  int snapshot_percent;
  int bad_gen_percent;
  int hold_max;
  bit rotate_conns;
  int rotate_index[CLIENT_COUNT];
  bit command_active;
  bit overlap_start;  // starts the overlap clients
  bit overlap_config;  // overlap clients also take configuration snapshots
  int creates;
  longint reset_count;

  // Response ready
  always @(negedge clk) begin
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      rsp_ready[c] <= ($urandom_range(99) >= backpressure_percent);
    end
  end

  task automatic idle(int c);
    req_valid[c]   = 1'b0;
    req_op[c]      = '0;
    req_rec[c]     = '0;
    req_conn[c]    = '0;
    req_gen[c]     = '0;
    req_data[c]    = '0;
    write_valid[c] = 1'b0;
    write_op[c]    = '0;
    write_rec[c]   = '0;
    write_conn[c]  = '0;
    write_data[c]  = '0;
  endtask

  // Presents one request from the falling edge on and returns once it was
  // accepted, or with ok clear if reset came first.
  task automatic send(int c, int op, int rec, int conn, logic [GEN_W-1:0] gen,
                      logic [DATA_W-1:0] data, output bit ok);
    int waited;
    req_valid[c] = 1'b1;
    req_op[c]    = op[OP_W-1:0];
    req_rec[c]   = rec[REC_W-1:0];
    req_conn[c]  = conn[CONN_W-1:0];
    req_gen[c]   = gen;
    req_data[c]  = data;
    waited       = 0;
    ok           = 0;
    forever begin
      @(negedge clk);
      if (rst) begin
        break;
      end
      if (accepted_flag[c]) begin
        ok = 1;
        break;
      end
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("client %0d request op %0d rec %0d conn %0d not accepted", c, op, rec, conn
             ));
        break;
      end
    end
    req_valid[c] = 1'b0;
  endtask

  // The same on the writeback port
  task automatic send_write(int c, int op, int rec, int conn, logic [DATA_W-1:0] data,
                            output bit ok);
    int waited;
    write_valid[c] = 1'b1;
    write_op[c]    = op[OP_W-1:0];
    write_rec[c]   = rec[REC_W-1:0];
    write_conn[c]  = conn[CONN_W-1:0];
    write_data[c]  = data;
    waited         = 0;
    ok             = 0;
    forever begin
      @(negedge clk);
      if (rst) begin
        break;
      end
      if (write_accepted_flag[c]) begin
        ok = 1;
        break;
      end
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("client %0d writeback port op %0d rec %0d conn %0d not accepted", c, op,
                       rec, conn));
        break;
      end
    end
    write_valid[c] = 1'b0;
  endtask

  // Waits for the answer to this client's lock; returns held and ok.
  task automatic wait_lock(int c, output bit held, output bit ok);
    int waited;
    waited = 0;
    ok     = 0;
    held   = 0;
    while (!lock_done_flag[c]) begin
      @(negedge clk);
      if (rst) begin
        return;
      end
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("client %0d lock never answered", c));
        return;
      end
    end
    lock_done_flag[c] = 0;
    held              = lock_held_flag[c];
    ok                = 1;
  endtask

  task automatic wait_cycles(int c, int count, output bit ok);
    ok = 1;
    repeat (count) begin
      @(negedge clk);
      if (rst) begin
        ok = 0;
        return;
      end
    end
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic int pick_conn(int c);
    if (rotate_conns) begin
      rotate_index[c] = (rotate_index[c] + 1) % conn_pool;
      return rotate_index[c];
    end
    return $urandom_range(conn_pool - 1);
  endfunction

  function automatic logic [GEN_W-1:0] pick_gen(int conn);
    if ($urandom_range(99) < bad_gen_percent) begin
      return model_gen(conn) + GEN_W'($urandom_range(1, 255));
    end
    return model_gen(conn);
  endfunction

  // One locked read-modify-write, with snapshots while the lock is pending.
  task automatic locked_update(int c, int rec, int conn, logic [GEN_W-1:0] gen, int hold,
                               bit release_lock, output bit ok);
    bit held;
    send(c, OP_LOCK, rec, conn, gen, '0, ok);
    if (!ok) return;
    wait_lock(c, held, ok);
    if (!ok || !held) return;
    wait_cycles(c, hold, ok);
    if (!ok) return;
    if (use_write_port[c]) begin
      send_write(c, release_lock ? OP_RELEASE : OP_WRITEBACK, rec, conn, random_data(), ok);
    end else if (release_lock) begin
      send(c, OP_RELEASE, rec, conn, gen, '0, ok);
    end else begin
      send(c, OP_WRITEBACK, rec, conn, gen, random_data(), ok);
    end
  endtask

  task automatic random_client_step(int c);
    bit ok;
    int conn;
    conn = pick_conn(c);
    if ($urandom_range(99) < snapshot_percent) begin
      send(c, OP_SNAPSHOT, $urandom_range(2), conn, pick_gen(conn), random_data(), ok);
    end else begin
      locked_update(c, $urandom_range(1, 2), conn, pick_gen(conn), $urandom_range(hold_max),
                    $urandom_range(9) == 0, ok);
    end
  endtask

  task automatic random_client(int c);
    forever begin
      idle(c);
      @(negedge clk);
      while (rst || !init_done || stop_traffic) begin
        @(negedge clk);
      end
      random_client_step(c);
    end
  endtask

  // Create: a new generation in the configuration, then both records
  // initialized under it.
  task automatic create_connection(int c, int conn, output bit ok);
    logic [DATA_W-1:0] config_data;
    logic [ GEN_W-1:0] gen;
    gen = model_gen(conn) + 1'b1;
    config_data = random_data();
    config_data[`VTR_CFG_GEN] = gen;
    config_data[`VTR_CFG_STATE] = `VTR_CS_READY;
    send(c, OP_WRITEBACK, REC_CFG, conn, '0, config_data, ok);
    if (!ok) return;
    locked_update(c, REC_REQ, conn, gen, 0, 0, ok);
    if (!ok) return;
    locked_update(c, REC_RSP, conn, gen, 0, 0, ok);
    creates++;
  endtask

  task automatic command_client(int c);
    bit ok;
    forever begin
      idle(c);
      @(negedge clk);
      while (rst || !init_done || stop_traffic) begin
        @(negedge clk);
      end
      if (command_active && $urandom_range(9) == 0) begin
        create_connection(c, pick_conn(c), ok);
      end else begin
        random_client_step(c);
      end
    end
  endtask


  // ==========================================================================
  // SCENARIO HELPERS
  // ==========================================================================

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    model_clear();
    rst = 1'b0;
    reset_count++;
  endtask

  // Checks that the sweep takes CONN_COUNT cycles and that nothing is
  // accepted before it ends, with a request waiting from the first cycle.
  task automatic wait_init(bit present_first_cycle);
    int count;
    count = 0;
    if (present_first_cycle) begin
      req_valid[0] = 1'b1;
      req_op[0]    = OP_SNAPSHOT;
      req_rec[0]   = REC_CFG;
      req_conn[0]  = '0;
      req_gen[0]   = '0;
    end
    while (!init_done) begin
      @(negedge clk);
      count++;
      if (req_ready[0] && !init_done) begin
        fail("request accepted during the initialization sweep");
      end
      if (count > CONN_COUNT + 16) begin
        fail("initialization sweep did not end");
        break;
      end
    end
    if (count < CONN_COUNT) begin
      fail($sformatf("initialization sweep took %0d cycles, fewer than %0d", count, CONN_COUNT));
    end
    if (present_first_cycle) begin
      // The waiting snapshot is taken in the first cycle after the sweep.
      @(negedge clk);
      if (!accepted_flag[0]) begin
        fail("request waiting at the end of the sweep was not taken at once");
      end
      req_valid[0] = 1'b0;
    end
  endtask

  task automatic drain();
    int waited;
    bit busy;
    stop_traffic = 1;
    waited = 0;
    do begin
      @(negedge clk);
      busy = (|req_valid) || (|write_valid) || (held_count != 0);
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        busy |= (expected[c].size() != 0);
      end
      waited++;
    end while (busy && waited < 10 * WAIT_LIMIT);
    if (busy) begin
      fail("traffic did not drain");
    end
    repeat (20) @(negedge clk);
  endtask

  // Snapshot of every record, compared with the model.
  task automatic sweep_check();
    bit ok;
    backpressure_percent = 0;
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      for (int rec = 0; rec < 3; rec++) begin
        send(0, OP_SNAPSHOT, rec, conn, model_gen(conn), '0, ok);
      end
    end
    repeat (20) @(negedge clk);
    if (expected[0].size() != 0) begin
      fail("final sweep left responses outstanding");
    end
  endtask

  task automatic start_random(int first_client, int last_client);
    for (int c = first_client; c <= last_client; c++) begin
      automatic int client = c;
      fork
        random_client(client);
      join_none
    end
  endtask

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================

  // Random traffic of every client on a pool of connections, with creates.
  task automatic scenario_random(int pool, int cycles, bit rotate);
    conn_pool      = pool;
    rotate_conns   = rotate;
    command_active = 1;
    start_random(0, CLIENT_COUNT - 2);
    fork
      command_client(COMMAND_CLIENT);
    join_none
    repeat (cycles) @(negedge clk);
    drain();
    sweep_check();
  endtask

  // Random traffic with resets in the middle of it.
  task automatic scenario_reset(int rounds);
    conn_pool      = (CONN_COUNT < 96) ? CONN_COUNT : 96;
    command_active = 1;
    start_random(0, CLIENT_COUNT - 2);
    fork
      command_client(COMMAND_CLIENT);
    join_none
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom_range(200, 900)) @(negedge clk);
      stop_traffic = 1;
      do_reset($urandom_range(1, 4));
      stop_traffic = 0;
      fork
        wait_init(0);
      join_none
      // Client 0 waits in its own loop until init_done. A direct request
      // from the first cycle is shown by the reset test below.
      wait (init_done);
    end
    repeat (500) @(negedge clk);
    drain();
    sweep_check();
  endtask

  // Two locks of one record, a snapshot of the locked record, the receive
  // path's six-cycle loop and the writeback bypass.
  task automatic scenario_forward();
    bit ok;
    bit held;
    logic [DATA_W-1:0] value;
    longint written;
    longint start;
    longint last_accept;
    int worst_period;
    int bypass_before;

    backpressure_percent = 0;

    // Second lock parks and receives the written-back value
    send(0, OP_LOCK, REC_RSP, 3, 0, '0, ok);
    wait_lock(0, held, ok);
    if (!held) fail("first lock not granted");
    fork
      begin
        bit ok1;
        send(1, OP_LOCK, REC_RSP, 3, 0, '0, ok1);
      end
      begin
        bit ok2;
        @(negedge clk);
        send(2, OP_SNAPSHOT, REC_RSP, 3, 0, '0, ok2);
        start = cycle;
        while (expected[2].size() != 0) @(negedge clk);
        if (cycle - start > 3)
          fail($sformatf("snapshot of a locked record took %0d cycles", cycle - start));
      end
    join
    wait_cycles(0, 4, ok);
    value = random_data();
    send(0, OP_WRITEBACK, REC_RSP, 3, 0, value, ok);
    written = cycle;
    wait_lock(1, held, ok);
    if (!held) fail("parked lock not granted");
    $display("parked lock answered %0d cycles after the writeback was accepted",
             lock_response_cycle[1] - written);
    if (lock_response_cycle[1] - written > 6) begin
      fail($sformatf(
           "parked lock answered %0d cycles after the writeback", lock_response_cycle[1] - written
           ));
    end
    send(1, OP_WRITEBACK, REC_RSP, 3, 0, random_data(), ok);

    // Lock sent in the cycle after the writeback, which meets it in the RAM
    bypass_before = bypass_count;
    send(0, OP_LOCK, REC_REQ, 5, 0, '0, ok);
    wait_lock(0, held, ok);
    fork
      send(0, OP_WRITEBACK, REC_REQ, 5, 0, random_data(), ok);
      begin
        bit ok3;
        @(negedge clk);
        send(1, OP_LOCK, REC_REQ, 5, 0, '0, ok3);
      end
    join
    wait_lock(1, held, ok);
    if (!held) fail("bypassed lock not granted");
    send(1, OP_RELEASE, REC_REQ, 5, 0, '0, ok);
    if (bypass_count == bypass_before) fail("the writeback bypass was not exercised");

    // Receive path: lock, update two cycles later, next packet's lock at once
    worst_period = 0;
    last_accept  = -1;
    for (int packet = 0; packet < 40; packet++) begin
      send(0, OP_LOCK, REC_RSP, 7, 0, '0, ok);
      if (last_accept >= 0 && int'(cycle - last_accept) > worst_period) begin
        worst_period = int'(cycle - last_accept);
      end
      last_accept = cycle;
      wait_lock(0, held, ok);
      wait_cycles(0, 1, ok);
      send(0, OP_WRITEBACK, REC_RSP, 7, 0, random_data(), ok);
    end
    $display("receive loop: one locked update of one record every %0d cycles", worst_period);
    if (worst_period > 6) fail($sformatf("receive loop period %0d exceeds 6", worst_period));

    // Two clients alternating on one record, as the receive path and fence do
    fork
      for (int packet = 0; packet < 30; packet++) begin
        bit ok4;
        locked_update(0, REC_RSP, 9, 0, 1, 0, ok4);
      end
      for (int packet = 0; packet < 30; packet++) begin
        bit ok5;
        locked_update(1, REC_RSP, 9, 0, 1, 0, ok5);
      end
    join
    drain();
    sweep_check();
  endtask

  // Generation mismatch on snapshots, on direct locks and on a parked lock
  // whose retry meets a changed generation.
  task automatic scenario_generation();
    bit ok;
    bit held;
    longint start;
    logic [DATA_W-1:0] config_data;
    backpressure_percent = 0;
    create_connection(COMMAND_CLIENT, 11, ok);  // generation 1
    send(0, OP_SNAPSHOT, REC_CFG, 11, 0, '0, ok);
    send(0, OP_SNAPSHOT, REC_REQ, 11, 1, '0, ok);
    send(0, OP_LOCK, REC_REQ, 11, 0, '0, ok);
    wait_lock(0, held, ok);
    if (held) fail("lock with an old generation was granted");
    send(1, OP_LOCK, REC_REQ, 11, 1, '0, ok);
    wait_lock(1, held, ok);
    if (!held) fail("lock after a refused one was not granted");

    // Client 2 parks with generation 1; the configuration moves to 2 before
    // client 1 writes back, so the retried lock is undone.
    send(2, OP_LOCK, REC_REQ, 11, 1, '0, ok);
    config_data = random_data();
    config_data[`VTR_CFG_GEN] = 2;
    send(COMMAND_CLIENT, OP_WRITEBACK, REC_CFG, 11, 0, config_data, ok);
    send(1, OP_WRITEBACK, REC_REQ, 11, 1, random_data(), ok);
    wait_lock(2, held, ok);
    if (held) fail("parked lock with a stale generation was granted");
    send(3, OP_LOCK, REC_REQ, 11, 2, '0, ok);
    wait_lock(3, held, ok);
    if (!held) fail("lock after an undone one was not granted");
    send(3, OP_RELEASE, REC_REQ, 11, 2, '0, ok);

    // A lock refused in stage R while a second lock of the record parks in
    // stage L; nothing else touches the record, so only the undo wakes it.
    fork
      begin
        bit ok6;
        send(0, OP_LOCK, REC_REQ, 13, 1, '0, ok6);
      end
      begin
        bit ok7;
        @(negedge clk);
        send(1, OP_LOCK, REC_REQ, 13, 0, '0, ok7);
      end
    join
    start = cycle;
    wait_lock(0, held, ok);
    if (held) fail("lock with a wrong generation was granted");
    wait_lock(1, held, ok);
    if (!held) fail("lock parked behind an undone lock was not granted");
    if (cycle - start > 8)
      fail($sformatf("lock parked behind an undo took %0d cycles", cycle - start));
    send(1, OP_RELEASE, REC_REQ, 13, 0, '0, ok);

    // Random traffic with many wrong generations
    bad_gen_percent = 30;
    scenario_random(8, 3000, 0);
  endtask

  // A lock held past its limit must be reported by the checker.
  task automatic scenario_lock_timeout();
    bit ok;
    bit held;
    backpressure_percent = 0;
    send(0, OP_LOCK, REC_REQ, 2, 0, '0, ok);
    wait_lock(0, held, ok);
    send(1, OP_LOCK, REC_REQ, 2, 0, '0, ok);
    wait_cycles(0, `VTR_CTX_LOCK_CYCLES + 4, ok);
    send(0, OP_WRITEBACK, REC_REQ, 2, 0, random_data(), ok);
    wait_lock(1, held, ok);
    send(1, OP_RELEASE, REC_REQ, 2, 0, '0, ok);
    repeat (10) @(negedge clk);
    if (dut.u_vtr_ctx_store_chk.lock_timeout_count != 1) begin
      fail($sformatf(
           "checker saw %0d lock hold violations, expected 1",
           dut.u_vtr_ctx_store_chk.lock_timeout_count
           ));
    end
    sweep_check();
  endtask

  // Every client locks and writes back its own record at once; hits only.
  task automatic scenario_throughput();
    longint start;
    int accepted_before;
    int locks_before;
    real requests_per_cycle;
    real locks_per_cycle;
    backpressure_percent = 0;
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      automatic int client = c;
      fork
        forever begin
          bit ok;
          if (stop_traffic) break;
          locked_update(client, REC_RSP, client, 0, 0, 0, ok);
        end
      join_none
    end
    repeat (200) @(negedge clk);
    start           = cycle;
    accepted_before = accepted_count;
    locks_before    = locks_granted;
    repeat (2000) @(negedge clk);
    requests_per_cycle = real'(accepted_count - accepted_before) / real'(cycle - start);
    locks_per_cycle = real'(locks_granted - locks_before) / real'(cycle - start);
    $display("throughput: %0.3f requests and %0.3f locked updates per cycle", requests_per_cycle,
             locks_per_cycle);
    if (requests_per_cycle < 0.95) begin
      fail($sformatf("only %0.3f requests per cycle on hits", requests_per_cycle));
    end
    drain();
    sweep_check();
  endtask

  // Configuration snapshots from two clients on their own pipeline, beside
  // locked updates of two others and configuration writes of four records.
  task automatic scenario_config();
    longint start;
    int accepted_before;
    int config_before;
    real requests_per_cycle;
    real config_per_cycle;
    backpressure_percent = 0;
    for (int c = 0; c < 2; c++) begin
      automatic int client = c;
      fork
        forever begin
          bit ok;
          if (stop_traffic) break;
          locked_update(client, REC_RSP, client, 0, 0, 0, ok);
        end
      join_none
    end
    for (int c = 2; c < COMMAND_CLIENT; c++) begin
      automatic int client = c;
      fork
        forever begin
          bit ok;
          int conn;
          if (stop_traffic) break;
          conn = $urandom_range(3);
          send(client, OP_SNAPSHOT, REC_CFG, conn, pick_gen(conn), '0, ok);
        end
      join_none
    end
    fork
      forever begin
        bit ok;
        logic [DATA_W-1:0] config_data;
        if (stop_traffic) break;
        repeat ($urandom_range(2, 12)) @(negedge clk);
        if (stop_traffic) break;
        config_data = random_data();
        config_data[`VTR_CFG_GEN] = $urandom_range(3);
        send(COMMAND_CLIENT, OP_WRITEBACK, REC_CFG, $urandom_range(3), 0, config_data, ok);
      end
    join_none
    repeat (200) @(negedge clk);
    start           = cycle;
    accepted_before = accepted_count;
    config_before   = config_count;
    repeat (4000) @(negedge clk);
    requests_per_cycle = real'(accepted_count - accepted_before) / real'(cycle - start);
    config_per_cycle = real'(config_count - config_before) / real'(cycle - start);
    $display("config: %0.3f requests per cycle, %0.3f of them configuration snapshots",
             requests_per_cycle, config_per_cycle);
    $display("config: %0d snapshots accepted in the cycle of a write of their record",
             config_beside_write);
    if (config_per_cycle < 0.80) begin
      fail($sformatf("only %0.3f configuration snapshots per cycle", config_per_cycle));
    end
    if (requests_per_cycle - config_per_cycle < 0.60) begin
      fail($sformatf("only %0.3f record requests per cycle beside the snapshots",
                     requests_per_cycle - config_per_cycle));
    end
    if (config_beside_write == 0) begin
      fail("no snapshot met a write of its record in one cycle");
    end
    drain();
    sweep_check();
  endtask

  // Two clients keep two locks in flight. Each offers its next lock at the
  // request port, often behind snapshots that use up its response credits,
  // and writes the last record back at the writeback port while that lock
  // waits. Now and then the next lock is of the record being written back,
  // offered in the same cycle. The other clients write back every few cycles.
  // In the configuration variant half the snapshots are configuration
  // snapshots, which can be accepted in the cycle of their own client's
  // writeback, and the command client also rewrites configurations under
  // their current generation.
  task automatic scenario_overlap(bit with_config);
    backpressure_percent = 30;
    conn_pool            = (CONN_COUNT < 16) ? CONN_COUNT : 16;
    hold_max             = 0;
    snapshot_percent     = 0;
    bad_gen_percent      = 0;
    overlap_config       = with_config;
    overlap_start        = 1;
    for (int c = 2; c < CLIENT_COUNT; c++) begin
      automatic int client = c;
      use_write_port[client] = client % 2;
      fork
        forever begin
          bit ok;
          int conn;
          if (stop_traffic) break;
          conn = $urandom_range(conn_pool - 1);
          if (overlap_config && client == COMMAND_CLIENT && $urandom_range(3) == 0) begin
            logic [DATA_W-1:0] config_data;
            config_data = random_data();
            config_data[`VTR_CFG_GEN] = model_gen(conn);
            send(client, OP_WRITEBACK, REC_CFG, conn, '0, config_data, ok);
          end else begin
            locked_update(client, REC_REQ, conn, 0, 0, 0, ok);
          end
        end
      join_none
    end
    repeat (6000) @(negedge clk);
    $display("overlap: %0d writebacks taken while their client's lock waited, longest hold %0d",
             write_beside_lock, longest_hold);
    if (write_beside_lock == 0) begin
      fail("no writeback was taken beside its own client's waiting lock");
    end
    if (longest_hold >= `VTR_CTX_LOCK_CYCLES) begin
      fail($sformatf("a lock was held %0d cycles", longest_hold));
    end
    if (with_config) begin
      $display("overlap: %0d configuration snapshots taken with their client's writeback",
               config_beside_own_write);
      if (config_beside_own_write == 0) begin
        fail("no configuration snapshot was taken with its own client's writeback");
      end
    end
    drain();
    sweep_check();
  endtask

  // OVERLAP CLIENTS
  // Clients 0 and 1 run a lock stream and a writeback stream each, in a
  // generate scope of their own. Verilator lets concurrent activations of a
  // task that forks share its arguments, so the two streams are processes
  // here rather than branches of a forked task.
  for (genvar g = 0; g < 2; g++) begin : g_overlap
    localparam int C = g;
    bit     write_due;  // the lock stream has handed a writeback over
    int     write_conn;
    int     write_delay;
    longint answered;

    initial begin : writeback_stream
      bit ok;
      write_due = 0;
      wait (overlap_start);
      forever begin
        wait (write_due);
        wait_cycles(C, write_delay, ok);
        if (ok) begin
          send_write(C, OP_WRITEBACK, REC_RSP, write_conn, random_data(), ok);
        end
        if (ok && int'(cycle - answered) > longest_hold) begin
          longest_hold = int'(cycle - answered);
        end
        write_due = 0;
      end
    end

    initial begin : lock_stream
      bit ok;
      bit held;
      int conn;
      int next_conn;
      wait (overlap_start);
      conn = C;
      while (!stop_traffic) begin
        send(C, OP_LOCK, REC_RSP, conn, model_gen(conn), '0, ok);
        if (!ok) continue;
        wait_lock(C, held, ok);
        if (!ok) continue;
        answered = cycle;
        while (held) begin
          bit same;
          int snapshots;
          same        = $urandom_range(7) == 0;
          next_conn   = same ? conn : (conn + 2) % conn_pool;
          snapshots   = same ? 0 : $urandom_range(4);
          write_conn  = conn;
          write_delay = same ? 0 : $urandom_range(3);
          write_due   = 1;

          // Snapshots and the next lock, while the writeback goes
          for (int index = 0; index < snapshots; index++) begin
            int snapshot_conn;
            snapshot_conn = $urandom_range(conn_pool - 1);
            if (overlap_config && $urandom_range(1) == 0) begin
              send(C, OP_SNAPSHOT, REC_CFG, snapshot_conn, model_gen(snapshot_conn), '0, ok);
            end else begin
              send(C, OP_SNAPSHOT, REC_REQ, snapshot_conn, '0, '0, ok);
            end
          end
          send(C, OP_LOCK, REC_RSP, next_conn, model_gen(next_conn), '0, ok);
          wait (!write_due);

          if (rst) begin
            held = 0;
          end else begin
            wait_lock(C, held, ok);
            answered = cycle;
            conn     = next_conn;
            if (!ok) held = 0;
          end
          if (held && stop_traffic) begin
            send_write(C, OP_WRITEBACK, REC_RSP, conn, random_data(), ok);
            held = 0;
          end
        end
      end
      idle(C);
    end
  end

  // ==========================================================================
  // MAIN
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst) begin
      accepted_count    <= accepted_count + $countones(req_valid & req_ready) +
          $countones(write_valid & write_ready);
      write_beside_lock <= write_beside_lock +
          $countones(write_valid & write_ready & req_valid & ~req_ready);
      config_beside_own_write <= config_beside_own_write +
          $countones(write_valid & write_ready & req_valid & req_ready);
      bypass_count      <= bypass_count + int'(dut.r_cache_forward_reg && dut.r_valid_reg);
      sram_bypass_count <= sram_bypass_count + int'(dut.r_sram_forward_reg && dut.r_valid_reg);
      park_count        <= park_count + int'(dut.l_park);
      evict_count       <= evict_count + int'(dut.l_evict);
      undo_count        <= undo_count + int'(dut.r_undo);
      for (int c = 0; c < CLIENT_COUNT; c++) begin
        if (req_valid[c] && req_ready[c] && req_rec[c] == REC_CFG && req_op[c] == OP_SNAPSHOT) begin
          config_count <= config_count + 1;
          for (int other = 0; other < CLIENT_COUNT; other++) begin
            if (req_valid[other] && req_ready[other] && req_rec[other] == REC_CFG &&
                req_op[other] == OP_WRITEBACK && req_conn[other] == req_conn[c]) begin
              config_beside_write <= config_beside_write + 1;
            end
          end
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: no verdict after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  string test_name;
  int seed;

  initial begin
    cycle                = 0;
    errors               = 0;
    responses            = 0;
    locks_granted        = 0;
    mismatches           = 0;
    accepted_count       = 0;
    bypass_count         = 0;
    sram_bypass_count    = 0;
    park_count           = 0;
    evict_count          = 0;
    undo_count           = 0;
    overtaken_count      = 0;
    write_count          = 0;
    config_count         = 0;
    config_beside_write  = 0;
    write_beside_lock    = 0;
    config_beside_own_write = 0;
    longest_hold         = 0;
    overlap_start        = 0;
    overlap_config       = 0;
    creates              = 0;
    reset_count          = 0;
    stop_traffic         = 0;
    conn_pool            = CONN_COUNT;
    snapshot_percent     = 40;
    bad_gen_percent      = 2;
    hold_max             = 8;
    rotate_conns         = 0;
    command_active       = 0;
    backpressure_percent = 20;
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      idle(c);
      rotate_index[c]   = c * 17;
      accepted_flag[c]  = 0;
      lock_done_flag[c] = 0;
      lock_held_flag[c] = 0;
      rsp_ready[c]      = 1'b1;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < CLIENT_COUNT; c++) begin
      use_write_port[c] = $urandom_range(1);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_few";
    $display("context store test %s, seed %0d, %0d connections, %0d lines, %0d clients", test_name,
             seed, CONN_COUNT, LINE_COUNT, CLIENT_COUNT);

    rst = 1'b1;
    model_clear();
    repeat (4) @(negedge clk);
    rst = 1'b0;
    wait_init(1);

    case (test_name)
      "random_few": scenario_random(3, 6000, 0);
      "random_many": scenario_random(CONN_COUNT, 8000, 0);
      "thrash": begin
        snapshot_percent = 20;
        scenario_random(CONN_COUNT, 8000, 1);
      end
      "forward": scenario_forward();
      "generation": scenario_generation();
      "lock_timeout": scenario_lock_timeout();
      "throughput": scenario_throughput();
      "config": scenario_config();
      "overlap": scenario_overlap(0);
      "overlap_config": scenario_overlap(1);
      "reset": begin
        scenario_reset(4);
        // A request presented in the first cycle after reset waits for the sweep
        stop_traffic = 1;
        do_reset(2);
        wait_init(1);
        sweep_check();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("responses %0d, locks %0d, gen mismatches %0d, parks %0d, evictions %0d, undos %0d",
             responses, locks_granted, mismatches, park_count, evict_count, undo_count);
    $display("bypasses: cache %0d, record SRAM %0d; creates %0d, resets %0d", bypass_count,
             sram_bypass_count, creates, reset_count);
    $display("refused locks overtaken by a writeback %0d", overtaken_count);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// HOST_ERRORS counts every SLVERR or DECERR response on the host port.
module vtr_top_host_errors_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAYLOAD_CONN = 100;
  localparam int DESCRIPTOR_CONN = 101;
  localparam int WALK_CONN = 102;
  localparam int PLACEMENT_CONN = 103;
  localparam int CQE_CONN = 104;
  localparam int CQE_CQ = 3;
  localparam int WALK_REGION = 2;
  localparam longint unsigned WALK_VA = 64'h0000_2000_0000_0000;
  localparam int SETTLE = 5000;  // cycles after the error range is removed

  // Error responses seen on each instance's host port
  int read_error_beats[2];
  int read_error_bursts[2];
  int write_errors[2];

  initial begin
    forever begin
      @(posedge env.clk);
      if (env.u_a.axi_rvalid && env.u_a.axi_rready && env.u_a.axi_rresp[1]) begin
        read_error_beats[0]++;
        if (env.u_a.axi_rlast) read_error_bursts[0]++;
      end
      if (env.u_b.axi_rvalid && env.u_b.axi_rready && env.u_b.axi_rresp[1]) begin
        read_error_beats[1]++;
        if (env.u_b.axi_rlast) read_error_bursts[1]++;
      end
      if (env.u_a.axi_bvalid && env.u_a.axi_bready && env.u_a.axi_bresp[1]) write_errors[0]++;
      if (env.u_b.axi_bvalid && env.u_b.axi_bready && env.u_b.axi_bresp[1]) write_errors[1]++;
    end
  end

  // A read burst answered with errors counts once per error beat
  task automatic check_counts(string step);
    longint unsigned value;
    for (int end_index = 0; end_index < 2; end_index++) begin
      int expected;
      expected = write_errors[end_index] + read_error_beats[end_index];
      env.counter(end_index, STAT_HOST_ERRORS, value);
      env.note($sformatf("after the %s error, end %0d: HOST_ERRORS %0d, %0d write and %0d read (%0d beats) error responses",
                         step, end_index, value, write_errors[end_index],
                         read_error_bursts[end_index], read_error_beats[end_index]));
      if (value != longint'(expected))
        env.fail($sformatf("after the %s error, end %0d: HOST_ERRORS %0d, expected %0d", step,
                           end_index, value, expected));
    end
  endtask

  // Error responses on every 64-byte beat of a virtual range of a region
  task automatic error_on(int end_index, bit [31:0] key, longint unsigned va, int length,
                          bit [1:0] resp, bit on_read, bit on_write);
    vtr_region region;
    region = env.model.ends[end_index].region_of(key);
    for (longint unsigned beat = va & ~64'h3F; beat < va + 64'(length); beat += 64) begin
      longint unsigned pa;
      pa = region.translate(beat) & ~64'h3F;
      if (end_index == 0) env.u_a.u_mem.add_error(pa, pa + 64, resp, on_read, on_write);
      else env.u_b.u_mem.add_error(pa, pa + 64, resp, on_read, on_write);
    end
  endtask

  task automatic wait_error(string step, int end_index, int index);
    bit [1:0] state;
    bit [7:0] cause;
    int waited;
    waited = 0;
    do begin
      repeat (500) @(posedge env.clk);
      waited += 500;
      env.query_state(end_index, index, state, cause);
    end while (state == 2'd1 && waited < 100000);
    if (state != 2'd2 || cause != ST_HOST_ERROR)
      env.fail($sformatf("after the %s error, end %0d connection %0d: state %0d cause %0d", step,
                         end_index, index, state, cause));
    env.u_a.u_mem.clear_errors();
    env.u_b.u_mem.clear_errors();
    repeat (SETTLE) @(posedge env.clk);
    env.expect_event(end_index, 1, ST_HOST_ERROR, index);
  endtask

  task automatic pair(int index, int cq);
    conn_cfg_t cfg;
    cfg = env.default_conn(index, index);
    cfg.mtu_code = 0;
    cfg.cq_a = cq;
    env.conn_pair(cfg);
  endtask

  initial if (test_chosen("top_host_errors")) begin
    vtr_msg msg;
    vtr_conn conn;
    vtr_cq cq;
    bit [31:0] walk_key;
    longint unsigned table_pa;

    // The model does not follow the faulted connections
    env.model_frames = 0;
    env.model_cqes = 0;
    env.start();
    env.basic_setup(0, 64'h0010_0000);
    env.region(0, WALK_REGION, 4'hF, 0, 16'h1, WALK_VA, 64'h0001_0000, walk_key);
    env.cq_create(0, CQE_CQ, 6, 0, 1, 0);
    foreach (read_error_beats[end_index]) begin
      read_error_beats[end_index]  = 0;
      read_error_bursts[end_index] = 0;
      write_errors[end_index] = 0;
    end

    // PAYLOAD READ
    pair(PAYLOAD_CONN, 0);
    msg = env.transfer(0, PAYLOAD_CONN, DESC_WRITE, 3000, 1);
    error_on(0, env.data_key[0], msg.lva, 3000, RESP_SLVERR, 1, 0);
    env.ring_both(0, PAYLOAD_CONN);
    wait_error("payload read", 0, PAYLOAD_CONN);
    check_counts("payload read");

    // DESCRIPTOR READ
    pair(DESCRIPTOR_CONN, 0);
    msg = env.transfer(0, DESCRIPTOR_CONN, DESC_WRITE, 500, 1);
    conn = env.conn_at(0, DESCRIPTOR_CONN);
    env.u_a.u_mem.add_error(conn.sq_base + 64'(SDESC_BYTES) * 64'(msg.ring_index),
                            conn.sq_base + 64'(SDESC_BYTES) * 64'(msg.ring_index + 1), RESP_DECERR,
                            1, 0);
    env.ring_both(0, DESCRIPTOR_CONN);
    wait_error("descriptor read", 0, DESCRIPTOR_CONN);
    check_counts("descriptor read");

    // PAGE WALK
    // The region is new, so the source's translation needs a walk of its
    // page table, which answers SLVERR
    pair(WALK_CONN, 0);
    table_pa = env.model.ends[0].regions[WALK_REGION].table_pa;
    env.u_a.u_mem.add_error(table_pa & ~64'h3F, (table_pa + 64'd128 + 64'h3F) & ~64'h3F, RESP_SLVERR,
                            1, 0);
    env.fill(0, walk_key, WALK_VA + 64'h100, 1000, 1, 8'h00);
    void'(env.post(0, WALK_CONN, DESC_WRITE, WALK_VA + 64'h100, walk_key, env.buffer(1, 1000, 0),
                   env.data_key[1], 1000, 1));
    env.ring_sq(0, WALK_CONN);
    wait_error("page walk", 0, WALK_CONN);
    check_counts("page walk");

    // PLACEMENT WRITE AT B
    pair(PLACEMENT_CONN, 0);
    msg = env.transfer(0, PLACEMENT_CONN, DESC_WRITE, 2000, 1);
    error_on(1, env.data_key[1], msg.rva, 2000, RESP_SLVERR, 0, 1);
    env.ring_both(0, PLACEMENT_CONN);
    wait_error("placement write", 1, PLACEMENT_CONN);
    check_counts("placement write");

    // CQE WRITE
    // The CQ enters error and later CQEs for it are discarded, not written
    pair(CQE_CONN, CQE_CQ);
    cq = env.model.ends[0].cqs[CQE_CQ];
    env.u_a.u_mem.add_error(cq.base, cq.base + 64'(CQE_BYTES * cq.size()), RESP_SLVERR, 0, 1);
    void'(env.transfer(0, CQE_CONN, DESC_WRITE, 500, 1));
    env.ring_both(0, CQE_CONN);
    repeat (30000) @(posedge env.clk);
    env.u_a.u_mem.clear_errors();
    env.expect_event(0, 2, 8'd6, CQE_CQ);
    check_counts("CQE write");

    foreach (env.model.ends[end_index]) begin
      int indices[$];
      foreach (env.model.ends[end_index].conns[index]) indices.push_back(index);
      foreach (indices[position]) env.model.remove_conn(end_index, indices[position]);
    end
    env.finish();
  end

endmodule

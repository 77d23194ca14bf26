// Send descriptor reads answered SLVERR or DECERR, on every read or on the first one only.
module vtr_top_desc_read_error_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int FIRST_CONN = 50;
  localparam int FIRST_CQ = 4;
  localparam int TRIALS = 4;
  localparam int WATCH = 20000;  // cycles from the doorbell to the checks
  localparam int QUIET = 10000;  // further cycles in which the ring must not be read

  int reads[4];  // reads that cover each posted descriptor
  bit watching;
  bit fail_once;  // only the first read that covers a descriptor fails
  longint unsigned ring_base;
  int ring_count;

  // Descriptor reads of the ring under test, counted per slot. With
  // fail_once the error range is removed after the first covering read is
  // taken, so every later read returns the descriptors.
  initial begin
    forever begin
      @(posedge env.clk);
      if (watching && env.u_a.axi_arvalid && env.u_a.axi_arready) begin
        longint unsigned first;
        longint unsigned last;
        bit covered;
        first = env.u_a.axi_araddr;
        last = first + 64 * (64'(env.u_a.axi_arlen) + 1);
        covered = 0;
        for (int slot = 0; slot < ring_count; slot++)
        if (first < ring_base + 64 * 64'(slot + 1) && last > ring_base + 64 * 64'(slot)) begin
          reads[slot]++;
          covered = 1;
        end
        if (covered && fail_once) begin
          @(negedge env.clk);
          env.u_a.u_mem.clear_errors();
          fail_once = 0;
        end
      end
    end
  end

  // One send descriptor written straight into the ring, outside the model
  task automatic write_descriptor(vtr_conn conn, int slot, bit [63:0] wr_id, int length);
    bit [511:0] descriptor;
    descriptor = '0;
    descriptor[7:0] = DESC_WRITE;
    descriptor[15:8] = 8'h01;
    descriptor[63:32] = 32'(length);
    descriptor[127:64] = wr_id;
    descriptor[191:128] = env.buffer(0, length, 1);
    descriptor[223:192] = env.data_key[0];
    descriptor[255:224] = env.data_key[1];
    descriptor[319:256] = env.buffer(1, length, 0);
    env.host_write(0, conn.sq_base + 64'(SDESC_BYTES * slot), descriptor, SDESC_BYTES);
  endtask

  task automatic trial(int number, int count, bit [1:0] resp, bit once);
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_cq cq;
    bit [63:0] wr_ids[4];
    int lengths[4];
    int found;
    bit [1:0] state;
    bit [7:0] cause;
    string name;

    cfg = env.default_conn(FIRST_CONN + number, FIRST_CONN + number);
    cfg.mtu_code = 0;
    cfg.cq_a = FIRST_CQ + number;
    env.cq_create(0, FIRST_CQ + number, 6, 0, 1, 0);
    env.conn_pair(cfg);
    conn = env.conn_at(0, FIRST_CONN + number);
    cq = env.model.ends[0].cqs[FIRST_CQ+number];
    name = $sformatf("connection %0d (%0d descriptors, %s, %s)", conn.index, count,
                     resp == RESP_SLVERR ? "SLVERR" : "DECERR", once ? "first read" : "every read");

    for (int slot = 0; slot < count; slot++) begin
      wr_ids[slot]  = env.rng.next64() | 64'h1;
      lengths[slot] = 100 + 200 * slot;
      write_descriptor(conn, slot, wr_ids[slot], lengths[slot]);
    end
    ring_base = conn.sq_base;
    ring_count = count;
    foreach (reads[slot]) reads[slot] = 0;
    env.u_a.u_mem.add_error(conn.sq_base, conn.sq_base + 64'(SDESC_BYTES * count), resp, 1, 0);
    fail_once = once;
    watching = 1;
    env.u_a.u_lite.sq_doorbell(conn.index, count);
    repeat (WATCH) @(posedge env.clk);

    // Every descriptor completes once, in ring order: the first with
    // HOST_ERROR, the rest FLUSHED. A descriptor that was never returned
    // has zero work id, byte count and opcode, and may take HOST_ERROR
    // itself, because its own read failed twice.
    found = 0;
    for (int slot = 0; slot < 64; slot++) begin
      bit [255:0] raw;
      vtr_cqe seen;
      bit zero_fields;
      bit own_fields;
      for (int index = 0; index < CQE_BYTES; index++)
      raw[8*index+:8] = env.host_read8(0, cq.base + 64'(CQE_BYTES * slot + index));
      seen = decode_cqe(raw);
      if (!seen.phase) break;
      found++;
      if (slot >= count) begin
        env.fail($sformatf("%s: CQE beyond the posted descriptors: %s", name, seen.image()));
        continue;
      end
      zero_fields = seen.wr_id == 0 && seen.byte_count == 0 && seen.opcode == 0;
      own_fields = seen.wr_id == wr_ids[slot] && seen.byte_count == lengths[slot] &&
          seen.opcode == DESC_WRITE;
      if (seen.conn != conn.index || seen.ring_index != slot)
        env.fail($sformatf("%s: CQE %0d is %s", name, slot, seen.image()));
      if (slot == 0 && seen.status != ST_HOST_ERROR)
        env.fail($sformatf("%s: first descriptor completed with %s", name, seen.image()));
      if (slot != 0 && once && seen.status != ST_FLUSHED)
        env.fail($sformatf("%s: descriptor %0d completed with %s", name, slot, seen.image()));
      if (slot != 0 && !once && seen.status != ST_FLUSHED && seen.status != ST_HOST_ERROR)
        env.fail($sformatf("%s: descriptor %0d completed with %s", name, slot, seen.image()));
      if (once && !own_fields)
        env.fail($sformatf("%s: CQE %0d does not carry its descriptor: %s", name, slot, seen.image()));
      if (!once && !zero_fields)
        env.fail($sformatf("%s: CQE %0d of a descriptor never returned: %s", name, slot, seen.image()));
    end
    if (found < count)
      env.fail($sformatf("%s: %0d CQEs written for %0d descriptors", name, found, count));

    // A descriptor whose read failed is read again at most once, and no
    // CQE follows those checked above
    repeat (QUIET) @(posedge env.clk);
    watching = 0;
    for (int slot = found; slot < 64; slot++) begin
      bit [255:0] raw;
      vtr_cqe seen;
      for (int index = 0; index < CQE_BYTES; index++)
      raw[8*index+:8] = env.host_read8(0, cq.base + 64'(CQE_BYTES * slot + index));
      seen = decode_cqe(raw);
      if (!seen.phase) break;
      env.fail($sformatf("%s: CQE %0d written after the first %0d cycles: %s", name, slot, WATCH,
                         seen.image()));
    end
    for (int slot = 0; slot < count; slot++)
    if (reads[slot] > 2)
      env.fail($sformatf("%s: descriptor %0d covered by %0d reads in %0d cycles", name, slot,
                         reads[slot], WATCH + QUIET));
    env.note($sformatf("%s: reads per descriptor %0d %0d %0d %0d, %0d CQEs", name, reads[0],
                       reads[1], reads[2], reads[3], found));
    env.u_a.u_mem.clear_errors();

    env.query_state(0, conn.index, state, cause);
    if (state != 2'd2 || cause != ST_HOST_ERROR)
      env.fail($sformatf("%s: state %0d cause %0d after the read error", name, state, cause));
    env.expect_event(0, 1, ST_HOST_ERROR, conn.index);
  endtask

  initial if (test_chosen("top_desc_read_error") || test_chosen("top_desc_read_error_once")) begin
    bit once;
    once = test_chosen("top_desc_read_error_once");

    // CQEs are read from the rings here, so the model is not fed them
    env.model_cqes = 0;
    env.start();
    env.basic_setup(0, 64'h0010_0000);
    for (int number = 0; number < TRIALS; number++)
    trial(number, number + 1, number % 2 == 0 ? RESP_SLVERR : RESP_DECERR, once);
    for (int number = 0; number < TRIALS; number++) begin
      env.model.remove_conn(0, FIRST_CONN + number);
      env.model.remove_conn(1, FIRST_CONN + number);
    end
    env.finish();
  end

endmodule

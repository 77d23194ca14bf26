// Register port: identification, reset values, access types, initialization and doorbells.
module vtr_top_registers_test #(
    parameter int CONN_COUNT = 4096,
    parameter int GAP_RANGES = 8,
    parameter int READ_TAGS  = 128
);
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  typedef struct {
    bit [15:0] addr;
    bit [31:0] reset;
    bit [31:0] mask;   // bits that read back what was written
  } reg_t;

  reg_t regs[$];

  function automatic void add(bit [15:0] addr, bit [31:0] reset, bit [31:0] mask);
    reg_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    entry.mask  = mask;
    regs.push_back(entry);
  endfunction

  // Reset values of every global register, checked at instance 0
  task automatic check_reset_values(bit [31:0] mac_lo);
    bit [31:0] params;
    params = 32'(CONN_COUNT) | 32'(GAP_RANGES) << 16 | 32'(READ_TAGS) << 24;
    env.reg_expect(0, REG_ID, 32'h5654_524E, '1);
    env.reg_expect(0, REG_VERSION, 32'h0001_0000, '1);
    env.reg_expect(0, REG_PARAMS, params, '1);
    env.reg_expect(0, REG_CONTROL, 32'h0, '1);
    env.reg_expect(0, REG_MAC_LO, mac_lo, '1);
    foreach (regs[index]) env.reg_expect(0, regs[index].addr, regs[index].reset, '1);
    env.reg_expect(0, REG_EVENT_STATUS, 32'h0, '1);
    env.reg_expect(0, REG_EVENT_DATA, 32'h0, '1);
    env.reg_expect(0, REG_CMD_STATUS, 32'h0, 32'h8000_0000);
    for (int word = 0; word < 24; word++)
      env.reg_expect(0, REG_CMD_ARG0 + 16'(4 * word), 32'h0, '1);
  endtask

  initial if (test_chosen("top_registers")) begin
    bit [31:0] value;
    bit [1:0] resp;
    bit [7:0] status;
    longint unsigned count;
    cmd_args_t args;
    cmd_results_t results;

    add(REG_MAC_HI, 32'h0, 32'h0000_FFFF);
    add(REG_IP4, 32'h0, '1);
    add(REG_IP6_0, 32'h0, '1);
    add(REG_IP6_0 + 16'd4, 32'h0, '1);
    add(REG_IP6_0 + 16'd8, 32'h0, '1);
    add(REG_IP6_0 + 16'd12, 32'h0, '1);
    add(REG_UDP_PORT, 32'h0000_12B8, 32'h0000_FFFF);
    add(REG_DESC_CREDIT, 32'h0008_0010, 32'h0000_0000);
    add(REG_ACK_COALESCE, 32'd8, 32'h0);
    add(REG_CC_DECREASE, 32'h0000_C000, 32'h0000_FFFF);
    add(REG_CC_INTERVAL, 32'd50, 32'h0000_FFFF);
    add(REG_CC_INCREASE, 32'h0000_F5C3, '1);
    add(REG_CC_SWEEP, 32'd64, 32'h0);
    add(REG_RNR_DELAY, 32'd64, 32'h0);
    add(REG_RETRY_LIMIT, 32'd7, 32'h0000_000F);
    add(REG_EVENT_VECTOR, 32'h0, 32'h8000_003F);

    // An access in the first cycle after reset ends, answered at once
    repeat (8) @(posedge env.clk);
    env.rst_a <= 1'b0;
    env.rst_b <= 1'b0;
    env.u_a.u_lite.read(REG_ID, value, resp);
    if (resp != RESP_OKAY || value != 32'h5654_524E)
      env.fail($sformatf("first read after reset: %h, %0d", value, resp));

    // During the sweep: registers work, commands and doorbells answer SLVERR
    env.reg_read(0, REG_STATUS, value);
    if (value[0]) env.fail("INIT_DONE set right after reset");
    env.reg_write(0, REG_MAC_LO, 32'h1234_5678);
    env.reg_write_expect(0, REG_CMD_OPCODE, {24'h0, CMD_CQ_CREATE}, RESP_SLVERR);
    env.reg_expect(0, REG_CMD_STATUS, {16'h0, CMD_CQ_CREATE, ERR_INITIALIZING}, 32'h8000_FFFF);
    env.reg_write_expect(0, REG_SQ_DOORBELL, 32'h0000_0001, RESP_SLVERR);
    env.reg_write_expect(0, REG_RQ_DOORBELL, 32'h0000_0001, RESP_SLVERR);
    env.reg_write_expect(0, REG_CQ_DOORBELL, 32'h0000_0001, RESP_SLVERR);
    env.wait_init(0);
    env.wait_init(1);

    // Reset values, and the register written during the sweep is kept
    check_reset_values(32'h1234_5678);
    env.reg_expect(0, REG_STATUS, 32'h1, 32'h7);

    // Read and write fields, read-only and unused addresses
    foreach (regs[index]) begin
      if (regs[index].mask == 0) continue;
      value = env.rng.next32();
      env.reg_write(0, regs[index].addr, value);
      env.reg_expect(0, regs[index].addr, value, regs[index].mask);
      env.reg_write(0, regs[index].addr, regs[index].reset);
    end
    env.reg_write(0, REG_ID, 32'h0);
    env.reg_expect(0, REG_ID, 32'h5654_524E, '1);
    env.reg_write(0, REG_PARAMS, 32'h0);
    env.reg_expect(0, REG_VERSION, 32'h0001_0000, '1);
    env.reg_write(0, 16'h0F00, 32'hFFFF_FFFF);
    env.reg_expect(0, 16'h0F00, 32'h0, '1);
    env.reg_expect(0, REG_STATS_CONTROL, 32'h0, '1);
    env.reg_expect(0, REG_CMD_OPCODE, 32'h0, '1);

    // Values outside a field's range are clamped
    env.reg_write(0, REG_ACK_COALESCE, 32'd0);
    env.reg_expect(0, REG_ACK_COALESCE, 32'd1, 32'h7F);
    env.reg_write(0, REG_ACK_COALESCE, 32'd100);
    env.reg_expect(0, REG_ACK_COALESCE, 32'd64, 32'h7F);
    env.reg_write(0, REG_ACK_COALESCE, 32'd8);
    env.reg_write(0, REG_DESC_CREDIT, 32'h007F_007F);
    env.reg_expect(0, REG_DESC_CREDIT, 32'h0040_0040, 32'h007F_007F);
    env.reg_write(0, REG_DESC_CREDIT, 32'h0008_0010);
    env.reg_write(0, REG_CC_SWEEP, 32'd1);
    env.reg_expect(0, REG_CC_SWEEP, 32'd16, 32'hFFFF);
    env.reg_write(0, REG_CC_SWEEP, 32'd64);
    env.reg_write(0, REG_RNR_DELAY, 32'd2);
    env.reg_expect(0, REG_RNR_DELAY, 32'd8, 32'hF_FFFF);
    env.reg_write(0, REG_RNR_DELAY, 32'd64);

    // A partial strobe answers SLVERR and changes nothing
    env.reg_write_strobe(0, REG_IP4, 32'hFFFF_FFFF, 4'b0011, resp);
    if (resp != RESP_SLVERR) env.fail("partial strobe write was not refused");
    env.reg_expect(0, REG_IP4, 32'h0, '1);

    // Doorbells for free connections and missing CQs are counted, not taken
    env.reg_write(0, REG_SQ_DOORBELL, {12'd5, 4'h0, 16'd1});
    env.reg_write(0, REG_RQ_DOORBELL, {12'd6, 4'h0, 16'd1});
    env.reg_write(0, REG_CQ_DOORBELL, {10'd7, 1'b0, 1'b1, 4'h0, 16'd0});
    repeat (200) @(posedge env.clk);
    env.counter(0, STAT_DOORBELL_ERRORS, count);
    if (count != 3) env.fail($sformatf("DOORBELL_ERRORS is %0d after three bad doorbells", count));

    // A doorbell for a created connection is taken without an error
    env.basic_setup(0, 64'h1_0000);
    env.conn_pair(env.default_conn(3, 3));
    env.reg_write(0, REG_SQ_DOORBELL, {12'd3, 4'h0, 16'd0});
    repeat (200) @(posedge env.clk);
    env.counter(0, STAT_DOORBELL_ERRORS, count);
    if (count != 3) env.fail($sformatf("DOORBELL_ERRORS is %0d after a good doorbell", count));

    // A producer index beyond the ring size is ignored and counted
    env.reg_write(0, REG_SQ_DOORBELL, {12'd3, 4'h0, 16'd200});
    repeat (200) @(posedge env.clk);
    env.counter(0, STAT_DOORBELL_ERRORS, count);
    if (count != 4)
      env.fail($sformatf("DOORBELL_ERRORS is %0d after an oversized producer index", count));

    // Clearing the statistics
    env.reg_write(0, REG_STATS_CONTROL, 32'h1);
    env.counter(0, STAT_DOORBELL_ERRORS, count);
    if (count != 0) env.fail("STATS_CONTROL.CLEAR left DOORBELL_ERRORS set");

    // An unknown opcode after the sweep
    args = '{default: 0};
    env.command_expect(0, 8'h7E, args, 1, ERR_BAD_ARGUMENT, results);

    // A second reset brings every register back, with an access in the first
    // cycle after it
    env.reg_write(0, REG_UDP_PORT, 32'h0000_4000);
    env.set_reset(0, 1'b1);
    repeat (5) @(posedge env.clk);
    env.set_reset(0, 1'b0);
    env.u_a.u_lite.read(REG_UDP_PORT, value, resp);
    if (resp != RESP_OKAY || value != 32'h0000_12B8)
      env.fail($sformatf("UDP_PORT read in the first cycle after reset: %h, %0d", value, resp));
    env.model.reset_end(0);
    env.wait_init(0);
    check_reset_values(32'h0);
    env.counter(0, STAT_DOORBELL_ERRORS, count);
    if (count != 0) env.fail("reset left a statistics counter set");
    env.finish();
  end

endmodule

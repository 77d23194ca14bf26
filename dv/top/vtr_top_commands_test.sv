// Every command and every error status; a failing command changes nothing.
module vtr_top_commands_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  longint unsigned sq_base;
  longint unsigned rq_base;

  // Arguments of a valid create of index at instance A
  function automatic cmd_args_t create_args(int index, bit [23:0] number);
    cmd_args_t args;
    args = '{default: 0};
    args[0] = 32'(index) | 32'(2) << 12 | 32'(6) << 16 | 32'(6) << 20;
    args[1] = {8'h0, number};
    args[2] = 32'h00_0ABC;
    args[3] = 32'h5254_000B;
    args[4] = 32'hC000_0256;
    args[5] = 32'h0A00_000B;
    args[9] = 32'h1;
    args[11] = sq_base[31:0];
    args[12] = sq_base[63:32];
    args[13] = rq_base[31:0];
    args[14] = rq_base[63:32];
    args[15] = 32'h00_1000;
    args[16] = 32'h00_2000;
    args[17] = 32'd100;
    args[18] = 32'h2580_0000;
    args[19] = 32'h2580_0000;
    args[20] = 32'd65536;
    return args;
  endfunction

  task automatic create_expect(cmd_args_t args, bit [7:0] expected, string what);
    cmd_results_t results;
    bit [7:0] status;
    env.command(0, CMD_CONN_CREATE, args, 21, status, results);
    if (status != expected)
      env.fail($sformatf("create with %s returned %0d, expected %0d", what, status, expected));
  endtask

  task automatic query_expect(int index, bit [7:0] expected);
    cmd_args_t args;
    cmd_results_t results;
    args = '{default: 0};
    args[0] = 32'(index);
    env.command_expect(0, CMD_CONN_QUERY, args, 1, expected, results);
  endtask

  task automatic simple(bit [7:0] opcode, cmd_args_t args, int count, bit [7:0] expected,
                        string what);
    cmd_results_t results;
    bit [7:0] status;
    env.command(0, opcode, args, count, status, results);
    if (status != expected)
      env.fail($sformatf(
               "command %h with %s returned %0d, expected %0d", opcode, what, status, expected));
  endtask

  initial if (test_chosen("top_commands")) begin
    cmd_args_t args;
    cmd_args_t good;
    cmd_results_t results;
    bit [7:0] generation;
    bit [31:0] value;
    bit [31:0] key;
    longint unsigned table_pa;
    vtr_msg msg;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    sq_base = env.alloc(0, 4096, 4096);
    rq_base = env.alloc(0, 2048, 2048);
    good = create_args(100, 24'h0AB064);

    // CONNECTION CREATE ARGUMENTS
    args = good;
    args[0][13:12] = 2'd3;
    create_expect(args, ERR_BAD_ARGUMENT, "MTU code 3");
    args = good;
    args[0][19:16] = 4'd0;
    create_expect(args, ERR_BAD_ARGUMENT, "send queue size 0");
    args = good;
    args[0][23:20] = 4'd0;
    create_expect(args, ERR_BAD_ARGUMENT, "receive queue size 0");
    args = good;
    args[11] = sq_base[31:0] + 32'd64;
    create_expect(args, ERR_BAD_ARGUMENT, "misaligned send queue");
    args = good;
    args[13] = rq_base[31:0] + 32'd32;
    create_expect(args, ERR_BAD_ARGUMENT, "misaligned receive queue");
    args = good;
    args[17] = 32'd7;
    create_expect(args, ERR_BAD_ARGUMENT, "RTO 7");
    args = good;
    args[17] = 32'd1001002;
    create_expect(args, ERR_BAD_ARGUMENT, "RTO over 1 s");
    args = good;
    args[18] = 32'h0000_F5C2;
    args[19] = 32'h0000_F5C2;
    create_expect(args, ERR_BAD_ARGUMENT, "rates below 10 Mb/s");
    args = good;
    args[18] = 32'h2580_0001;
    create_expect(args, ERR_BAD_ARGUMENT, "peak above 100 Gb/s");
    args = good;
    args[18] = 32'h1000_0000;
    create_expect(args, ERR_BAD_ARGUMENT, "average above the peak");
    args = good;
    args[20] = 32'd0;
    create_expect(args, ERR_BAD_ARGUMENT, "burst 0");
    args = good;
    args[18] = 32'h0000_F5C3;
    args[19] = 32'h0000_F5C3;
    args[20] = 32'd8 * 32'h0000_F5C3;
    create_expect(args, ERR_BAD_ARGUMENT, "burst of 2^27 cycles");
    args = good;
    args[10] = 32'd5;
    create_expect(args, ERR_NOT_FOUND, "send CQ not created");
    args = good;
    args[10] = 32'd5 << 16;
    create_expect(args, ERR_NOT_FOUND, "receive CQ not created");
    query_expect(100, ERR_NOT_FOUND);

    // A burst just under the limit is taken
    args = good;
    args[18] = 32'h0000_F5C3;
    args[19] = 32'h0000_F5C3;
    args[20] = 32'd8 * 32'h0000_F5C3 - 32'd1;
    create_expect(args, ERR_OK, "burst just under 2^27 cycles");
    args = '{default: 0};
    args[0] = 32'd100;
    simple(CMD_CONN_DESTROY, args, 1, ERR_OK, "the connection just made");

    // Create, query, generation
    env.command_expect(0, CMD_CONN_CREATE, good, 21, ERR_OK, results);
    generation = results[0][7:0];
    args = '{default: 0};
    args[0] = 32'd100;
    env.command_expect(0, CMD_CONN_QUERY, args, 1, ERR_OK, results);
    if (results[0][1:0] != 2'd1 || results[0][15:8] != generation || results[0][23:16] != 8'd0)
      env.fail($sformatf("query state word %h after create", results[0]));
    if (results[1][23:0] != 24'h1000 || results[2][23:0] != 24'h1000)
      env.fail("query send PSNs after create");
    if (results[3][23:0] != 24'h2000 || results[4][23:0] != 24'h2000)
      env.fail("query receive PSNs after create");
    if (results[5][3:0] != 0 || results[6][19:0] != 20'd100 || results[7] != 0)
      env.fail("query retry, RTO or indices");

    // Index taken, number known, lowest code wins
    args = create_args(100, 24'h0AB065);
    create_expect(args, ERR_IN_USE, "index taken");
    args = create_args(101, 24'h0AB064);
    create_expect(args, ERR_IN_USE, "number known");
    args = create_args(100, 24'h0AB065);
    args[10] = 32'd5;
    create_expect(args, ERR_IN_USE, "index taken and CQ missing");
    query_expect(101, ERR_NOT_FOUND);

    // A full hash bucket: numbers equal modulo CONN_COUNT / 4
    for (int way = 0; way < 4; way++) begin
      args = create_args(200 + way, 24'h000100 + 24'(way) * 24'h000400);
      create_expect(args, ERR_OK, $sformatf("bucket entry %0d", way));
    end
    args = create_args(204, 24'h001100);
    create_expect(args, ERR_HASH_FULL, "a fifth number in one bucket");
    query_expect(204, ERR_NOT_FOUND);

    // Destroy, and a new generation at the next create
    args = '{default: 0};
    args[0] = 32'd100;
    simple(CMD_CONN_DESTROY, args, 1, ERR_OK, "a created connection");
    query_expect(100, ERR_NOT_FOUND);
    simple(CMD_CONN_DESTROY, args, 1, ERR_NOT_FOUND, "a free connection");
    env.command_expect(0, CMD_CONN_CREATE, good, 21, ERR_OK, results);
    if (results[0][7:0] != generation + 8'd1)
      env.fail("generation did not advance at the second create");

    // MODIFY
    args = good;
    args[0] = 32'd300;
    args[21] = 32'h1;
    simple(CMD_CONN_MODIFY, args, 22, ERR_NOT_FOUND, "a free connection");
    args = good;
    args[21] = 32'h1;
    args[18] = 32'h1000_0000;
    simple(CMD_CONN_MODIFY, args, 22, ERR_BAD_ARGUMENT, "average above the peak");
    args = good;
    args[21] = 32'h7;
    args[0][14] = 1'b1;
    args[17] = 32'd300;
    args[18] = 32'h1000_0000;
    args[19] = 32'h0800_0000;
    simple(CMD_CONN_MODIFY, args, 22, ERR_OK, "rates, mode and RTO");
    args = '{default: 0};
    args[0] = 32'd100;
    env.command_expect(0, CMD_CONN_QUERY, args, 1, ERR_OK, results);
    if (results[6][19:0] != 20'd300)
      env.fail($sformatf("RTO after modify is %0d", results[6][19:0]));
    env.conn_to_error(0, 100);
    env.command_expect(0, CMD_CONN_QUERY, args, 1, ERR_OK, results);
    if (results[0][1:0] != 2'd2 || results[0][23:16] != ST_FLUSHED)
      env.fail($sformatf("query state word %h after move to error", results[0]));
    env.expect_event(0, 1, ST_FLUSHED, 100);
    env.reg_expect(0, REG_EVENT_DATA, 32'h0, '1);

    // REGIONS
    table_pa = env.alloc(0, 64, 64);
    args = '{default: 0};
    args[0] = 32'd9 | 32'hF << 16;
    args[1] = 32'h0000_2409;
    args[2] = 32'h1;
    args[3] = 32'h0001_0000;
    args[5] = 32'h1000;
    args[7] = table_pa[31:0];
    args[8] = table_pa[63:32];
    good = args;
    args[1] = 32'h0000_2408;
    simple(CMD_REGION_REGISTER, args, 9, ERR_BAD_ARGUMENT, "key of another index");
    args = good;
    args[5] = 32'h0;
    simple(CMD_REGION_REGISTER, args, 9, ERR_BAD_ARGUMENT, "length 0");
    args = good;
    args[3] = 32'hFFFF_F000;
    args[4] = 32'hFFFF_FFFF;
    args[5] = 32'h2000;
    simple(CMD_REGION_REGISTER, args, 9, ERR_BAD_ARGUMENT, "base plus length past 2^64");
    args = good;
    args[0][25:24] = 2'd3;
    simple(CMD_REGION_REGISTER, args, 9, ERR_BAD_ARGUMENT, "page code 3");
    args = good;
    args[7] = table_pa[31:0] + 32'd8;
    simple(CMD_REGION_REGISTER, args, 9, ERR_BAD_ARGUMENT, "misaligned page table");
    args = good;
    args[0] = 32'd1 | 32'hF << 16;
    args[1] = 32'h0000_2401;
    simple(CMD_REGION_REGISTER, args, 9, ERR_REGION_BUSY, "a registered index");
    args = '{default: 0};
    args[0] = 32'd9;
    simple(CMD_REGION_DEREGISTER, args, 1, ERR_NOT_FOUND, "a free region");
    simple(CMD_REGION_REGISTER, good, 9, ERR_OK, "a good region");
    simple(CMD_REGION_DEREGISTER, args, 1, ERR_OK, "a registered region");

    // COMPLETION QUEUES
    table_pa = env.alloc(0, 4096, 4096);
    args = '{default: 0};
    args[0] = 32'd9 | 32'd7 << 16;
    args[1] = table_pa[31:0];
    args[2] = table_pa[63:32];
    args[3] = 32'd1;
    good = args;
    args[0][19:16] = 4'd0;
    simple(CMD_CQ_CREATE, args, 4, ERR_BAD_ARGUMENT, "size 0");
    args = good;
    args[1] = table_pa[31:0] + 32'd32;
    simple(CMD_CQ_CREATE, args, 4, ERR_BAD_ARGUMENT, "misaligned ring");
    args = good;
    args[3] = 32'd0;
    simple(CMD_CQ_CREATE, args, 4, ERR_BAD_ARGUMENT, "moderation count 0");
    args = good;
    args[0][9:0] = 10'd0;
    simple(CMD_CQ_CREATE, args, 4, ERR_IN_USE, "an existing CQ");
    args = '{default: 0};
    args[0] = 32'd0;
    simple(CMD_CQ_DESTROY, args, 1, ERR_IN_USE, "a CQ that connections name");
    args[0] = 32'd9;
    simple(CMD_CQ_DESTROY, args, 1, ERR_NOT_FOUND, "a missing CQ");
    simple(CMD_CQ_CREATE, good, 4, ERR_OK, "a good CQ");
    simple(CMD_CQ_DESTROY, args, 1, ERR_OK, "an unused CQ");

    // VECTORS AND OPCODES
    args = '{default: 0};
    args[0] = 32'd3;
    args[1] = table_pa[31:0] + 32'd2;
    args[2] = table_pa[63:32];
    simple(CMD_VECTOR_SET, args, 4, ERR_BAD_ARGUMENT, "misaligned address");
    args[1] = table_pa[31:0] + 32'd4;
    simple(CMD_VECTOR_SET, args, 4, ERR_OK, "a good vector");
    simple(8'h77, args, 1, ERR_BAD_ARGUMENT, "an unknown opcode");

    // A command while another runs: a destroy waits for reads held by a slow host
    env.conn_pair(env.default_conn(50, 50));
    env.host_latency(20000, 0);
    msg = env.transfer(0, 50, DESC_READ, 16384, 1);
    env.ring_both(0, 50);
    repeat (2000) @(posedge env.clk);
    fork
      env.conn_destroy(0, 50);
      begin
        bit [31:0] status;
        longint deadline;
        deadline = env.cycle + 20000;
        do env.reg_read(0, REG_STATUS, status); while (!status[1] && env.cycle < deadline);
        if (!status[1]) env.fail("CMD_BUSY never showed while the destroy waited for its reads");
        else begin
          env.reg_write_expect(0, REG_CMD_ARG0, 32'd50, RESP_SLVERR);
          env.reg_write_expect(0, REG_CMD_OPCODE, {24'h0, CMD_CONN_DESTROY}, RESP_SLVERR);
        end
      end
    join
    env.model.forget_bytes(0, msg.lkey, msg.lva, msg.length);
    env.host_latency(333, 0);

    // Traffic still runs after all the refused commands
    env.conn_pair(env.default_conn(60, 60));
    for (int step = 0; step < 6; step++)
    void'(env.transfer(step % 2, 60, 8'(1 + step % 3), 3000 + 100 * step, 1));
    env.ring_both(0, 60);
    env.ring_both(1, 60);
    env.wait_quiet(300000);
    env.end_checks();
    env.finish();
  end

endmodule

// RAM wrapper testbench: flop and macro builds, small to large tiled sizes.
module vtr_ram_tb;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LANES = 10;

  logic        clk;
  logic        start;
  int unsigned seed;
  int          errors    [LANES];
  int          reads     [LANES];
  int          collisions[LANES];
  logic        done      [LANES];
  int          cycle;

  // ONE-PORT LANES
  vtr_ram_1p_tb_lane #(
      .DEPTH(4096),
      .WIDTH(100),
      .LANE (0)
  ) u_1p_big (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .errors(errors[0]),
      .reads (reads[0]),
      .done  (done[0])
  );

  vtr_ram_1p_tb_lane #(
      .DEPTH(64),
      .WIDTH(80),
      .LANE (1)
  ) u_1p_wide (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .errors(errors[1]),
      .reads (reads[1]),
      .done  (done[1])
  );

  vtr_ram_1p_tb_lane #(
      .DEPTH(100),
      .WIDTH(50),
      .LANE (2)
  ) u_1p_odd (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .errors(errors[2]),
      .reads (reads[2]),
      .done  (done[2])
  );

  vtr_ram_1p_tb_lane #(
      .DEPTH(32),
      .WIDTH(16),
      .LANE (3)
  ) u_1p_small (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .errors(errors[3]),
      .reads (reads[3]),
      .done  (done[3])
  );

  // 1R1W LANES
  vtr_ram_1r1w_tb_lane #(
      .DEPTH(768),
      .WIDTH(512),
      .LANE (4)
  ) u_1r1w_big (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .errors    (errors[4]),
      .reads     (reads[4]),
      .collisions(collisions[4]),
      .done      (done[4])
  );

  vtr_ram_1r1w_tb_lane #(
      .DEPTH(64),
      .WIDTH(80),
      .LANE (5)
  ) u_1r1w_wide (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .errors    (errors[5]),
      .reads     (reads[5]),
      .collisions(collisions[5]),
      .done      (done[5])
  );

  vtr_ram_1r1w_tb_lane #(
      .DEPTH(100),
      .WIDTH(70),
      .LANE (6)
  ) u_1r1w_odd (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .errors    (errors[6]),
      .reads     (reads[6]),
      .collisions(collisions[6]),
      .done      (done[6])
  );

  vtr_ram_1r1w_tb_lane #(
      .DEPTH(16),
      .WIDTH(8),
      .LANE (7)
  ) u_1r1w_small (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .errors    (errors[7]),
      .reads     (reads[7]),
      .collisions(collisions[7]),
      .done      (done[7])
  );

  // NAMED MACROS
  // Each names a macro other than the one the footprint rule picks.
  vtr_ram_1p_tb_lane #(
      .DEPTH(512),
      .WIDTH(32),
      .LANE (8),
      .MACRO("fakeram7_128x64")
  ) u_1p_named (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .errors(errors[8]),
      .reads (reads[8]),
      .done  (done[8])
  );

  vtr_ram_1r1w_tb_lane #(
      .DEPTH(256),
      .WIDTH(64),
      .LANE (9),
      .MACRO("fakeram7_256x32")
  ) u_1r1w_named (
      .clk       (clk),
      .start     (start),
      .seed      (seed),
      .errors    (errors[9]),
      .reads     (reads[9]),
      .collisions(collisions[9]),
      .done      (done[9])
  );

  // BANK USE
  // In the macro build a 1R1W array is two one-port banks. Both banks must
  // serve reads, and writes must land in both, or the live-value table was
  // never exercised.
  int bank_reads [2];
  int bank_writes[2];

`ifdef VTR_MACROS
  initial begin
    bank_reads  = '{0, 0};
    bank_writes = '{0, 0};
  end

  always @(posedge clk) begin
    if (u_1r1w_big.u_dut.re) begin
      bank_reads[u_1r1w_big.u_dut.g_banked.read_bank]++;
    end
    if (u_1r1w_big.u_dut.we) begin
      bank_writes[u_1r1w_big.u_dut.g_banked.write_bank]++;
    end
  end

  task automatic check_bank_use(inout int failures);
    for (int b = 0; b < 2; b++) begin
      $display("1r1w 768x512 bank %0d: %0d reads, %0d writes", b, bank_reads[b], bank_writes[b]);
      if (bank_reads[b] < 100 || bank_writes[b] < 100) begin
        $display("FAIL: bank %0d of 1r1w 768x512 was barely used", b);
        failures++;
      end
    end
  endtask
`else
  task automatic check_bank_use(inout int failures);
  endtask
`endif

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // MAPPING
  // The expected macro and tiling of each size, worked out by hand from the
  // footprint and channel costs (macro index, rows, columns). A 1R1W array is checked
  // through its first bank, since both banks are built alike.
  task automatic check_mapping(input string name, input int choice, input int rows,
                               input int columns, input int expected_choice,
                               input int expected_rows, input int expected_columns,
                               inout int failures);
    if (choice != expected_choice || rows != expected_rows || columns != expected_columns) begin
      $display("FAIL: %s maps to macro %0d as %0dx%0d, expected %0d as %0dx%0d", name, choice,
               rows, columns, expected_choice, expected_rows, expected_columns);
      failures++;
    end else begin
      $display("%s: macro %0d, %0d rows, %0d columns", name, choice, rows, columns);
    end
  endtask

  task automatic check_all_mappings(inout int failures);
`ifdef VTR_MACROS
    check_mapping("1p 4096x100", u_1p_big.u_dut.CHOICE, u_1p_big.u_dut.g_macro.TILES_DEEP,
                  u_1p_big.u_dut.g_macro.TILES_WIDE, 8, 2, 3, failures);
    check_mapping("1p 64x80", u_1p_wide.u_dut.CHOICE, u_1p_wide.u_dut.g_macro.TILES_DEEP,
                  u_1p_wide.u_dut.g_macro.TILES_WIDE, 2, 1, 3, failures);
    check_mapping("1p 100x50", u_1p_odd.u_dut.CHOICE, u_1p_odd.u_dut.g_macro.TILES_DEEP,
                  u_1p_odd.u_dut.g_macro.TILES_WIDE, 4, 1, 1, failures);
    check_mapping("1p 32x16", u_1p_small.u_dut.CHOICE, 0, 0, -1, 0, 0, failures);
    check_mapping("1r1w 768x512", u_1r1w_big.u_dut.g_banked.g_bank[0].u_bank.CHOICE,
                  u_1r1w_big.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_DEEP,
                  u_1r1w_big.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_WIDE, 7, 3, 2, failures);
    check_mapping("1r1w 64x80", u_1r1w_wide.u_dut.g_banked.g_bank[0].u_bank.CHOICE,
                  u_1r1w_wide.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_DEEP,
                  u_1r1w_wide.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_WIDE, 2, 1, 3,
                  failures);
    check_mapping("1r1w 100x70", u_1r1w_odd.u_dut.g_banked.g_bank[0].u_bank.CHOICE,
                  u_1r1w_odd.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_DEEP,
                  u_1r1w_odd.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_WIDE, 4, 1, 2, failures);
    check_mapping("1r1w 16x8", u_1r1w_small.u_dut.BANKED ? 0 : -1, 0, 0, -1, 0, 0, failures);
    check_mapping("1p 512x32 named", u_1p_named.u_dut.CHOICE, u_1p_named.u_dut.g_macro.TILES_DEEP,
                  u_1p_named.u_dut.g_macro.TILES_WIDE, 4, 4, 1, failures);
    check_mapping("1r1w 256x64 named", u_1r1w_named.u_dut.g_banked.g_bank[0].u_bank.CHOICE,
                  u_1r1w_named.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_DEEP,
                  u_1r1w_named.u_dut.g_banked.g_bank[0].u_bank.g_macro.TILES_WIDE, 5, 1, 2,
                  failures);
`else
    check_mapping("1p 4096x100", u_1p_big.u_dut.CHOICE, 0, 0, -1, 0, 0, failures);
    check_mapping("1r1w 768x512", u_1r1w_big.u_dut.BANKED ? 0 : -1, 0, 0, -1, 0, 0, failures);
`endif
  endtask

  // SEQUENCE
  initial begin
    int   total_errors;
    logic all_done;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("vtr_ram_tb seed %0d", seed);
    start = 1'b0;
    repeat (4) @(posedge clk);
    start <= 1'b1;

    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        all_done &= done[l];
      end
    end
    repeat (2) @(posedge clk);

    // VERDICT
    total_errors = 0;
    check_all_mappings(total_errors);
    check_bank_use(total_errors);
    for (int l = 0; l < LANES; l++) begin
      total_errors += errors[l];
      $display("lane %0d: %0d reads checked, %0d same-address collisions, %0d errors", l, reads[l],
               collisions[l], errors[l]);
      if (reads[l] < 1000) begin
        $display("FAIL lane %0d: only %0d reads checked", l, reads[l]);
        total_errors++;
      end
      if ((l >= 4 && l < 8 || l == 9) && collisions[l] < 100) begin
        $display("FAIL lane %0d: only %0d collisions", l, collisions[l]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// FIFO testbench: flop and RAM storage under random traffic and resets.
module vtr_fifo_tb;

  localparam int PHASE_CYCLES = 400;
  localparam int PHASE_COUNT = 24;
  localparam int SETTLE_CYCLES = 8;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LANES = 7;

  logic        clk;
  logic        rst;
  int unsigned seed;
  int          phase;
  logic        phase_settled;
  int          errors        [LANES];
  int          transfers     [LANES];
  int          cycle;

  // LANES
  vtr_fifo_tb_lane #(
      .WIDTH      (16),
      .DEPTH      (8),
      .ALMOST_FULL(6),
      .STORAGE    ("AUTO"),
      .LANE       (0)
  ) u_flop (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[0]),
      .transfers    (transfers[0])
  );

  vtr_fifo_tb_lane #(
      .WIDTH      (1),
      .DEPTH      (2),
      .ALMOST_FULL(1),
      .STORAGE    ("FLOP"),
      .LANE       (1)
  ) u_flop_small (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[1]),
      .transfers    (transfers[1])
  );

  vtr_fifo_tb_lane #(
      .WIDTH      (72),
      .DEPTH      (128),
      .ALMOST_FULL(120),
      .STORAGE    ("AUTO"),
      .LANE       (2)
  ) u_ram (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[2]),
      .transfers    (transfers[2])
  );

  vtr_fifo_tb_lane #(
      .WIDTH      (8),
      .DEPTH      (4),
      .ALMOST_FULL(3),
      .STORAGE    ("RAM"),
      .LANE       (3)
  ) u_ram_small (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[3]),
      .transfers    (transfers[3])
  );

  vtr_fifo_tb_lane #(
      .WIDTH      (512),
      .DEPTH      (16),
      .ALMOST_FULL(12),
      .STORAGE    ("AUTO"),
      .LANE       (4)
  ) u_ram_wide (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[4]),
      .transfers    (transfers[4])
  );

  vtr_fifo_tb_lane #(
      .WIDTH      (8),
      .DEPTH      (4),
      .ALMOST_FULL(3),
      .STORAGE    ("RAM"),
      .BYPASS     (1),
      .LANE       (5)
  ) u_bypass_small (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[5]),
      .transfers    (transfers[5])
  );

  vtr_fifo_tb_lane #(
      .WIDTH      (1024),
      .DEPTH      (8),
      .ALMOST_FULL(7),
      .STORAGE    ("RAM"),
      .BYPASS     (1),
      .LANE       (6)
  ) u_bypass_wide (
      .clk          (clk),
      .rst          (rst),
      .seed         (seed),
      .phase        (phase),
      .phase_settled(phase_settled),
      .errors       (errors[6]),
      .transfers    (transfers[6])
  );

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

  // SEQUENCE
  // Phases rotate through random, full-rate, fill and drain traffic. Every
  // sixth phase starts with a reset in mid-traffic, and traffic resumes in
  // the first cycle after it.
  initial begin
    int total_errors;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("vtr_fifo_tb seed %0d", seed);
    rst           = 1'b1;
    phase         = 0;
    phase_settled = 1'b0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    for (int p = 0; p < PHASE_COUNT; p++) begin
      phase         <= p % 4;
      phase_settled <= 1'b0;
      if (p % 6 == 5) begin
        repeat ((seed + p) % 37) @(posedge clk);
        rst <= 1'b1;
        repeat (2) @(posedge clk);
        rst <= 1'b0;
      end
      repeat (SETTLE_CYCLES) @(posedge clk);
      phase_settled <= 1'b1;
      repeat (PHASE_CYCLES - SETTLE_CYCLES) @(posedge clk);
    end
    phase_settled <= 1'b0;
    @(posedge clk);

    // VERDICT
    total_errors = 0;
    for (int l = 0; l < LANES; l++) begin
      total_errors += errors[l];
      $display("lane %0d: %0d transfers, %0d errors", l, transfers[l], errors[l]);
      if (transfers[l] < PHASE_COUNT * PHASE_CYCLES / 4) begin
        $display("FAIL lane %0d: only %0d transfers", l, transfers[l]);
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

// Skid buffer testbench: random and full-rate traffic against a queue model.
module vtr_skid_tb;

  localparam int WIDTH = 40;
  localparam int PHASE_CYCLES = 500;
  localparam int PHASE_COUNT = 16;
  localparam int SETTLE_CYCLES = 4;
  localparam int WATCHDOG_CYCLES = 12000;

  // PHASES
  localparam int PHASE_RANDOM = 0;
  localparam int PHASE_STREAM = 1;
  localparam int PHASE_STALLS = 2;
  localparam int PHASE_SPARSE = 3;

  logic                    clk;
  logic                    rst;
  logic                    s_valid;
  logic                    s_ready;
  logic        [WIDTH-1:0] s_data;
  logic                    m_valid;
  logic                    m_ready;
  logic        [WIDTH-1:0] m_data;

  int unsigned             seed;
  logic        [     31:0] rng;
  int                      phase;
  logic                    phase_settled;
  logic                    after_reset;
  logic        [WIDTH-1:0] model         [$];
  int                      errors;
  int                      transfers;
  int                      cycle;

  vtr_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL: %s", what);
    end
  endtask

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

  // DRIVE AND CHECK
  always @(posedge clk) begin
    int valid_percent;
    int ready_percent;

    if (rst) begin
      model.delete();
      s_valid     <= 1'b0;
      m_ready     <= 1'b0;
      after_reset <= 1'b1;
    end else begin
      after_reset <= 1'b0;

      if (!after_reset && s_ready != (model.size() < 2)) begin
        fail($sformatf("s_ready %0d with %0d held", s_ready, model.size()));
      end
      if (phase == PHASE_STREAM && phase_settled && !(m_valid && m_ready && s_valid && s_ready)) begin
        fail("bubble in a full-rate stream");
      end
      if (m_valid && m_ready) begin
        if (model.size() == 0) begin
          fail("output with an empty model");
        end else begin
          if (m_data !== model[0]) begin
            fail($sformatf("output %h, expected %h", m_data, model[0]));
          end
          void'(model.pop_front());
        end
        transfers++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end

      case (phase)
        PHASE_STREAM: begin
          valid_percent = 100;
          ready_percent = 100;
        end
        PHASE_STALLS: begin
          valid_percent = 100;
          ready_percent = 60;
        end
        PHASE_SPARSE: begin
          valid_percent = 20;
          ready_percent = 90;
        end
        default: begin
          valid_percent = 50;
          ready_percent = 50;
        end
      endcase
      rng = xorshift(rng);
      if (!s_valid || s_ready) begin
        s_valid <= (rng % 100) < valid_percent;
        s_data  <= {rng[7:0], rng};
      end
      rng = xorshift(rng);
      m_ready <= (rng % 100) < ready_percent;
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("vtr_skid_tb seed %0d", seed);
    rng           = 32'h2545f491 ^ seed;
    errors        = 0;
    transfers     = 0;
    s_valid       = 1'b0;
    m_ready       = 1'b0;
    s_data        = '0;
    rst           = 1'b1;
    phase         = PHASE_RANDOM;
    phase_settled = 1'b0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    for (int p = 0; p < PHASE_COUNT; p++) begin
      phase         <= p % 4;
      phase_settled <= 1'b0;
      if (p % 5 == 4) begin
        repeat ((seed + p) % 11) @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        rst <= 1'b0;
      end
      repeat (SETTLE_CYCLES) @(posedge clk);
      phase_settled <= 1'b1;
      repeat (PHASE_CYCLES - SETTLE_CYCLES) @(posedge clk);
    end
    phase_settled <= 1'b0;
    @(posedge clk);

    // VERDICT
    $display("%0d transfers, %0d errors", transfers, errors);
    if (transfers < PHASE_COUNT * PHASE_CYCLES / 3) begin
      fail($sformatf("only %0d transfers", transfers));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

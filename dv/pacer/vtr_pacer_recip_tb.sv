// Reciprocal unit against exact division.
`timescale 1ns / 1ps
module vtr_pacer_recip_tb;

  localparam [31:0] RATE_MIN = 32'd62915;
  localparam [31:0] RATE_MAX = 32'h3FFF_FFFF;
  localparam SAMPLES = 20000;
  localparam WATCHDOG_CYCLES = 100000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg s_valid = 1'b0;
  reg [31:0] s_rate = 32'd0;
  wire m_valid;
  wire [32:0] m_mantissa;
  wire [3:0] m_shift;
  wire [31:0] m_tag;

  integer seed_value;
  integer sent;
  integer checked;
  integer errors;
  integer cycles;

  always #1.5 clk = ~clk;

  vtr_pacer_recip #(
      .TAG_W(32)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_valid),
      .s_rate    (s_rate),
      .s_tag     (s_rate),
      .m_valid   (m_valid),
      .m_mantissa(m_mantissa),
      .m_shift   (m_shift),
      .m_tag     (m_tag)
  );

  // REFERENCE
  // The unit returns ceil(2^63 / m) for the rate normalized to m in
  // [2^31, 2^32), and the shift 16 - (leading zeros of the clamped rate).
  function automatic [32:0] expected_mantissa(input [31:0] rate);
    reg [31:0] clamped;
    reg [127:0] norm;
    reg [127:0] quotient;
    integer zeros;
    begin
      clamped = (rate < RATE_MIN) ? RATE_MIN : (rate > RATE_MAX) ? RATE_MAX : rate;
      zeros   = 0;
      while (clamped[31-zeros] == 1'b0) zeros = zeros + 1;
      norm = {96'd0, clamped} << zeros;
      quotient = ((128'd1 << 63) + norm - 128'd1) / norm;
      expected_mantissa = quotient[32:0];
    end
  endfunction

  function automatic [3:0] expected_shift(input [31:0] rate);
    reg [31:0] clamped;
    integer zeros;
    begin
      clamped = (rate < RATE_MIN) ? RATE_MIN : (rate > RATE_MAX) ? RATE_MAX : rate;
      zeros   = 0;
      while (clamped[31-zeros] == 1'b0) zeros = zeros + 1;
      expected_shift = 4'(16 - zeros);
    end
  endfunction

  function automatic [31:0] pick_rate(input integer index);
    reg [31:0] value;
    begin
      case (index % 8)
        0: value = RATE_MIN + index;
        1: value = RATE_MAX - index;
        2: value = 32'd1 << (15 + (index % 16));
        3: value = (32'd1 << (15 + (index % 16))) - 1;
        4: value = $urandom();
        5: value = $urandom() & 32'h00FF_FFFF;
        default: value = RATE_MIN + ($urandom() % (RATE_MAX - RATE_MIN));
      endcase
      pick_rate = value;
    end
  endfunction

  // CHECK
  always @(posedge clk) begin
    if (!rst && m_valid) begin
      checked = checked + 1;
      if (m_mantissa !== expected_mantissa(m_tag) || m_shift !== expected_shift(m_tag)) begin
        errors = errors + 1;
        if (errors < 10) begin
          $display("FAIL rate %h: mantissa %h shift %0d, expected %h shift %0d", m_tag, m_mantissa,
                   m_shift, expected_mantissa(m_tag), expected_shift(m_tag));
        end
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    cycles = 0;
    sent = 0;
    checked = 0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    while (sent < SAMPLES) begin
      @(posedge clk);
      s_valid <= ($urandom() % 4) != 0;
      s_rate  <= pick_rate(sent);
      if (s_valid) sent = sent + 1;
    end
    @(posedge clk);
    s_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (errors == 0 && checked >= SAMPLES) begin
      $display("PASS %0d reciprocals exact", checked);
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors in %0d results", errors, checked);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

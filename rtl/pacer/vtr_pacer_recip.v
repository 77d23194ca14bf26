// Pipelined reciprocal of a pacing rate, rounded up to 33 bits.
module vtr_pacer_recip #(
    parameter TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [     31:0] s_rate,      // bytes per cycle, 8.24
    input  wire [TAG_W-1:0] s_tag,
    output wire             m_valid,
    output wire [     32:0] m_mantissa,  // ceil(2^63 / normalized rate)
    output wire [      3:0] m_shift,     // right shift of the doubled product
    output wire [TAG_W-1:0] m_tag
);

  // Rates are held in [RATE_MIN, RATE_MAX]: 10 Mb/s and about 170 Gb/s at
  // 333 MHz. The upper limit keeps two leading zeros, so the shift below
  // never goes negative.
  localparam [31:0] RATE_MIN = 32'd62915;
  localparam [31:0] RATE_MAX = 32'h3FFF_FFFF;
  localparam LATENCY = 15;

  integer i;

  // VALID AND TAG
  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= s_tag;
    for (i = 1; i < LATENCY; i = i + 1) begin
      tag_reg[i] <= tag_reg[i-1];
    end
  end

  assign m_valid = valid_reg[LATENCY-1];
  assign m_tag   = tag_reg[LATENCY-1];

  // CLAMP
  reg [31:0] rate1_reg;

  always @(posedge clk) begin
    if (s_rate < RATE_MIN) begin
      rate1_reg <= RATE_MIN;
    end else if (s_rate > RATE_MAX) begin
      rate1_reg <= RATE_MAX;
    end else begin
      rate1_reg <= s_rate;
    end
  end

  // NORMALIZE
  reg  [ 4:0] leading_zeros;
  wire [ 4:0] shift_value;
  reg  [31:0] norm2_reg;
  reg  [ 3:0] shift2_reg;

  always @* begin
    leading_zeros = 5'd16;
    for (i = 16; i < 30; i = i + 1) begin
      if (rate1_reg[i]) begin
        leading_zeros = 5'd31 - i[4:0];
      end
    end
  end

  assign shift_value = 5'd16 - leading_zeros;

  always @(posedge clk) begin
    norm2_reg  <= rate1_reg << leading_zeros;
    shift2_reg <= shift_value[3:0];
  end

  // SEED
  wire [10:0] seed;
  reg  [10:0] seed3_reg;
  reg  [31:0] norm3_reg;
  reg  [ 3:0] shift3_reg;

  vtr_pacer_seed u_seed (
      .index(norm2_reg[30:23]),
      .seed (seed)
  );

  always @(posedge clk) begin
    seed3_reg  <= seed;
    norm3_reg  <= norm2_reg;
    shift3_reg <= shift2_reg;
  end

  // FIRST NEWTON STEP
  // y1 = y0 + y0 * (1 - m * y0), on the top 24 bits of m. The error term is
  // below 2^25 in units of 2^-33, so 27 signed bits hold it.
  reg [34:0] product4_reg;
  reg [10:0] seed4_reg;
  reg [31:0] norm4_reg;
  reg [3:0] shift4_reg;
  reg signed [26:0] error5_reg;
  reg [10:0] seed5_reg;
  reg [31:0] norm5_reg;
  reg [3:0] shift5_reg;
  reg signed [38:0] correction6_reg;
  reg [10:0] seed6_reg;
  reg [31:0] norm6_reg;
  reg [3:0] shift6_reg;
  reg [20:0] first7_reg;
  reg [31:0] norm7_reg;
  reg [3:0] shift7_reg;
  wire [35:0] error_full;
  wire [30:0] first_full;

  assign error_full = {1'b1, 35'd0} - {1'b0, product4_reg};
  assign first_full = {seed6_reg, 20'd0} + correction6_reg[30:0];

  always @(posedge clk) begin
    product4_reg    <= norm3_reg[31:8] * seed3_reg;
    seed4_reg       <= seed3_reg;
    norm4_reg       <= norm3_reg;
    shift4_reg      <= shift3_reg;

    error5_reg      <= error_full[26:0];
    seed5_reg       <= seed4_reg;
    norm5_reg       <= norm4_reg;
    shift5_reg      <= shift4_reg;

    correction6_reg <= ($signed({1'b0, seed5_reg}) * error5_reg) >>> 13;
    seed6_reg       <= seed5_reg;
    norm6_reg       <= norm5_reg;
    shift6_reg      <= shift5_reg;

    first7_reg      <= first_full[30:10];
    norm7_reg       <= norm6_reg;
    shift7_reg      <= shift6_reg;
  end

  // SECOND NEWTON STEP
  // The same step on the full 32-bit m. The error is below 2^34 in units of
  // 2^-51, and only its bits from 2^-34 down are kept.
  reg [36:0] high8_reg;
  reg [36:0] low8_reg;
  reg [20:0] first8_reg;
  reg [31:0] norm8_reg;
  reg [3:0] shift8_reg;
  reg [52:0] product9_reg;
  reg [20:0] first9_reg;
  reg [31:0] norm9_reg;
  reg [3:0] shift9_reg;
  reg signed [17:0] error10_reg;
  reg [20:0] first10_reg;
  reg [31:0] norm10_reg;
  reg [3:0] shift10_reg;
  reg signed [38:0] correction11_reg;
  reg [20:0] first11_reg;
  reg [31:0] norm11_reg;
  reg [3:0] shift11_reg;
  reg [32:0] second12_reg;
  reg [31:0] norm12_reg;
  reg [3:0] shift12_reg;
  wire [53:0] error_wide;
  wire [33:0] second_full;

  assign error_wide = {3'b001, 51'd0} - {1'b0, product9_reg};
  assign second_full = {1'b0, first11_reg, 12'd0} + {{17{correction11_reg[38]}}, correction11_reg[38:22]};

  always @(posedge clk) begin
    high8_reg        <= norm7_reg[31:16] * first7_reg;
    low8_reg         <= norm7_reg[15:0] * first7_reg;
    first8_reg       <= first7_reg;
    norm8_reg        <= norm7_reg;
    shift8_reg       <= shift7_reg;

    product9_reg     <= {high8_reg, 16'd0} + {16'd0, low8_reg};
    first9_reg       <= first8_reg;
    norm9_reg        <= norm8_reg;
    shift9_reg       <= shift8_reg;

    error10_reg      <= error_wide[34:17];
    first10_reg      <= first9_reg;
    norm10_reg       <= norm9_reg;
    shift10_reg      <= shift9_reg;

    correction11_reg <= $signed({1'b0, first10_reg}) * error10_reg;
    first11_reg      <= first10_reg;
    norm11_reg       <= norm10_reg;
    shift11_reg      <= shift10_reg;

    second12_reg     <= second_full[32:0];
    norm12_reg       <= norm11_reg;
    shift12_reg      <= shift11_reg;
  end

  // ROUND UP
  // The Newton result lies at most a few units below ceil(2^63 / m). The
  // shortfall 2^63 - m * y is small, so it is formed modulo 2^36 from three
  // partial products and the smallest k with m * (y + k) >= 2^63 is taken.
  reg [35:0] low13_reg;
  reg [35:0] cross13_reg;
  reg [32:0] second13_reg;
  reg [31:0] norm13_reg;
  reg [3:0] shift13_reg;
  reg [35:0] short14_reg;
  reg [32:0] second14_reg;
  reg [31:0] norm14_reg;
  reg [3:0] shift14_reg;
  reg [32:0] mantissa15_reg;
  reg [3:0] shift15_reg;
  reg [1:0] step;
  wire [35:0] product_low;
  wire signed [35:0] shortfall;
  wire signed [35:0] single;
  wire signed [35:0] double;

  assign product_low = low13_reg + {cross13_reg[17:0], 18'd0};
  assign shortfall   = short14_reg;
  assign single      = {4'd0, norm14_reg};
  assign double      = {3'd0, norm14_reg, 1'b0};

  always @* begin
    if (shortfall <= 0) begin
      step = 2'd0;
    end else if (shortfall <= single) begin
      step = 2'd1;
    end else if (shortfall <= double) begin
      step = 2'd2;
    end else begin
      step = 2'd3;
    end
  end

  always @(posedge clk) begin
    low13_reg <= {18'd0, norm12_reg[17:0]} * second12_reg[17:0];
    cross13_reg <= norm12_reg[31:18] * second12_reg[17:0] + norm12_reg[17:0] * second12_reg[32:18];
    second13_reg <= second12_reg;
    norm13_reg <= norm12_reg;
    shift13_reg <= shift12_reg;

    short14_reg <= 36'd0 - product_low;
    second14_reg <= second13_reg;
    norm14_reg <= norm13_reg;
    shift14_reg <= shift13_reg;

    mantissa15_reg <= second14_reg + {31'd0, step};
    shift15_reg <= shift14_reg;
  end

  assign m_mantissa = mantissa15_reg;
  assign m_shift    = shift15_reg;

endmodule

// Ones' complement sum of the 16-bit words of masked 512-bit beats.
module vtr_tx_sum (
    input  wire         clk,
    input  wire         rst,
    input  wire         s_valid,
    input  wire         s_first,  // clear the sum before this beat
    input  wire         s_last,
    input  wire [511:0] s_data,   // byte 0 in bits 7:0, words are big-endian
    input  wire [ 63:0] s_keep,   // bytes taken into the sum
    output wire         m_valid,  // three cycles after the last beat
    output wire [ 31:0] m_sum     // unfolded, fold before use
);

  localparam GROUP_COUNT = 8;
  localparam GROUP_WORDS = 4;

  // STAGE 1: MASK AND GROUP SUMS
  reg     [511:0] kept;
  integer         index;
  always @* begin
    for (index = 0; index < 64; index = index + 1) begin
      kept[index*8+:8] = s_data[index*8+:8] & {8{s_keep[index]}};
    end
  end

  reg     [GROUP_COUNT*18-1:0] group_next;
  integer                      group;
  integer                      word;
  always @* begin
    for (group = 0; group < GROUP_COUNT; group = group + 1) begin
      group_next[group*18+:18] = 18'd0;
      for (word = 0; word < GROUP_WORDS; word = word + 1) begin
        group_next[group*18+:18] = group_next[group*18+:18] + {
          2'b00,
          kept[(group*GROUP_WORDS+word)*16+:8],
          kept[(group*GROUP_WORDS+word)*16+8+:8]
        };
      end
    end
  end

  reg                      valid1_reg;
  reg                      first1_reg;
  reg                      last1_reg;
  reg [GROUP_COUNT*18-1:0] group1_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
    first1_reg <= s_first;
    last1_reg  <= s_last;
    group1_reg <= group_next;
  end

  // STAGE 2: HALF SUMS
  wire [20:0] half_low;
  wire [20:0] half_high;
  assign half_low = {3'b000, group1_reg[0+:18]} + {3'b000, group1_reg[18+:18]} +
      {3'b000, group1_reg[36+:18]} + {3'b000, group1_reg[54+:18]};
  assign half_high = {3'b000, group1_reg[72+:18]} + {3'b000, group1_reg[90+:18]} +
      {3'b000, group1_reg[108+:18]} + {3'b000, group1_reg[126+:18]};

  reg        valid2_reg;
  reg        first2_reg;
  reg        last2_reg;
  reg [20:0] low2_reg;
  reg [20:0] high2_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
    first2_reg <= first1_reg;
    last2_reg  <= last1_reg;
    low2_reg   <= half_low;
    high2_reg  <= half_high;
  end

  // STAGE 3: ACCUMULATE
  reg        done_reg;
  reg [31:0] sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= valid2_reg && last2_reg;
    end
    if (valid2_reg) begin
      sum_reg <= (first2_reg ? 32'd0 : sum_reg) + {11'd0, low2_reg} + {11'd0, high2_reg};
    end
  end

  assign m_valid = done_reg;
  assign m_sum   = sum_reg;

endmodule

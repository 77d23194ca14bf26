// Ones' complement UDP checksum over received beats, with the pseudo-header.
module vtr_rx_csum (
    input  wire         clk,
    input  wire         rst,
    input  wire         s_valid,
    input  wire         s_first,
    input  wire         s_last,
    input  wire [511:0] s_data,     // bytes outside tkeep already cleared
    input  wire         s_ipv6,     // read on a first beat
    input  wire [ 15:0] s_udp_len,  // read on a first beat
    output wire         m_valid,    // five cycles after the last beat
    output wire         m_ok
);

  localparam WORDS = 32;
  localparam GROUPS = 8;
  localparam GROUP_WORDS = WORDS / GROUPS;
  localparam GROUP_W = 18;
  localparam TOTAL_W = 21;
  localparam ACC_W = 32;
  localparam [4:0] START_WORD4 = 5'd13;  // IPv4 source address, byte 26
  localparam [4:0] START_WORD6 = 5'd11;  // IPv6 source address, byte 22
  localparam [15:0] PROTO_UDP = 16'd17;

  // STAGE 1: MASK AND GROUP SUMS
  reg     [               4:0] start_word;
  reg     [      WORDS*16-1:0] words;
  reg     [GROUPS*GROUP_W-1:0] group_sum;
  reg     [       GROUP_W-1:0] pseudo_sum;
  integer                      w;
  integer                      g;

  always @* begin
    start_word = s_first ? (s_ipv6 ? START_WORD6 : START_WORD4) : 5'd0;
    for (w = 0; w < WORDS; w = w + 1) begin
      if (w[4:0] >= start_word) begin
        words[w*16+:16] = {s_data[w*16+:8], s_data[w*16+8+:8]};
      end else begin
        words[w*16+:16] = 16'd0;
      end
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_sum[g*GROUP_W+:GROUP_W] =
          {2'b00, words[(g*GROUP_WORDS+0)*16+:16]} + {2'b00, words[(g*GROUP_WORDS+1)*16+:16]} +
          {2'b00, words[(g*GROUP_WORDS+2)*16+:16]} + {2'b00, words[(g*GROUP_WORDS+3)*16+:16]};
    end
    pseudo_sum = s_first ? ({2'b00, s_udp_len} + {2'b00, PROTO_UDP}) : {GROUP_W{1'b0}};
  end

  reg                      valid1_reg;
  reg                      first1_reg;
  reg                      last1_reg;
  reg [GROUPS*GROUP_W-1:0] group1_reg;
  reg [       GROUP_W-1:0] pseudo1_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
    first1_reg  <= s_first;
    last1_reg   <= s_last;
    group1_reg  <= group_sum;
    pseudo1_reg <= pseudo_sum;
  end

  // STAGE 2: BEAT TOTAL
  reg [TOTAL_W-1:0] beat_total;

  always @* begin
    beat_total = {{(TOTAL_W - GROUP_W) {1'b0}}, pseudo1_reg};
    for (g = 0; g < GROUPS; g = g + 1) begin
      beat_total = beat_total + {{(TOTAL_W - GROUP_W) {1'b0}}, group1_reg[g*GROUP_W+:GROUP_W]};
    end
  end

  reg               valid2_reg;
  reg               first2_reg;
  reg               last2_reg;
  reg [TOTAL_W-1:0] total2_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
    first2_reg <= first1_reg;
    last2_reg  <= last1_reg;
    total2_reg <= beat_total;
  end

  // STAGE 3: ACCUMULATE
  // The carry out of each add re-enters as the next carry in, which keeps
  // the running sum in ones' complement form modulo 2^32 - 1.
  reg  [ACC_W-1:0] acc_reg;
  reg              carry_reg;
  wire [  ACC_W:0] acc_sum;

  assign acc_sum = (first2_reg ? {(ACC_W + 1) {1'b0}} : {1'b0, acc_reg}) +
      {{(ACC_W + 1 - TOTAL_W) {1'b0}}, total2_reg} +
      {{ACC_W{1'b0}}, !first2_reg && carry_reg};

  reg             final_valid_reg;
  reg [ACC_W-1:0] final_sum_reg;
  reg             final_carry_reg;

  always @(posedge clk) begin
    if (rst) begin
      final_valid_reg <= 1'b0;
    end else begin
      final_valid_reg <= valid2_reg && last2_reg;
    end
    if (valid2_reg) begin
      acc_reg   <= acc_sum[ACC_W-1:0];
      carry_reg <= acc_sum[ACC_W];
    end
    final_sum_reg   <= acc_sum[ACC_W-1:0];
    final_carry_reg <= acc_sum[ACC_W];
  end

  // STAGE 4: FOLD TO 17 BITS
  reg        fold_valid_reg;
  reg [16:0] fold_reg;

  always @(posedge clk) begin
    if (rst) begin
      fold_valid_reg <= 1'b0;
    end else begin
      fold_valid_reg <= final_valid_reg;
    end
    fold_reg <= {1'b0, final_sum_reg[31:16]} + {1'b0, final_sum_reg[15:0]} +
        {16'd0, final_carry_reg};
  end

  // STAGE 5: FINAL FOLD AND COMPARE
  // The 17-bit sum folds to all ones only from 0x0FFFF or 0x1FFFE, so the
  // last end-around add is replaced by a compare.
  reg m_valid_reg;
  reg m_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= fold_valid_reg;
    end
    m_ok_reg <= (fold_reg == 17'h0FFFF) || (fold_reg == 17'h1FFFE);
  end

  assign m_valid = m_valid_reg;
  assign m_ok    = m_ok_reg;

endmodule

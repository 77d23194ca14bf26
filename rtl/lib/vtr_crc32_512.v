// CRC-32 (zlib's crc32) over a stream of 512-bit beats, two stages.
module vtr_crc32_512 (
    input  wire         clk,
    input  wire         rst,
    input  wire         s_valid,
    input  wire         s_first,  // restart from the initial value
    input  wire         s_last,
    input  wire [511:0] s_data,   // byte 0 is s_data[7:0] and goes first
    input  wire [  5:0] s_start,  // first covered byte, read on a first beat
    input  wire [  5:0] s_end,    // last covered byte, read on a last beat
    output wire         m_valid,  // two cycles after the last beat
    output wire [ 31:0] m_crc
);

  localparam DATA_WIDTH = 512;
  localparam CRC_WIDTH = 32;
  localparam BYTE_INDEX_WIDTH = 6;
  localparam SELECT_WIDTH = 3;
  localparam SELECT_COUNT = 8;
  localparam [SELECT_COUNT-1:0] SELECT_FIRST = 1;
  localparam [CRC_WIDTH-1:0] POLY = 32'hEDB88320;  // reflected IEEE 802.3
  localparam [CRC_WIDTH-1:0] INIT = 32'hFFFFFFFF;

  // CONSTANT MATRICES
  // The register is kept in zlib's reflected form, and bit i of a beat
  // enters the register i-th. The tables are built at elaboration from the
  // bit-serial update with zero data bits, so coverage skips these functions.
  // verilator coverage_off
  function [CRC_WIDTH-1:0] shift_zero(input [CRC_WIDTH-1:0] state, input integer bits);
    integer k;
    reg [CRC_WIDTH-1:0] value;
    begin
      value = state;
      for (k = 0; k < bits; k = k + 1) begin
        value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
      end
      shift_zero = value;
    end
  endfunction

  // The inverse step. POLY has bit 31 set, so bit 31 after a step shows
  // whether POLY was added.
  function [CRC_WIDTH-1:0] unshift_zero(input [CRC_WIDTH-1:0] state, input integer bits);
    integer k;
    reg [CRC_WIDTH-1:0] value;
    reg added;
    begin
      value = state;
      for (k = 0; k < bits; k = k + 1) begin
        added = value[CRC_WIDTH-1];
        value = added ? (value ^ POLY) : value;
        value = {value[CRC_WIDTH-2:0], added};
      end
      unshift_zero = value;
    end
  endfunction

  // Data bit j of a zero-state beat leaves POLY advanced by 511-j bits.
  function [DATA_WIDTH-1:0] fold_row(input integer row);
    integer j;
    reg [CRC_WIDTH-1:0] column;
    reg [DATA_WIDTH-1:0] mask;
    begin
      column = POLY;
      for (j = DATA_WIDTH - 1; j >= 0; j = j - 1) begin
        mask[j] = |(column & (32'd1 << row));
        column  = shift_zero(column, 1);
      end
      fold_row = mask;
    end
  endfunction

  // Column c of the advance by a number of zero bits sits at [c*32 +: 32].
  // A negative count steps back.
  function [CRC_WIDTH*CRC_WIDTH-1:0] advance_matrix(input integer bits);
    integer c;
    reg [CRC_WIDTH-1:0] unit;
    reg [CRC_WIDTH*CRC_WIDTH-1:0] matrix;
    begin
      for (c = 0; c < CRC_WIDTH; c = c + 1) begin
        unit = {{(CRC_WIDTH - 1) {1'b0}}, 1'b1} << c;
        matrix[c*CRC_WIDTH+:CRC_WIDTH] = (bits < 0) ? unshift_zero(unit, -bits) :
            shift_zero(unit, bits);
      end
      advance_matrix = matrix;
    end
  endfunction

  function [CRC_WIDTH-1:0] matrix_row(input [CRC_WIDTH*CRC_WIDTH-1:0] matrix, input integer row);
    integer c;
    reg [CRC_WIDTH-1:0] mask;
    begin
      for (c = 0; c < CRC_WIDTH; c = c + 1) begin
        mask[c] = matrix[c*CRC_WIDTH+row];
      end
      matrix_row = mask;
    end
  endfunction

  // Entry s is the initial value advanced to the end of a beat that
  // starts at byte s.
  function [64*CRC_WIDTH-1:0] init_table(input [CRC_WIDTH-1:0] initial_value);
    integer start;
    reg [64*CRC_WIDTH-1:0] table_bits;
    begin
      for (start = 0; start < 64; start = start + 1) begin
        table_bits[start*CRC_WIDTH+:CRC_WIDTH] = shift_zero(initial_value, 8 * (64 - start));
      end
      init_table = table_bits;
    end
  endfunction
  // verilator coverage_on

  localparam [64*CRC_WIDTH-1:0] INIT_TABLE = init_table(INIT);

  // STAGE 1: MASK AND FOLD
  // Bytes outside the covered range are cleared and the whole beat is
  // folded as if it were full. A zero register stays zero through leading
  // zero bytes, so the start needs nothing more. The trailing zero bytes
  // are taken back in stage 2, where the result steps back by 63-end bytes.
  wire [BYTE_INDEX_WIDTH-1:0] start_byte;
  wire [BYTE_INDEX_WIDTH-1:0] back_bytes;
  reg  [                63:0] byte_keep;
  reg  [      DATA_WIDTH-1:0] kept_data;
  wire [       CRC_WIDTH-1:0] fold;

  assign start_byte = s_first ? s_start : {BYTE_INDEX_WIDTH{1'b0}};
  assign back_bytes = s_last ? ~s_end : {BYTE_INDEX_WIDTH{1'b0}};

  integer byte_index;
  reg [BYTE_INDEX_WIDTH-1:0] byte_position;
  always @* begin
    for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
      byte_position = byte_index[BYTE_INDEX_WIDTH-1:0];
      byte_keep[byte_index] = (!s_first || (s_start <= byte_position)) &&
          (!s_last || (s_end >= byte_position));
      kept_data[byte_index*8+:8] = s_data[byte_index*8+:8] & {8{byte_keep[byte_index]}};
    end
  end

  genvar row;
  generate
    for (row = 0; row < CRC_WIDTH; row = row + 1) begin : g_fold
      localparam [DATA_WIDTH-1:0] FOLD_MASK = fold_row(row);
      assign fold[row] = ^(kept_data & FOLD_MASK);
    end
  endgenerate

  reg                    valid1_reg;
  reg                    first1_reg;
  reg                    last1_reg;
  reg [   CRC_WIDTH-1:0] fold1_reg;
  reg [   CRC_WIDTH-1:0] init1_reg;
  reg [SELECT_COUNT-1:0] low1_reg;  // one-hot, back_bytes[2:0]
  reg [SELECT_COUNT-1:0] high1_reg;  // one-hot, back_bytes[5:3]

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
    first1_reg <= s_first;
    last1_reg  <= s_last;
    fold1_reg  <= fold;
    init1_reg  <= INIT_TABLE[start_byte*CRC_WIDTH+:CRC_WIDTH];
    low1_reg   <= SELECT_FIRST << back_bytes[SELECT_WIDTH-1:0];
    high1_reg  <= SELECT_FIRST << back_bytes[BYTE_INDEX_WIDTH-1:SELECT_WIDTH];
  end

  // STAGE 2: COMBINE AND STEP BACK
  // The loop only ever advances the register by a full beat, so the state
  // update is one fixed matrix. The result then steps back by 63-end bytes,
  // split as 8*low bytes and then 64*high, each a fixed matrix picked by a
  // one-hot mux. The step back sits outside the loop, on the way to the
  // result register.
  localparam [CRC_WIDTH*CRC_WIDTH-1:0] BEAT_MATRIX = advance_matrix(DATA_WIDTH);

  reg  [             CRC_WIDTH-1:0] state_reg;
  wire [             CRC_WIDTH-1:0] beat_advanced;
  wire [             CRC_WIDTH-1:0] state_next;
  wire [SELECT_COUNT*CRC_WIDTH-1:0] low_product;
  wire [SELECT_COUNT*CRC_WIDTH-1:0] high_product;
  reg  [             CRC_WIDTH-1:0] low_selected;
  reg  [             CRC_WIDTH-1:0] high_selected;
  reg                               m_valid_reg;
  reg  [             CRC_WIDTH-1:0] m_crc_reg;

  genvar step;
  generate
    for (row = 0; row < CRC_WIDTH; row = row + 1) begin : g_beat
      localparam [CRC_WIDTH-1:0] BEAT_MASK = matrix_row(BEAT_MATRIX, row);
      assign beat_advanced[row] = ^(state_reg & BEAT_MASK);
    end

    for (step = 0; step < SELECT_COUNT; step = step + 1) begin : g_back
      localparam [CRC_WIDTH*CRC_WIDTH-1:0] LOW_MATRIX = advance_matrix(-8 * step);
      localparam [CRC_WIDTH*CRC_WIDTH-1:0] HIGH_MATRIX = advance_matrix(-64 * step);
      for (row = 0; row < CRC_WIDTH; row = row + 1) begin : g_row
        localparam [CRC_WIDTH-1:0] LOW_MASK = matrix_row(LOW_MATRIX, row);
        localparam [CRC_WIDTH-1:0] HIGH_MASK = matrix_row(HIGH_MATRIX, row);
        assign low_product[step*CRC_WIDTH+row]  = ^(state_next & LOW_MASK);
        assign high_product[step*CRC_WIDTH+row] = ^(low_selected & HIGH_MASK);
      end
    end
  endgenerate

  integer select;
  always @* begin
    low_selected  = {CRC_WIDTH{1'b0}};
    high_selected = {CRC_WIDTH{1'b0}};
    for (select = 0; select < SELECT_COUNT; select = select + 1) begin
      low_selected = low_selected |
          (low_product[select*CRC_WIDTH+:CRC_WIDTH] & {CRC_WIDTH{low1_reg[select]}});
      high_selected = high_selected |
          (high_product[select*CRC_WIDTH+:CRC_WIDTH] & {CRC_WIDTH{high1_reg[select]}});
    end
  end

  assign state_next = (first1_reg ? init1_reg : beat_advanced) ^ fold1_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= valid1_reg && last1_reg;
    end
    if (valid1_reg) begin
      state_reg <= state_next;
    end
    if (valid1_reg && last1_reg) begin
      m_crc_reg <= ~high_selected;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_crc   = m_crc_reg;

endmodule

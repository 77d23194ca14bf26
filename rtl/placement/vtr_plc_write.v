// Placement write engine: realigned host writes from the ingress buffer, and ingress frees in order.
`include "vtr_defs.vh"

module vtr_plc_write #(
    parameter ADDR_W = 9,
    parameter JOB_W  = 1 + 13 + 6 + 58 + 58 + 7 + 7 + ADDR_W + 6 + 7 + 7
) (
    input wire clk,
    input wire rst,

    // JOBS IN ADMISSION ORDER
    input  wire             s_job_valid,
    output wire             s_job_ready,
    input  wire [JOB_W-1:0] s_job_data,

    // INGRESS BUFFER
    output wire                        ingress_rd_en,
    output wire [          ADDR_W-1:0] ingress_rd_addr,
    input  wire [`VTR_AXIS_DATA_W-1:0] ingress_rd_data,
    output wire                        m_ingress_free_valid,
    input  wire                        m_ingress_free_ready,
    output wire [                 6:0] m_ingress_free_beats,

    // HOST PORT PLACEMENT CLIENT
    output wire         m_place_aw_valid,
    input  wire         m_place_aw_ready,
    output wire [ 63:0] m_place_aw_addr,
    output wire [  7:0] m_place_aw_len,
    output wire         m_place_w_valid,
    input  wire         m_place_w_ready,
    output wire [511:0] m_place_w_data,
    output wire [ 63:0] m_place_w_strb,
    output wire         m_place_w_last
);

  localparam W_DEPTH = 8;
  localparam W_W = 512 + 64 + 1;
  localparam AW_W = 64 + 8;
  localparam W_COUNT_W = $clog2(W_DEPTH + 1);

  // JOB QUEUE
  wire             job_valid;
  wire             job_pop;
  wire [JOB_W-1:0] job_data;

  vtr_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) job_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_job_valid),
      .s_ready    (s_job_ready),
      .s_data     (s_job_data),
      .m_valid    (job_valid),
      .m_ready    (job_pop),
      .m_data     (job_data),
      .count      (),
      .almost_full()
  );

  // JOB FIELDS
  wire              job_write;
  wire [      12:0] job_len;
  wire [       5:0] job_align;
  wire [      57:0] job_addr_first;
  wire [      57:0] job_addr_second;
  wire [       6:0] job_beats;
  wire [       6:0] job_beats_first;
  wire [ADDR_W-1:0] job_src;
  wire [       5:0] job_shift;
  wire [       6:0] job_end_byte;
  wire [       6:0] job_frame_beats;

  assign {job_write, job_len, job_align, job_addr_first, job_addr_second, job_beats,
          job_beats_first, job_src, job_shift, job_end_byte, job_frame_beats} = job_data;

  // READER
  // A job reads beats+1 source beats; host beat k is built from source beats
  // k and k+1 once the second arrives.
  reg                  busy_reg;
  reg  [          6:0] read_index_reg;
  reg                  aw_second_reg;
  reg  [   ADDR_W-1:0] src_reg;
  reg  [          6:0] beats_reg;
  reg  [          6:0] beats_first_reg;
  reg  [          5:0] align_reg;
  reg  [          5:0] shift_reg;
  reg  [          6:0] end_byte_reg;
  reg  [         57:0] addr_second_reg;
  reg                  free_valid_reg;
  reg  [          6:0] free_beats_reg;

  wire                 w_ready_in;
  wire [W_COUNT_W-1:0] w_count;
  wire                 aw_ready_in;
  wire                 aw_push;
  wire [     AW_W-1:0] aw_data;
  wire                 read_fire;
  wire                 read_last;
  wire                 load;
  wire                 free_room;

  assign free_room = !free_valid_reg || (m_ingress_free_valid && m_ingress_free_ready);
  assign read_fire = busy_reg && (w_count < 5) && !(aw_second_reg && !aw_ready_in);
  assign read_last = read_fire && (read_index_reg == beats_reg);
  assign load = job_valid && free_room && !busy_reg && aw_ready_in;
  assign job_pop = load;
  assign ingress_rd_en = read_fire;
  assign ingress_rd_addr = src_reg + {{(ADDR_W - 7) {1'b0}}, read_index_reg};

  // The first burst is queued at load, the second while the reads run.
  assign aw_push = (load && job_write) || (busy_reg && aw_second_reg);
  assign aw_data = (busy_reg && aw_second_reg) ?
      {addr_second_reg, 6'd0, 1'b0, beats_reg - beats_first_reg - 7'd1} :
      {job_addr_first, 6'd0, 1'b0, job_beats_first - 7'd1};

  always @(posedge clk) begin
    if (rst) begin
      busy_reg       <= 1'b0;
      aw_second_reg  <= 1'b0;
      free_valid_reg <= 1'b0;
    end else begin
      if (m_ingress_free_valid && m_ingress_free_ready) begin
        free_valid_reg <= 1'b0;
      end
      if (read_last) begin
        busy_reg <= 1'b0;
      end
      if (busy_reg && aw_second_reg && aw_ready_in) begin
        aw_second_reg <= 1'b0;
      end
      if (load) begin
        busy_reg       <= job_write;
        aw_second_reg  <= job_write && (job_beats > job_beats_first);
        free_valid_reg <= 1'b1;
      end
    end
    if (read_fire) begin
      read_index_reg <= read_index_reg + 1'b1;
    end
    if (load) begin
      read_index_reg  <= 7'd0;
      src_reg         <= job_src;
      beats_reg       <= job_beats;
      beats_first_reg <= job_beats_first;
      align_reg       <= job_align;
      shift_reg       <= job_shift;
      end_byte_reg    <= job_end_byte;
      addr_second_reg <= job_addr_second;
      free_beats_reg  <= job_frame_beats;
    end
  end

  // The frame is freed once its job is loaded: its last read is issued no
  // later than the free is seen, and the buffer takes a cycle to reuse it.
  assign m_ingress_free_valid = free_valid_reg && !busy_reg;
  assign m_ingress_free_beats = free_beats_reg;

  // ASSEMBLER
  reg                         rd_valid_reg;
  reg  [                 6:0] rd_index_reg;
  reg  [                 6:0] rd_beats_reg;
  reg  [                 6:0] rd_beats_first_reg;
  reg  [                 5:0] rd_align_reg;
  reg  [                 5:0] rd_shift_reg;
  reg  [                 6:0] rd_end_byte_reg;
  reg  [`VTR_AXIS_DATA_W-1:0] prev_reg;
  wire [                 6:0] out_index;
  wire [                63:0] strb_low;
  wire [                63:0] strb_high;
  wire [              1023:0] pair;
  wire                        w_push;
  wire [             W_W-1:0] w_data;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= read_fire;
    end
    rd_index_reg       <= read_index_reg;
    rd_beats_reg       <= beats_reg;
    rd_beats_first_reg <= beats_first_reg;
    rd_align_reg       <= align_reg;
    rd_shift_reg       <= shift_reg;
    rd_end_byte_reg    <= end_byte_reg;
    if (rd_valid_reg) begin
      prev_reg <= ingress_rd_data;
    end
  end

  assign out_index = rd_index_reg - 7'd1;
  assign pair = {ingress_rd_data, prev_reg} >> {rd_shift_reg, 3'd0};
  assign strb_low = (out_index == 7'd0) ? ({64{1'b1}} << rd_align_reg) : {64{1'b1}};
  assign strb_high = (out_index == rd_beats_reg - 7'd1) ?
      ({64{1'b1}} >> (7'd64 - rd_end_byte_reg)) : {64{1'b1}};
  assign w_push = rd_valid_reg && (rd_index_reg != 7'd0);
  assign w_data = {
    pair[511:0],
    strb_low & strb_high,
    (out_index == rd_beats_first_reg - 7'd1) || (out_index == rd_beats_reg - 7'd1)
  };

  // OUTPUT QUEUES
  // The W queue is two queues of half the width that push and pop together,
  // because synthesis keeps an array of at most 4,096 bits in flops.
  localparam W_LOW_W = W_W / 2;
  localparam W_HIGH_W = W_W - W_LOW_W;

  wire                w_fifo_valid;
  wire                w_high_valid;
  wire                w_high_ready;
  wire [ W_LOW_W-1:0] w_fifo_low;
  wire [W_HIGH_W-1:0] w_fifo_high;
  wire [     W_W-1:0] w_fifo_data;
  wire                aw_fifo_valid;
  wire [    AW_W-1:0] aw_fifo_data;

  vtr_fifo #(
      .WIDTH  (W_LOW_W),
      .DEPTH  (W_DEPTH),
      .STORAGE("FLOP")
  ) w_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (w_push),
      .s_ready    (w_ready_in),
      .s_data     (w_data[W_LOW_W-1:0]),
      .m_valid    (w_fifo_valid),
      .m_ready    (m_place_w_ready),
      .m_data     (w_fifo_low),
      .count      (w_count),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (W_HIGH_W),
      .DEPTH  (W_DEPTH),
      .STORAGE("FLOP")
  ) w_fifo_upper (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (w_push),
      .s_ready    (w_high_ready),
      .s_data     (w_data[W_W-1:W_LOW_W]),
      .m_valid    (w_high_valid),
      .m_ready    (m_place_w_ready),
      .m_data     (w_fifo_high),
      .count      (),
      .almost_full()
  );

  assign w_fifo_data = {w_fifo_high, w_fifo_low};

  vtr_fifo #(
      .WIDTH  (AW_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) aw_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (aw_push),
      .s_ready    (aw_ready_in),
      .s_data     (aw_data),
      .m_valid    (aw_fifo_valid),
      .m_ready    (m_place_aw_ready),
      .m_data     (aw_fifo_data),
      .count      (),
      .almost_full()
  );

  assign m_place_aw_valid = aw_fifo_valid;
  assign m_place_aw_addr  = aw_fifo_data[AW_W-1:8];
  assign m_place_aw_len   = aw_fifo_data[7:0];
  assign m_place_w_valid  = w_fifo_valid;
  assign m_place_w_data   = w_fifo_data[W_W-1:65];
  assign m_place_w_strb   = w_fifo_data[64:1];
  assign m_place_w_last   = w_fifo_data[0];

  wire [12:0] unused_len;
  wire        unused_w_ready;
  assign unused_len     = job_len;
  assign unused_w_ready = w_ready_in & w_high_ready & w_high_valid;

endmodule

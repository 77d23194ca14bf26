// Messages that one ACK frame acknowledges wholly by SACK, named by sequence.
module vtr_ack_rsack #(
    parameter CONN_W = 12,
    parameter GEN_W  = 8,
    parameter SEQ_W  = 16,
    parameter MAP_W  = 64,
    parameter DEPTH  = 4,                 // output queue entries
    parameter RANK_W = $clog2(MAP_W),     // derived
    parameter USED_W = $clog2(DEPTH + 4)  // derived
) (
    input wire clk,
    input wire rst,

    // one applied ACK frame, positions relative to the new una
    input wire              s_push,
    input wire [CONN_W-1:0] s_conn,
    input wire [ GEN_W-1:0] s_gen,
    input wire [ SEQ_W-1:0] s_seq,     // sequence of the message holding una
    input wire [ MAP_W-1:0] s_starts,  // message starts
    input wire [ MAP_W-1:0] s_live,    // positions in [una, next)
    input wire [ MAP_W-1:0] s_sacked,  // positions the frame names
    input wire              s_open,    // the newest message has not sent its last packet

    output wire              m_valid,
    input  wire              m_ready,
    output wire [CONN_W-1:0] m_conn,
    output wire [ GEN_W-1:0] m_gen,
    output wire [ SEQ_W-1:0] m_seq,
    output wire [ MAP_W-1:0] m_map,

    output wire [USED_W-1:0] used  // frames in the stages and the queue
);

  localparam INFO_W = CONN_W + GEN_W + SEQ_W;

  // STAGE 1: COVERED MESSAGES
  // A scan down from the newest position marks every position whose message
  // has a position the frame does not name, or is still being sent.
  reg                  valid1_reg;
  reg     [INFO_W-1:0] info1_reg;
  reg     [ MAP_W-1:0] starts1_reg;
  reg     [ MAP_W-1:0] live1_reg;
  reg     [ MAP_W-1:0] sacked1_reg;
  reg                  open1_reg;
  reg     [ MAP_W-1:0] broken;
  reg     [ MAP_W-1:0] scan_gen;
  reg     [ MAP_W-1:0] scan_pass;
  reg     [ MAP_W-1:0] next_gen;
  reg     [ MAP_W-1:0] next_pass;
  reg     [ MAP_W-1:0] carry_out;
  reg                  carry_in;
  wire    [ MAP_W-1:0] covered;
  integer              position;
  integer              level;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_push;
    end
  end

  always @(posedge clk) begin
    if (s_push) begin
      info1_reg   <= {s_conn, s_gen, s_seq};
      starts1_reg <= s_starts;
      live1_reg   <= s_live;
      sacked1_reg <= s_sacked;
      open1_reg   <= s_open;
    end
  end

  // The scan runs as a parallel prefix over the positions, because a chain
  // of MAP_W steps does not fit the clock. Each position maps the carry from
  // above to the carry below it as gen | (pass & carry): a position outside
  // the window restarts the scan at open1_reg, a message start ends it, and
  // any other position adds its own gap.
  always @* begin
    for (position = 0; position < MAP_W; position = position + 1) begin
      if (!live1_reg[position]) begin
        scan_gen[position]  = open1_reg;
        scan_pass[position] = 1'b0;
      end else begin
        scan_gen[position]  = !starts1_reg[position] && !sacked1_reg[position];
        scan_pass[position] = !starts1_reg[position];
      end
    end

    for (level = 1; level < MAP_W; level = level * 2) begin
      next_gen  = scan_gen;
      next_pass = scan_pass;
      for (position = 0; position + level < MAP_W; position = position + 1) begin
        next_gen[position]  = scan_gen[position] || (scan_pass[position] && scan_gen[position+level]);
        next_pass[position] = scan_pass[position] && scan_pass[position+level];
      end
      scan_gen  = next_gen;
      scan_pass = next_pass;
    end

    carry_out = scan_gen | (scan_pass & {MAP_W{open1_reg}});

    for (position = 0; position < MAP_W; position = position + 1) begin
      if (position == MAP_W - 1) begin
        carry_in = open1_reg;
      end else begin
        carry_in = carry_out[position+1];
      end
      broken[position] = live1_reg[position] && (carry_in || !sacked1_reg[position]);
    end
  end

  // Position 0 is una, which no frame names.
  assign covered = starts1_reg & live1_reg & ~broken & ~{{(MAP_W - 1) {1'b0}}, 1'b1};

  // STAGE 2: MESSAGE ORDINALS
  // The message holding una is ordinal 0, and each start above it adds one.
  reg                        valid2_reg;
  reg     [      INFO_W-1:0] info2_reg;
  reg     [       MAP_W-1:0] covered2_reg;
  reg     [MAP_W*RANK_W-1:0] rank2_reg;
  reg     [MAP_W*RANK_W-1:0] rank_next;
  reg     [MAP_W*RANK_W-1:0] rank_sum_all;
  integer                    rank_position;
  integer                    rank_level;

  // Running count of starts, summed as a parallel prefix for the same reason
  always @* begin
    rank_next = {(MAP_W * RANK_W) {1'b0}};
    for (rank_position = 1; rank_position < MAP_W; rank_position = rank_position + 1) begin
      rank_next[rank_position*RANK_W+:RANK_W] = {{(RANK_W - 1) {1'b0}}, starts1_reg[rank_position]};
    end

    for (rank_level = 1; rank_level < MAP_W; rank_level = rank_level * 2) begin
      rank_sum_all = rank_next;
      for (rank_position = rank_level + 1; rank_position < MAP_W;
           rank_position = rank_position + 1) begin
        rank_sum_all[rank_position*RANK_W+:RANK_W] =
            rank_next[rank_position*RANK_W+:RANK_W] +
            rank_next[(rank_position-rank_level)*RANK_W+:RANK_W];
      end
      rank_next = rank_sum_all;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg && (covered != {MAP_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      info2_reg    <= info1_reg;
      covered2_reg <= covered;
      rank2_reg    <= rank_next;
    end
  end

  // STAGE 3: MAP BY ORDINAL
  reg     [MAP_W-1:0] ordinal_map;
  integer             ordinal;
  integer             map_position;

  always @* begin
    ordinal_map = {MAP_W{1'b0}};
    for (ordinal = 1; ordinal < MAP_W; ordinal = ordinal + 1) begin
      for (map_position = 1; map_position < MAP_W; map_position = map_position + 1) begin
        if (covered2_reg[map_position] &&
            (rank2_reg[map_position*RANK_W+:RANK_W] == ordinal[RANK_W-1:0])) begin
          ordinal_map[ordinal] = 1'b1;
        end
      end
    end
  end

  // OUTPUT QUEUE
  // The caller keeps room for every frame in the stages, so a push is never
  // refused.
  wire [$clog2(DEPTH+1)-1:0] queue_count;

  vtr_fifo #(
      .WIDTH  (INFO_W + MAP_W),
      .DEPTH  (DEPTH),
      .STORAGE("FLOP")
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (valid2_reg),
      .s_ready    (),
      .s_data     ({info2_reg, ordinal_map}),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     ({m_conn, m_gen, m_seq, m_map}),
      .count      (queue_count),
      .almost_full()
  );

  assign used = {{(USED_W - $clog2(
      DEPTH + 1
  )) {1'b0}}, queue_count} + {{(USED_W - 1) {1'b0}}, valid1_reg} +
      {{(USED_W - 1) {1'b0}}, valid2_reg};

endmodule

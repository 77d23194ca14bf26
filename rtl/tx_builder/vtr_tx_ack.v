// ACK and NAK frames built from the newest responder record.
`include "vtr_defs.vh"

module vtr_tx_ack #(
    parameter CONN_W = 12
) (
    input wire clk,
    input wire rst,
    input wire ready_to_run,

    input wire [ 47:0] local_mac,
    input wire [ 31:0] local_ip4,
    input wire [127:0] local_ip6,
    input wire [ 15:0] udp_port,

    // Requests from the ACK engine
    input  wire                  s_ackreq_valid,
    output wire                  s_ackreq_ready,
    input  wire [    CONN_W-1:0] s_ackreq_conn,
    input  wire [`VTR_GEN_W-1:0] s_ackreq_gen,
    input  wire [`VTR_SYN_W-1:0] s_ackreq_syndrome,
    input  wire [`VTR_PSN_W-1:0] s_ackreq_nak_psn,

    // Context store client
    output wire                      m_ctx_valid,
    input  wire                      m_ctx_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_rec,
    output wire [        CONN_W-1:0] m_ctx_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_gen,
    output wire [             511:0] m_ctx_data,
    input  wire                      s_ctx_valid,
    output wire                      s_ctx_ready,
    input  wire [             511:0] s_ctx_data,
    input  wire                      s_ctx_mismatch,

    // Frame beats
    output wire         m_valid,
    input  wire         m_ready,
    output wire [511:0] m_data,
    output wire [ 63:0] m_keep,
    output wire         m_last
);

  localparam REQUEST_DEPTH = 4;
  localparam REQUEST_PTR_W = 2;
  localparam TAG_DEPTH = 4;
  localparam [2:0] RESPONSE_LIMIT = 3'd3;  // store answers outstanding

  // Lock step
  localparam [1:0] L_IDLE = 2'd0;
  localparam [1:0] L_LOCK = 2'd1;
  localparam [1:0] L_WAIT = 2'd2;
  localparam [1:0] L_WRITEBACK = 2'd3;

  // Build step
  localparam [1:0] B_IDLE = 2'd0;
  localparam [1:0] B_HEADER = 2'd1;
  localparam [1:0] B_SUM_LOW = 2'd2;
  localparam [1:0] B_SUM_HIGH = 2'd3;

  localparam [15:0] UDP_LENGTH = 16'd60;

  wire request_take;
  wire rsp_take;
  wire out_take;

  assign request_take = s_ackreq_valid && s_ackreq_ready;
  assign rsp_take = s_ctx_valid && s_ctx_ready;
  assign out_take = m_valid && m_ready;

  // REQUEST RING
  // Entries are written in request order, snapshot in order and locked in
  // order. An entry keeps its configuration fields until its frame is handed
  // to the build step.
  reg  [       CONN_W-1:0] entry_conn       [0:REQUEST_DEPTH-1];
  reg  [   `VTR_GEN_W-1:0] entry_gen        [0:REQUEST_DEPTH-1];
  reg  [   `VTR_SYN_W-1:0] entry_syndrome   [0:REQUEST_DEPTH-1];
  reg  [   `VTR_PSN_W-1:0] entry_nak_psn    [0:REQUEST_DEPTH-1];
  reg                      entry_ipv6       [0:REQUEST_DEPTH-1];
  reg  [             23:0] entry_remote_conn[0:REQUEST_DEPTH-1];
  reg  [             47:0] entry_remote_mac [0:REQUEST_DEPTH-1];
  reg  [             15:0] entry_sport      [0:REQUEST_DEPTH-1];
  reg  [            127:0] entry_remote_ip  [0:REQUEST_DEPTH-1];
  reg  [REQUEST_DEPTH-1:0] entry_drop_reg;

  reg  [  REQUEST_PTR_W:0] write_ptr_reg;
  reg  [  REQUEST_PTR_W:0] snap_ptr_reg;
  reg  [  REQUEST_PTR_W:0] answer_ptr_reg;
  reg  [  REQUEST_PTR_W:0] head_ptr_reg;

  wire [REQUEST_PTR_W-1:0] write_index;
  wire [REQUEST_PTR_W-1:0] snap_index;
  wire [REQUEST_PTR_W-1:0] answer_index;
  wire [REQUEST_PTR_W-1:0] head_index;
  wire [REQUEST_PTR_W-1:0] next_index;
  wire                     ring_full;
  wire                     snap_pending;
  wire                     head_present;
  wire                     next_present;
  wire                     head_ready;
  wire                     next_ready;
  wire                     head_pop;

  assign write_index = write_ptr_reg[REQUEST_PTR_W-1:0];
  assign snap_index = snap_ptr_reg[REQUEST_PTR_W-1:0];
  assign answer_index = answer_ptr_reg[REQUEST_PTR_W-1:0];
  assign head_index = head_ptr_reg[REQUEST_PTR_W-1:0];
  assign next_index = head_index + 1'b1;
  assign ring_full = (write_ptr_reg[REQUEST_PTR_W] != head_ptr_reg[REQUEST_PTR_W]) &&
      (write_index == head_index);
  assign snap_pending = snap_ptr_reg != write_ptr_reg;
  assign head_present = head_ptr_reg != answer_ptr_reg;
  assign next_present = (head_ptr_reg + 1'b1) != answer_ptr_reg && head_present;
  assign head_ready = head_present && !entry_drop_reg[head_index];
  assign next_ready = next_present && !entry_drop_reg[next_index];

  assign s_ackreq_ready = ready_to_run && !ring_full;

  // RESPONSE ORDER
  // Responses return in request order, so a queue of tags tells a snapshot
  // answer from a lock answer.
  reg  [TAG_DEPTH-1:0] tag_lock_reg;  // bit 0 is the oldest
  reg  [          2:0] tag_count_reg;
  wire                 snap_take;
  wire                 lock_take;
  wire                 writeback_take;
  wire                 answer_is_lock;

  assign answer_is_lock = tag_lock_reg[0];
  assign s_ctx_ready = tag_count_reg != 3'd0;

  always @(posedge clk) begin
    if (rst) begin
      tag_count_reg <= 3'd0;
      tag_lock_reg  <= {TAG_DEPTH{1'b0}};
    end else begin
      case ({
        snap_take || lock_take, rsp_take
      })
        2'b10: begin
          tag_lock_reg[tag_count_reg[1:0]] <= lock_take;
          tag_count_reg <= tag_count_reg + 3'd1;
        end
        2'b01: begin
          tag_lock_reg  <= tag_lock_reg >> 1;
          tag_count_reg <= tag_count_reg - 3'd1;
        end
        2'b11: begin
          tag_lock_reg <= tag_lock_reg >> 1;
          tag_lock_reg[tag_count_reg[1:0]-2'd1] <= lock_take;
        end
        default: begin
        end
      endcase
    end
  end

  // LOCK STEP
  // One responder lock at a time. The writeback is offered in the cycle that
  // the lock's answer is taken, from the answer itself, and the entry can be
  // handed to the build step in that cycle, so the next lock follows one
  // cycle later. The writeback never waits for the build step, so the record
  // is not kept locked while a frame waits for the stream.
  reg  [           1:0] lock_state_reg;
  reg  [`VTR_RSP_W-1:0] record_reg;
  reg                   handing_reg;  // written back, waiting for the build step
  wire                  hand_take;
  wire                  build_accept;
  wire                  lock_done;
  wire                  lock_answer;  // granted lock answer taken this cycle
  wire [`VTR_RSP_W-1:0] record_now;
  wire                  nak;

  assign nak = entry_syndrome[head_index] != `VTR_SYN_OK;
  assign lock_answer = lock_state_reg == L_WAIT && rsp_take && answer_is_lock && !s_ctx_mismatch;
  assign record_now = lock_answer ? s_ctx_data[`VTR_RSP_W-1:0] : record_reg;
  assign lock_done = writeback_take || handing_reg;
  assign hand_take = lock_done && build_accept;
  assign head_pop = hand_take || (lock_state_reg == L_IDLE && !handing_reg && head_present &&
      entry_drop_reg[head_index]) || (lock_state_reg == L_WAIT && rsp_take && answer_is_lock &&
      s_ctx_mismatch);

  always @(posedge clk) begin
    if (rst) begin
      lock_state_reg <= L_IDLE;
      handing_reg    <= 1'b0;
    end else begin
      case (lock_state_reg)
        L_IDLE:  if (head_ready && !handing_reg) lock_state_reg <= L_LOCK;
        L_LOCK:  if (lock_take) lock_state_reg <= L_WAIT;
        L_WAIT: begin
          if (rsp_take && answer_is_lock) begin
            if (s_ctx_mismatch) begin
              lock_state_reg <= L_IDLE;
            end else if (writeback_take) begin
              lock_state_reg <= (build_accept && next_ready) ? L_LOCK : L_IDLE;
            end else begin
              lock_state_reg <= L_WRITEBACK;
            end
          end
        end
        L_WRITEBACK: begin
          if (writeback_take) begin
            lock_state_reg <= (build_accept && next_ready) ? L_LOCK : L_IDLE;
          end
        end
        default: lock_state_reg <= L_IDLE;
      endcase

      if (writeback_take && !build_accept) begin
        handing_reg <= 1'b1;
      end else if (hand_take) begin
        handing_reg <= 1'b0;
      end
    end

    if (lock_state_reg == L_WAIT && rsp_take && answer_is_lock) begin
      record_reg <= s_ctx_data[`VTR_RSP_W-1:0];
    end
  end

  // RECORD WRITEBACK
  // The ECN echo is taken by this ACK, and an ordinary ACK also clears the
  // queued flag so that the next request can be queued.
  reg [`VTR_RSP_W-1:0] record_next;
  always @* begin
    record_next = record_now;
    record_next[`VTR_RSP_ECN_SEEN] = 1'b0;
    if (!nak) begin
      record_next[`VTR_RSP_ACK_QUEUED] = 1'b0;
    end
  end

  // STORE REQUESTS
  // A writeback goes first, then the lock, then a snapshot. An offer that
  // was not taken is held, so a snapshot already offered keeps the port
  // until the store takes it.
  reg  snap_held_reg;
  wire want_writeback;
  wire want_lock;
  wire want_snap;
  wire offer_writeback;
  wire offer_lock;
  wire offer_snap;

  assign want_writeback = (lock_state_reg == L_WRITEBACK) || lock_answer;
  assign want_lock = lock_state_reg == L_LOCK;
  assign want_snap = snap_pending && (tag_count_reg < RESPONSE_LIMIT);
  assign offer_snap = want_snap && (snap_held_reg || (!want_writeback && !want_lock));
  assign offer_writeback = want_writeback && !offer_snap;
  assign offer_lock = want_lock && !offer_snap;

  assign snap_take = offer_snap && m_ctx_ready;
  assign lock_take = offer_lock && m_ctx_ready;
  assign writeback_take = offer_writeback && m_ctx_ready;

  always @(posedge clk) begin
    if (rst) begin
      snap_held_reg <= 1'b0;
    end else begin
      snap_held_reg <= offer_snap && !m_ctx_ready;
    end
  end

  assign m_ctx_valid = offer_snap || offer_lock || offer_writeback;
  assign m_ctx_op = offer_lock ? `VTR_CTX_OP_LOCK :
      offer_writeback ? `VTR_CTX_OP_WRITEBACK : `VTR_CTX_OP_SNAPSHOT;
  assign m_ctx_rec = offer_snap ? `VTR_CTX_REC_CFG : `VTR_CTX_REC_RSP;
  assign m_ctx_conn = offer_snap ? entry_conn[snap_index] : entry_conn[head_index];
  assign m_ctx_gen = offer_snap ? entry_gen[snap_index] : entry_gen[head_index];
  // The data is zero except on a writeback, so a held snapshot or lock keeps
  // it stable while the record of the last lock arrives.
  assign m_ctx_data = offer_writeback ? {{(512 - `VTR_RSP_W) {1'b0}}, record_next} : 512'd0;

  // RING UPDATE
  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg  <= {(REQUEST_PTR_W + 1) {1'b0}};
      snap_ptr_reg   <= {(REQUEST_PTR_W + 1) {1'b0}};
      answer_ptr_reg <= {(REQUEST_PTR_W + 1) {1'b0}};
      head_ptr_reg   <= {(REQUEST_PTR_W + 1) {1'b0}};
      entry_drop_reg <= {REQUEST_DEPTH{1'b0}};
    end else begin
      if (request_take) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
        entry_drop_reg[write_index] <= 1'b0;
      end
      if (snap_take) begin
        snap_ptr_reg <= snap_ptr_reg + 1'b1;
      end
      if (rsp_take && !answer_is_lock) begin
        answer_ptr_reg <= answer_ptr_reg + 1'b1;
        entry_drop_reg[answer_index] <= s_ctx_mismatch ||
            s_ctx_data[`VTR_CFG_STATE] != `VTR_CS_READY;
      end
      if (head_pop) begin
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end
    end

    if (request_take) begin
      entry_conn[write_index]     <= s_ackreq_conn;
      entry_gen[write_index]      <= s_ackreq_gen;
      entry_syndrome[write_index] <= s_ackreq_syndrome;
      entry_nak_psn[write_index]  <= s_ackreq_nak_psn;
    end
    if (rsp_take && !answer_is_lock) begin
      entry_ipv6[answer_index]        <= s_ctx_data[`VTR_CFG_IPV6];
      entry_remote_conn[answer_index] <= s_ctx_data[`VTR_CFG_REMOTE_CONN];
      entry_remote_mac[answer_index]  <= s_ctx_data[`VTR_CFG_REMOTE_MAC];
      entry_sport[answer_index]       <= s_ctx_data[`VTR_CFG_UDP_SPORT];
      entry_remote_ip[answer_index]   <= s_ctx_data[`VTR_CFG_REMOTE_IP];
    end
  end

  // BUILD STEP
  // The header is built from registered fields, and its two beats feed the
  // checksum in the next two cycles. A new frame can be taken in the second
  // of those, so the step starts a frame every three cycles.
  reg [              1:0] build_state_reg;
  reg [   `VTR_SYN_W-1:0] syndrome_reg;
  reg [   `VTR_PSN_W-1:0] nak_psn_reg;
  reg                     ipv6_reg;
  reg [             23:0] remote_conn_reg;
  reg [             47:0] remote_mac_reg;
  reg [             15:0] sport_reg;
  reg [            127:0] remote_ip_reg;
  reg [   `VTR_PSN_W-1:0] placed_psn_reg;
  reg [`VTR_BITMAP_W-1:0] placed_map_reg;
  reg                     ecn_seen_reg;
  reg                     build_slot_reg;

  // Frame slots
  reg [           1023:0] slot_beats      [0:1];
  reg [             31:0] slot_crc        [0:1];
  reg [             15:0] slot_udp        [0:1];
  reg [              1:0] slot_ipv6_reg;
  reg [              1:0] slot_busy_reg;
  reg [              1:0] slot_done_reg;
  reg                     fill_slot_reg;
  reg                     crc_slot_reg;
  reg                     sum_slot_reg;
  reg                     out_slot_reg;
  reg                     out_beat_reg;

  assign build_accept = ((build_state_reg == B_IDLE) || (build_state_reg == B_SUM_HIGH)) &&
      !slot_busy_reg[fill_slot_reg];

  always @(posedge clk) begin
    if (rst) begin
      build_state_reg <= B_IDLE;
    end else begin
      case (build_state_reg)
        B_IDLE:     if (hand_take) build_state_reg <= B_HEADER;
        B_HEADER:   build_state_reg <= B_SUM_LOW;
        B_SUM_LOW:  build_state_reg <= B_SUM_HIGH;
        B_SUM_HIGH: build_state_reg <= hand_take ? B_HEADER : B_IDLE;
        default:    build_state_reg <= B_IDLE;
      endcase
    end

    if (hand_take) begin
      syndrome_reg    <= entry_syndrome[head_index];
      nak_psn_reg     <= entry_nak_psn[head_index];
      ipv6_reg        <= entry_ipv6[head_index];
      remote_conn_reg <= entry_remote_conn[head_index];
      remote_mac_reg  <= entry_remote_mac[head_index];
      sport_reg       <= entry_sport[head_index];
      remote_ip_reg   <= entry_remote_ip[head_index];
      placed_psn_reg  <= record_now[`VTR_RSP_PLACED_PSN];
      placed_map_reg  <= record_now[`VTR_RSP_PLACED_MAP];
      ecn_seen_reg    <= record_now[`VTR_RSP_ECN_SEEN];
      build_slot_reg  <= fill_slot_reg;
    end
  end

  // TRANSPORT HEADER
  wire [    `VTR_TH_W-1:0] transport;
  wire [`VTR_BITMAP_W-1:0] placed_map;
  wire [   `VTR_PSN_W-1:0] placed_psn;
  wire                     frame_nak;
  wire [           1023:0] header_beats;

  assign placed_psn = placed_psn_reg;
  assign placed_map = placed_map_reg & ~{{(`VTR_BITMAP_W - 1) {1'b0}}, 1'b1};
  assign frame_nak = syndrome_reg != `VTR_SYN_OK;
  assign transport = {
    `VTR_OPC_ACK,
    1'b0,
    ecn_seen_reg,
    |placed_map,
    5'd0,
    syndrome_reg,
    16'h0000,
    remote_conn_reg,
    8'h00,
    placed_psn,
    frame_nak ? {8'd0, nak_psn_reg} : 32'd0,
    32'd0,
    32'd0,
    32'd0,
    64'd0,
    8'h00,
    placed_psn,
    placed_map
  };

  vtr_tx_header u_header (
      .ipv6         (ipv6_reg),
      .local_mac    (local_mac),
      .remote_mac   (remote_mac_reg),
      .local_ip4    (local_ip4),
      .local_ip6    (local_ip6),
      .remote_ip    (remote_ip_reg),
      .udp_sport    (sport_reg),
      .udp_dport    (udp_port),
      .ecn          (`VTR_ECN_NOT_ECT),
      .th           (transport),
      .extra_valid  (1'b0),
      .extra        (128'd0),
      .payload_bytes(13'd0),
      .beats        (header_beats),
      .header_bytes (),
      .udp_length   ()
  );

  // CRC OF THE TRANSPORT HEADER
  reg     [511:0] transport_beat;
  integer         index;
  always @* begin
    transport_beat = 512'd0;
    for (index = 0; index < `VTR_TH_BYTES; index = index + 1) begin
      transport_beat[index*8+:8] = transport[`VTR_TH_W-1-index*8-:8];
    end
  end

  wire        crc_valid;
  wire [31:0] crc;

  vtr_crc32_512 u_crc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(build_state_reg == B_HEADER),
      .s_first(1'b1),
      .s_last (1'b1),
      .s_data (transport_beat),
      .s_start(6'd0),
      .s_end  (6'd47),
      .m_valid(crc_valid),
      .m_crc  (crc)
  );

  // IPV6 UDP CHECKSUM
  // The sum runs from the source address (byte 22) to the end of the
  // transport header (byte 109), and the trailer is added at an even offset.
  wire          sum_valid;
  wire [  31:0] sum;
  wire          sum_feed;
  wire [  63:0] sum_keep;
  wire [1023:0] build_beats;

  assign build_beats = slot_beats[build_slot_reg];
  assign sum_feed = (build_state_reg == B_SUM_LOW) || (build_state_reg == B_SUM_HIGH);
  assign sum_keep = (build_state_reg == B_SUM_LOW) ? ({64{1'b1}} << 22) : ~({64{1'b1}} << 46);

  vtr_tx_sum u_sum (
      .clk    (clk),
      .rst    (rst),
      .s_valid(sum_feed),
      .s_first(build_state_reg == B_SUM_LOW),
      .s_last (build_state_reg == B_SUM_HIGH),
      .s_data ((build_state_reg == B_SUM_LOW) ? build_beats[511:0] : build_beats[1023:512]),
      .s_keep (sum_keep),
      .m_valid(sum_valid),
      .m_sum  (sum)
  );

  // The CRC of a frame is in its slot two cycles before its sum is valid.
  reg         total_valid_reg;
  reg         total_slot_reg;
  reg  [32:0] total_reg;
  wire [31:0] sum_crc;
  wire [16:0] fold_low;
  wire [15:0] folded;

  assign sum_crc  = slot_crc[sum_slot_reg];
  assign fold_low = {1'b0, total_reg[15:0]} + {1'b0, total_reg[31:16]} + {16'd0, total_reg[32]};
  assign folded   = fold_low[15:0] + {15'd0, fold_low[16]};

  // SLOTS
  always @(posedge clk) begin
    if (rst) begin
      slot_busy_reg   <= 2'b00;
      slot_done_reg   <= 2'b00;
      fill_slot_reg   <= 1'b0;
      crc_slot_reg    <= 1'b0;
      sum_slot_reg    <= 1'b0;
      out_slot_reg    <= 1'b0;
      out_beat_reg    <= 1'b0;
      total_valid_reg <= 1'b0;
    end else begin
      if (hand_take) begin
        slot_busy_reg[fill_slot_reg] <= 1'b1;
        fill_slot_reg <= !fill_slot_reg;
      end
      if (crc_valid) begin
        crc_slot_reg <= !crc_slot_reg;
      end
      if (sum_valid) begin
        sum_slot_reg <= !sum_slot_reg;
      end
      total_valid_reg <= sum_valid;
      if (total_valid_reg) begin
        slot_done_reg[total_slot_reg] <= 1'b1;
      end
      if (out_take) begin
        out_beat_reg <= !out_beat_reg;
        if (out_beat_reg) begin
          slot_busy_reg[out_slot_reg] <= 1'b0;
          slot_done_reg[out_slot_reg] <= 1'b0;
          out_slot_reg <= !out_slot_reg;
        end
      end
    end

    if (build_state_reg == B_HEADER) begin
      slot_beats[build_slot_reg]    <= header_beats;
      slot_ipv6_reg[build_slot_reg] <= ipv6_reg;
    end
    if (crc_valid) begin
      slot_crc[crc_slot_reg] <= crc;
    end
    if (sum_valid) begin
      total_slot_reg <= sum_slot_reg;
      total_reg <= {1'b0, sum} + {17'd0, sum_crc[7:0], sum_crc[15:8]} +
          {17'd0, sum_crc[23:16], sum_crc[31:24]} + {17'd0, UDP_LENGTH} + 33'd17;
    end
    if (total_valid_reg) begin
      slot_udp[total_slot_reg] <= (folded == 16'hFFFF) ? 16'hFFFF : ~folded;
    end
  end

  // FRAME OUTPUT
  // Byte 60 holds the IPv6 UDP checksum. The trailer sits right after the
  // transport header, at byte 26 or 46 of the second beat.
  wire [1023:0] out_beats;
  wire [  31:0] out_crc;
  wire [  15:0] out_udp;
  wire          out_ipv6;
  reg  [ 511:0] beat0;
  reg  [ 511:0] beat1;

  assign out_beats = slot_beats[out_slot_reg];
  assign out_crc   = slot_crc[out_slot_reg];
  assign out_udp   = slot_udp[out_slot_reg];
  assign out_ipv6  = slot_ipv6_reg[out_slot_reg];

  always @* begin
    beat0 = out_beats[511:0];
    beat1 = out_beats[1023:512];
    if (out_ipv6) begin
      beat0[60*8+:8]  = out_udp[15:8];
      beat0[61*8+:8]  = out_udp[7:0];
      beat1[46*8+:32] = out_crc;
    end else begin
      beat1[26*8+:32] = out_crc;
    end
  end

  assign m_valid = slot_done_reg[out_slot_reg];
  assign m_data = out_beat_reg ? beat1 : beat0;
  assign m_keep = !out_beat_reg ? {64{1'b1}} :
      (out_ipv6 ? ~({64{1'b1}} << 50) : ~({64{1'b1}} << 30));
  assign m_last = out_beat_reg;

endmodule

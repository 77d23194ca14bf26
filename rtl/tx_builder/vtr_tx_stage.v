// Staging buffer, packet slots and the payload read engine.
`include "vtr_defs.vh"

module vtr_tx_stage #(
    parameter CONN_W        = 12,
    parameter STAGING_BEATS = 768,                    // even
    parameter SLOT_COUNT    = 32,                     // power of two
    parameter COOKIE_COUNT  = 128,                    // payload reads in flight, at most 256
    parameter SLOT_W        = $clog2(SLOT_COUNT),     // derived
    parameter STAGE_AW      = $clog2(STAGING_BEATS),  // derived
    parameter COOKIE_W      = $clog2(COOKIE_COUNT)    // derived
) (
    input wire clk,
    input wire rst,


    // Packet from segmentation
    input  wire                      s_pkt_valid,
    output wire                      s_pkt_ready,
    input  wire [            1023:0] s_pkt_header,
    input  wire [               6:0] s_pkt_header_bytes,
    input  wire [              12:0] s_pkt_payload_bytes,
    input  wire [              20:0] s_pkt_vaddr,          // low bits of the payload address
    input  wire [              63:0] s_pkt_paddr,
    input  wire [              63:0] s_pkt_paddr_next,     // first byte of the next page
    input  wire [   `VTR_PAGE_W-1:0] s_pkt_page,
    input  wire [        CONN_W-1:0] s_pkt_conn,
    input  wire [    `VTR_GEN_W-1:0] s_pkt_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_pkt_seq,
    input  wire                      s_pkt_rtx,
    input  wire [              39:0] s_pkt_ideal,

    // Payload reads through the host port
    output wire         m_ar_valid,
    input  wire         m_ar_ready,
    output wire [ 63:0] m_ar_addr,
    output wire [  8:0] m_ar_bytes,
    output wire [  7:0] m_ar_cookie,
    input  wire         s_r_valid,
    output wire         s_r_ready,
    input  wire [  7:0] s_r_cookie,
    input  wire [511:0] s_r_data,
    input  wire         s_r_last,
    input  wire         s_r_error,

    // Checksum pass
    input  wire                sum_header_read,
    input  wire [  SLOT_W-1:0] sum_header_slot,
    output wire [      1023:0] sum_header_data,
    input  wire [  SLOT_W-1:0] sum_ptr,
    output wire                sum_go,
    output wire [STAGE_AW-1:0] sum_base,
    output wire [         6:0] sum_header_bytes,
    output wire [        12:0] sum_payload_bytes,
    output wire [         5:0] sum_align,
    input  wire                sum_rd_valid,
    input  wire [STAGE_AW-1:0] sum_rd_addr,
    output wire                sum_rd_grant,
    output wire [       511:0] sum_rd_data,
    input  wire                s_sum_valid,
    input  wire [  SLOT_W-1:0] s_sum_slot,
    input  wire [        31:0] s_sum_crc,
    input  wire [        15:0] s_sum_udp,

    // Send pass
    input  wire                         send_header_read,
    input  wire [           SLOT_W-1:0] send_header_slot,
    output wire [               1023:0] send_header_data,
    input  wire [           SLOT_W-1:0] send_ptr,
    output wire                         send_go,
    output wire [         STAGE_AW-1:0] send_base,
    output wire [                  6:0] send_header_bytes,
    output wire [                 12:0] send_payload_bytes,
    output wire [                  5:0] send_align,
    input  wire                         send_rd_valid,
    input  wire [         STAGE_AW-1:0] send_rd_addr,
    output wire                         send_rd_grant,
    output wire [                511:0] send_rd_data,
    input  wire [           SLOT_W-1:0] result_slot,
    output wire [                 31:0] result_crc,
    output wire [                 15:0] result_udp,
    output wire                         result_error,
    output wire                         result_rtx,
    output wire [CONN_W+`VTR_GEN_W-1:0] result_owner,        // connection and generation
    output wire [                 39:0] result_ideal,
    input  wire                         s_free_valid,
    input  wire [           SLOT_W-1:0] s_free_slot,

    // Host read errors
    output wire                      m_fault_valid,
    input  wire                      m_fault_ready,
    output wire [        CONN_W-1:0] m_fault_conn,
    output wire [    `VTR_GEN_W-1:0] m_fault_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fault_seq
);

  localparam ROWS = STAGING_BEATS / 2;
  localparam ROW_W = STAGE_AW - 1;
  localparam MAX_PACKET_BEATS = 65;
  localparam JOB_W = SLOT_W + 13 + 21 + 64 + 64 + `VTR_PAGE_W + STAGE_AW;
  localparam FAULT_W = CONN_W + `VTR_GEN_W + `VTR_MSG_SEQ_W;
  localparam [STAGE_AW:0] FULL_SPACE = STAGING_BEATS;

  function [STAGE_AW-1:0] ring_add(input [STAGE_AW-1:0] addr, input [6:0] step);
    reg [  STAGE_AW:0] sum;
    reg [STAGE_AW-1:0] wrapped;
    begin
      sum      = {1'b0, addr} + {{(STAGE_AW - 6) {1'b0}}, step};
      wrapped  = sum[STAGE_AW-1:0] - FULL_SPACE[STAGE_AW-1:0];
      ring_add = (sum >= FULL_SPACE) ? wrapped : sum[STAGE_AW-1:0];
    end
  endfunction

  // SLOT TABLE
  reg  [SLOT_COUNT-1:0] slot_valid_reg;
  reg  [SLOT_COUNT-1:0] slot_header_done_reg;
  reg  [SLOT_COUNT-1:0] slot_issued_reg;
  reg  [SLOT_COUNT-1:0] slot_summed_reg;
  reg  [SLOT_COUNT-1:0] slot_error_reg;
  reg  [           6:0] slot_pending_reg      [0:SLOT_COUNT-1];  // reads not yet returned
  reg  [  STAGE_AW-1:0] slot_base_reg         [0:SLOT_COUNT-1];
  reg  [           6:0] slot_beats_reg        [0:SLOT_COUNT-1];
  reg  [           6:0] slot_header_bytes_reg [0:SLOT_COUNT-1];
  reg  [          12:0] slot_payload_bytes_reg[0:SLOT_COUNT-1];
  reg  [           5:0] slot_align_reg        [0:SLOT_COUNT-1];
  reg  [   FAULT_W-1:0] slot_owner_reg        [0:SLOT_COUNT-1];
  reg  [          31:0] slot_crc_reg          [0:SLOT_COUNT-1];
  reg  [          15:0] slot_udp_reg          [0:SLOT_COUNT-1];
  reg                   slot_rtx_reg          [0:SLOT_COUNT-1];
  reg  [          39:0] slot_ideal_reg        [0:SLOT_COUNT-1];

  reg  [    SLOT_W-1:0] alloc_slot_reg;
  reg  [      SLOT_W:0] slots_used_reg;
  reg  [  STAGE_AW-1:0] alloc_addr_reg;
  reg  [    STAGE_AW:0] free_beats_reg;

  wire [           6:0] pkt_span_low;
  wire [          13:0] pkt_span;
  wire [           6:0] pkt_host_beats;
  wire [           6:0] pkt_beats;
  wire                  job_ready;
  wire                  accept;
  wire [  COOKIE_W-1:0] r_index;
  wire [  STAGE_AW-1:0] r_addr;
  wire                  r_take;

  assign pkt_span = {8'd0, s_pkt_vaddr[5:0]} + {1'b0, s_pkt_payload_bytes} + 14'd63;
  assign pkt_span_low = pkt_span[12:6];
  assign pkt_host_beats = (s_pkt_payload_bytes == 13'd0) ? 7'd0 : pkt_span_low;
  assign pkt_beats = pkt_host_beats;
  assign s_pkt_ready = job_ready &&
      (slots_used_reg < SLOT_COUNT) && (free_beats_reg >= MAX_PACKET_BEATS);
  assign accept = s_pkt_valid && s_pkt_ready;

  // HEADER STORE
  // Header beats are kept per slot outside the staging banks, one copy for
  // each pass, so the banks carry payload only and each pass reads a staged
  // beat once.
  vtr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(1024)
  ) u_sum_header (
      .clk  (clk),
      .rst  (rst),
      .we   (accept),
      .waddr(alloc_slot_reg),
      .wdata(s_pkt_header),
      .re   (sum_header_read),
      .raddr(sum_header_slot),
      .rdata(sum_header_data)
  );

  vtr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(1024)
  ) u_send_header (
      .clk  (clk),
      .rst  (rst),
      .we   (accept),
      .waddr(alloc_slot_reg),
      .wdata(s_pkt_header),
      .re   (send_header_read),
      .raddr(send_header_slot),
      .rdata(send_header_data)
  );

  // READ JOBS
  wire             job_valid;
  wire             job_take;
  wire [JOB_W-1:0] job_data;
  wire             job_push;

  assign job_push = accept && (s_pkt_payload_bytes != 13'd0);

  vtr_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_job_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(job_push),
      .s_ready(job_ready),
      .s_data({
        alloc_slot_reg,
        s_pkt_payload_bytes,
        s_pkt_vaddr,
        s_pkt_paddr,
        s_pkt_paddr_next,
        s_pkt_page,
        alloc_addr_reg
      }),
      .m_valid(job_valid),
      .m_ready(job_take),
      .m_data(job_data),
      .count(),
      .almost_full()
  );

  // READ ENGINE
  reg engine_busy_reg;
  reg [SLOT_W-1:0] engine_slot_reg;
  reg [12:0] engine_left_reg;
  reg [7:0] engine_offset_reg;  // address bits 7:0 of the next read
  reg [63:0] engine_paddr_reg;
  reg [63:0] engine_paddr_next_reg;
  reg [21:0] engine_boundary_reg;  // bytes up to the page boundary
  reg [STAGE_AW-1:0] engine_beat_reg;

  wire [8:0] chunk_room;
  wire [8:0] chunk_bytes;
  wire [8:0] chunk_end;
  wire [2:0] chunk_beats;
  wire [21:0] boundary_after;
  wire issue;

  reg [COOKIE_COUNT-1:0] cookie_busy_reg;
  reg [STAGE_AW-1:0] cookie_beat_reg[0:COOKIE_COUNT-1];
  reg [SLOT_W-1:0] cookie_slot_reg[0:COOKIE_COUNT-1];
  reg [1:0] cookie_count_reg[0:COOKIE_COUNT-1];
  reg [COOKIE_W-1:0] free_cookie;
  reg free_found;

  integer search;
  always @* begin
    free_cookie = {COOKIE_W{1'b0}};
    free_found  = 1'b0;
    for (search = COOKIE_COUNT - 1; search >= 0; search = search - 1) begin
      if (!cookie_busy_reg[search]) begin
        free_cookie = search[COOKIE_W-1:0];
        free_found  = 1'b1;
      end
    end
  end

  assign chunk_room = 9'd256 - {1'b0, engine_offset_reg};
  assign chunk_bytes = ({4'd0, engine_left_reg} < {8'd0, chunk_room}) ? engine_left_reg[8:0] :
      chunk_room;
  assign chunk_end = {1'b0, engine_offset_reg} + chunk_bytes - 9'd1;
  assign chunk_beats = {1'b0, chunk_end[7:6]} - {1'b0, engine_offset_reg[7:6]} + 3'd1;
  assign boundary_after = engine_boundary_reg - {13'd0, chunk_bytes};
  // The read request is held in a register once its cookie is chosen, so
  // the cookie cannot change while the host port holds the request off.
  reg        ar_valid_reg;
  reg [63:0] ar_addr_reg;
  reg [ 8:0] ar_bytes_reg;
  reg [ 7:0] ar_cookie_reg;

  assign issue = engine_busy_reg && free_found && (!ar_valid_reg || m_ar_ready);
  assign m_ar_valid = ar_valid_reg;
  assign m_ar_addr = ar_addr_reg;
  assign m_ar_bytes = ar_bytes_reg;
  assign m_ar_cookie = ar_cookie_reg;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
    end else if (issue) begin
      ar_valid_reg <= 1'b1;
    end else if (m_ar_ready) begin
      ar_valid_reg <= 1'b0;
    end
    if (issue) begin
      ar_addr_reg   <= engine_paddr_reg;
      ar_bytes_reg  <= chunk_bytes;
      ar_cookie_reg <= {{(8 - COOKIE_W) {1'b0}}, free_cookie};
    end
  end

  assign job_take = !engine_busy_reg && job_valid;

  wire [21:0] job_page_mask;
  wire [20:0] job_vaddr;
  assign job_vaddr = job_data[JOB_W-SLOT_W-14-:21];
  assign job_page_mask = (job_data[STAGE_AW+1-:2] == `VTR_PAGE_2M) ? 22'h1FFFFF :
      (job_data[STAGE_AW+1-:2] == `VTR_PAGE_64K) ? 22'h00FFFF : 22'h000FFF;

  always @(posedge clk) begin
    if (rst) begin
      engine_busy_reg <= 1'b0;
    end else if (job_take) begin
      engine_busy_reg <= 1'b1;
    end else if (issue && engine_left_reg == {4'd0, chunk_bytes}) begin
      engine_busy_reg <= 1'b0;
    end
    if (job_take) begin
      engine_slot_reg       <= job_data[JOB_W-1-:SLOT_W];
      engine_left_reg       <= job_data[JOB_W-SLOT_W-1-:13];
      engine_offset_reg     <= job_vaddr[7:0];
      engine_paddr_reg      <= job_data[STAGE_AW+2+64+:64];
      engine_paddr_next_reg <= job_data[STAGE_AW+2+:64];
      engine_boundary_reg   <= job_page_mask - ({1'b0, job_vaddr} & job_page_mask) + 22'd1;
      engine_beat_reg       <= job_data[STAGE_AW-1:0];
    end else if (issue) begin
      engine_left_reg <= engine_left_reg - {4'd0, chunk_bytes};
      engine_offset_reg <= engine_offset_reg + chunk_bytes[7:0];
      engine_paddr_reg    <= (boundary_after == 22'd0) ? engine_paddr_next_reg :
          engine_paddr_reg + {55'd0, chunk_bytes};
      engine_boundary_reg <= (boundary_after == 22'd0) ? 22'h3FFFFF : boundary_after;
      engine_beat_reg <= ring_add(engine_beat_reg, {4'd0, chunk_beats});
    end
  end

  // READ DATA
  wire fault_ready;
  wire fault_push;

  assign r_index = s_r_cookie[COOKIE_W-1:0];
  assign r_addr = ring_add(cookie_beat_reg[r_index], {5'd0, cookie_count_reg[r_index]});
  assign s_r_ready = fault_ready;
  assign r_take = s_r_valid && s_r_ready;
  assign fault_push = r_take && s_r_last && s_r_error && !slot_error_reg[cookie_slot_reg[r_index]];

  always @(posedge clk) begin
    if (rst) begin
      cookie_busy_reg <= {COOKIE_COUNT{1'b0}};
    end else begin
      if (issue) begin
        cookie_busy_reg[free_cookie] <= 1'b1;
      end
      if (r_take && s_r_last) begin
        cookie_busy_reg[r_index] <= 1'b0;
      end
    end
    if (issue) begin
      cookie_beat_reg[free_cookie]  <= engine_beat_reg;
      cookie_slot_reg[free_cookie]  <= engine_slot_reg;
      cookie_count_reg[free_cookie] <= 2'd0;
    end
    if (r_take) begin
      cookie_count_reg[r_index] <= cookie_count_reg[r_index] + 1'b1;
    end
  end

  vtr_fifo #(
      .WIDTH  (FAULT_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_fault_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (fault_push),
      .s_ready    (fault_ready),
      .s_data     (slot_owner_reg[cookie_slot_reg[r_index]]),
      .m_valid    (m_fault_valid),
      .m_ready    (m_fault_ready),
      .m_data     ({m_fault_conn, m_fault_gen, m_fault_seq}),
      .count      (),
      .almost_full()
  );

  // STAGING BANKS
  // The send pass always wins a bank. The checksum pass loses at most one
  // cycle and then runs in the other phase, because both walk addresses in
  // order and so alternate banks.
  wire             send_bank;
  wire             sum_bank;
  wire             send_grant;
  wire             sum_grant;
  wire [      1:0] bank_re;
  wire [ROW_W-1:0] bank_raddr    [0:1];
  wire [      1:0] bank_we;
  wire [ROW_W-1:0] bank_waddr    [0:1];
  wire [    511:0] bank_wdata    [0:1];
  wire [    511:0] bank_rdata    [0:1];
  reg              send_bank_reg;
  reg              sum_bank_reg;

  assign send_bank = send_rd_addr[0];
  assign sum_bank = sum_rd_addr[0];
  assign send_grant = send_rd_valid;
  assign sum_grant = sum_rd_valid && !(send_rd_valid && send_bank == sum_bank);
  assign send_rd_grant = send_grant;
  assign sum_rd_grant = sum_grant;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign bank_re[bank] = !rst && ((send_grant && send_bank == bank) || (sum_grant && sum_bank == bank));
      assign bank_raddr[bank] = (send_grant && send_bank == bank) ? send_rd_addr[STAGE_AW-1:1] :
          sum_rd_addr[STAGE_AW-1:1];
      assign bank_we[bank] = !rst && r_take && r_addr[0] == bank;
      assign bank_waddr[bank] = r_addr[STAGE_AW-1:1];
      assign bank_wdata[bank] = s_r_data;

      vtr_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(512)
      ) u_bank (
          .clk  (clk),
          .rst  (rst),
          .we   (bank_we[bank]),
          .waddr(bank_waddr[bank]),
          .wdata(bank_wdata[bank]),
          .re   (bank_re[bank]),
          .raddr(bank_raddr[bank]),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (send_grant) begin
      send_bank_reg <= send_bank;
    end
    if (sum_grant) begin
      sum_bank_reg <= sum_bank;
    end
  end

  assign send_rd_data = bank_rdata[send_bank_reg];
  assign sum_rd_data  = bank_rdata[sum_bank_reg];

  // SLOT STATE
  integer slot;
  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg       <= {SLOT_COUNT{1'b0}};
      slot_header_done_reg <= {SLOT_COUNT{1'b0}};
      slot_issued_reg      <= {SLOT_COUNT{1'b0}};
      slot_summed_reg      <= {SLOT_COUNT{1'b0}};
      slot_error_reg       <= {SLOT_COUNT{1'b0}};
      alloc_slot_reg       <= {SLOT_W{1'b0}};
      slots_used_reg       <= {(SLOT_W + 1) {1'b0}};
      alloc_addr_reg       <= {STAGE_AW{1'b0}};
      free_beats_reg       <= FULL_SPACE;
    end else begin
      if (accept) begin
        alloc_slot_reg <= alloc_slot_reg + 1'b1;
        alloc_addr_reg <= ring_add(alloc_addr_reg, pkt_beats);
      end
      slots_used_reg <= slots_used_reg + {{SLOT_W{1'b0}}, accept} - {{SLOT_W{1'b0}}, s_free_valid};
      free_beats_reg <= free_beats_reg - (accept ? {{(STAGE_AW - 6) {1'b0}}, pkt_beats} : 0) +
          (s_free_valid ? {{(STAGE_AW - 6) {1'b0}}, slot_beats_reg[s_free_slot]} : 0);
      for (slot = 0; slot < SLOT_COUNT; slot = slot + 1) begin
        if (accept && alloc_slot_reg == slot[SLOT_W-1:0]) begin
          slot_valid_reg[slot]       <= 1'b1;
          slot_header_done_reg[slot] <= 1'b1;
          slot_issued_reg[slot]      <= s_pkt_payload_bytes == 13'd0;
          slot_summed_reg[slot]      <= 1'b0;
          slot_error_reg[slot]       <= 1'b0;
        end else if (s_free_valid && s_free_slot == slot[SLOT_W-1:0]) begin
          slot_valid_reg[slot] <= 1'b0;
        end
        if (issue && engine_slot_reg == slot[SLOT_W-1:0] && engine_left_reg == {4'd0, chunk_bytes}) begin
          slot_issued_reg[slot] <= 1'b1;
        end
        if (s_sum_valid && s_sum_slot == slot[SLOT_W-1:0]) begin
          slot_summed_reg[slot] <= 1'b1;
        end
        if (r_take && s_r_last && s_r_error && cookie_slot_reg[r_index] == slot[SLOT_W-1:0]) begin
          slot_error_reg[slot] <= 1'b1;
        end
      end
    end

    for (slot = 0; slot < SLOT_COUNT; slot = slot + 1) begin
      if (accept && alloc_slot_reg == slot[SLOT_W-1:0]) begin
        slot_pending_reg[slot] <= 7'd0;
      end else begin
        slot_pending_reg[slot] <= slot_pending_reg[slot] +
            {6'd0, issue && engine_slot_reg == slot[SLOT_W-1:0]} -
            {6'd0, r_take && s_r_last && cookie_slot_reg[r_index] == slot[SLOT_W-1:0]};
      end
    end

    if (accept) begin
      slot_base_reg[alloc_slot_reg]          <= alloc_addr_reg;
      slot_beats_reg[alloc_slot_reg]         <= pkt_beats;
      slot_header_bytes_reg[alloc_slot_reg]  <= s_pkt_header_bytes;
      slot_payload_bytes_reg[alloc_slot_reg] <= s_pkt_payload_bytes;
      slot_align_reg[alloc_slot_reg]         <= s_pkt_vaddr[5:0];
      slot_owner_reg[alloc_slot_reg]         <= {s_pkt_conn, s_pkt_gen, s_pkt_seq};
      slot_rtx_reg[alloc_slot_reg]           <= s_pkt_rtx;
      slot_ideal_reg[alloc_slot_reg]         <= s_pkt_ideal;
    end
    if (s_sum_valid) begin
      slot_crc_reg[s_sum_slot] <= s_sum_crc;
      slot_udp_reg[s_sum_slot] <= s_sum_udp;
    end
  end

  // PASS VIEWS
  assign sum_go = slot_valid_reg[sum_ptr] && slot_header_done_reg[sum_ptr] &&
      slot_issued_reg[sum_ptr] && (slot_pending_reg[sum_ptr] == 7'd0) && !slot_summed_reg[sum_ptr];
  assign sum_base = slot_base_reg[sum_ptr];
  assign sum_header_bytes = slot_header_bytes_reg[sum_ptr];
  assign sum_payload_bytes = slot_payload_bytes_reg[sum_ptr];
  assign sum_align = slot_align_reg[sum_ptr];

  assign send_go = slot_valid_reg[send_ptr] && slot_summed_reg[send_ptr];
  assign send_base = slot_base_reg[send_ptr];
  assign send_header_bytes = slot_header_bytes_reg[send_ptr];
  assign send_payload_bytes = slot_payload_bytes_reg[send_ptr];
  assign send_align = slot_align_reg[send_ptr];

  assign result_crc = slot_crc_reg[result_slot];
  assign result_udp = slot_udp_reg[result_slot];
  assign result_error = slot_error_reg[result_slot];
  assign result_rtx = slot_rtx_reg[result_slot];
  assign result_owner = slot_owner_reg[result_slot][FAULT_W-1:`VTR_MSG_SEQ_W];
  assign result_ideal = slot_ideal_reg[result_slot];

endmodule

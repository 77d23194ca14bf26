// Transmit payload check and translation for the packet builder.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_txck #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter XLAT_DEPTH = 32,                 // checks waiting for translation, power of two
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire enable,

    // REQUESTS FROM THE PACKET BUILDER
    input  wire                   s_txck_valid,
    output wire                   s_txck_ready,
    input  wire [     CONN_W-1:0] s_txck_conn,
    input  wire [ `VTR_GEN_W-1:0] s_txck_gen,
    input  wire [ `VTR_KEY_W-1:0] s_txck_key,
    input  wire [`VTR_ADDR_W-1:0] s_txck_vaddr,
    input  wire [           12:0] s_txck_len,
    input  wire                   s_txck_remote,
    output wire                   m_txck_valid,
    input  wire                   m_txck_ready,
    output wire                   m_txck_ok,
    output wire                   m_txck_error,
    output wire [`VTR_ADDR_W-1:0] m_txck_paddr,
    output wire [`VTR_ADDR_W-1:0] m_txck_paddr_next,
    output wire [`VTR_PAGE_W-1:0] m_txck_page,

    // PAGE AFTER EACH CHECKED ACCESS
    output wire                   m_ahead_valid,
    output wire [ `VTR_KEY_W-1:0] m_ahead_key,
    output wire [`VTR_ADDR_W-1:0] m_ahead_vaddr,

    // TABLES
    output wire                       conn_re,
    output wire [         CONN_W-1:0] conn_addr,
    input  wire [`VTR_PLC_CONN_W-1:0] conn_data,
    output wire                       region_re,
    output wire [  `VTR_REGION_W-1:0] region_addr,
    input  wire [ `VTR_PLC_REG_W-1:0] region_data,

    // TRANSLATION CACHE CLIENT
    output wire                        m_look_valid,
    input  wire                        m_look_ready,
    output wire [   `VTR_REGION_W-1:0] m_look_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_look_vpn,
    input  wire                        s_hit_valid,
    input  wire                        s_hit,
    input  wire [`VTR_PLC_FRAME_W-1:0] s_hit_frame,

    // WALKER CLIENT
    output wire                        m_walk_valid,
    input  wire                        m_walk_ready,
    output wire [   `VTR_REGION_W-1:0] m_walk_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_walk_vpn,
    output wire [     `VTR_PAGE_W-1:0] m_walk_page,
    output wire [                63:0] m_walk_base,
    output wire [                57:0] m_walk_table,
    input  wire                        s_done_valid,
    input  wire [   `VTR_REGION_W-1:0] s_done_region,
    input  wire [  `VTR_PLC_VPN_W-1:0] s_done_vpn,
    input  wire                        s_done_ok,
    input  wire                        s_done_error,
    input  wire [`VTR_PLC_FRAME_W-1:0] s_done_frame,

    input wire                     dereg_active,
    input wire [`VTR_REGION_W-1:0] dereg_region
);

  function [`VTR_PLC_VPN_W-1:0] vpn_of(input [63:0] address, input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: vpn_of = {4'd0, address[63:16]};
      `VTR_PAGE_2M:  vpn_of = {9'd0, address[63:21]};
      default:       vpn_of = address[63:12];
    endcase
  endfunction

  function [63:0] mask_of(input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: mask_of = 64'h0000_0000_0000_FFFF;
      `VTR_PAGE_2M:  mask_of = 64'h0000_0000_001F_FFFF;
      default:       mask_of = 64'h0000_0000_0000_0FFF;
    endcase
  endfunction

  // ==========================================================================
  // C1: REGION ENTRY AND KEY CHECKS
  // ==========================================================================

  // The table RAMs answer one cycle after the read. A stalled C1 keeps the
  // answer in its own register, because the RAM output follows later reads.
  reg                        c1_valid_reg;
  reg                        c1_fresh_reg;
  reg  [     `VTR_KEY_W-1:0] c1_key_reg;
  reg  [    `VTR_ADDR_W-1:0] c1_vaddr_reg;
  reg  [               12:0] c1_len_reg;
  reg                        c1_remote_reg;
  reg  [ `VTR_PLC_REG_W-1:0] c1_region_data_reg;
  reg  [`VTR_PLC_CONN_W-1:0] c1_conn_data_reg;
  wire [ `VTR_PLC_REG_W-1:0] c1_region;
  wire [`VTR_PLC_CONN_W-1:0] c1_conn;
  wire [     `VTR_ACC_W-1:0] c1_right;
  wire                       c1_take;
  wire                       c1_advance;
  wire                       c2_take;
  wire                       req_fire;

  assign c1_take = enable && (!c1_valid_reg || c1_advance);
  assign c1_advance = c1_valid_reg && c2_take;
  assign s_txck_ready = c1_take;
  assign req_fire = s_txck_valid && s_txck_ready;
  assign conn_re = req_fire;
  assign conn_addr = s_txck_conn;
  assign region_re = req_fire;
  assign region_addr = s_txck_key[`VTR_KEY_INDEX];
  assign c1_region = c1_fresh_reg ? region_data : c1_region_data_reg;
  assign c1_conn = c1_fresh_reg ? conn_data : c1_conn_data_reg;
  assign c1_right = c1_remote_reg ? (4'd1 << `VTR_ACC_REMOTE_READ) : (4'd1 << `VTR_ACC_LOCAL_READ);

  always @(posedge clk) begin
    if (rst) begin
      c1_valid_reg <= 1'b0;
      c1_fresh_reg <= 1'b0;
    end else begin
      if (c1_take) begin
        c1_valid_reg <= req_fire;
      end
      c1_fresh_reg <= req_fire;
    end
    c1_region_data_reg <= c1_region;
    c1_conn_data_reg   <= c1_conn;
    if (req_fire) begin
      c1_key_reg    <= s_txck_key;
      c1_vaddr_reg  <= s_txck_vaddr;
      c1_len_reg    <= s_txck_len;
      c1_remote_reg <= s_txck_remote;
    end
  end

  // ==========================================================================
  // C2: BOUNDS AND PAGES
  // ==========================================================================

  reg                       c2_valid_reg;
  reg  [   `VTR_ADDR_W-1:0] c2_vaddr_reg;
  reg  [     `VTR_ADDR_W:0] c2_end_reg;
  reg  [   `VTR_ADDR_W-1:0] c2_last_reg;  // last byte
  reg                       c2_empty_reg;
  reg                       c2_fault_reg;
  reg  [ `VTR_REGION_W-1:0] c2_region_reg;
  reg  [    `VTR_KEY_W-1:0] c2_key_reg;
  reg  [`VTR_PLC_REG_W-1:0] c2_entry_reg;
  wire                      c2_advance;
  wire                      c2_bounds_fault;
  wire                      c2_skip;
  wire [`VTR_PLC_VPN_W-1:0] c2_vpn_first;
  wire [`VTR_PLC_VPN_W-1:0] c2_vpn_last;
  wire                      queue_ready;

  assign c2_take = !c2_valid_reg || c2_advance;
  assign c2_advance = c2_valid_reg && queue_ready;
  assign c2_bounds_fault = (c2_vaddr_reg < c2_entry_reg[`VTR_PLC_REG_BASE]) ||
      (c2_end_reg > c2_entry_reg[`VTR_PLC_REG_END]);
  assign c2_skip = c2_empty_reg || c2_fault_reg || c2_bounds_fault;
  assign c2_vpn_first = vpn_of(c2_vaddr_reg, c2_entry_reg[`VTR_PLC_REG_PAGE]);
  assign c2_vpn_last = vpn_of(c2_last_reg, c2_entry_reg[`VTR_PLC_REG_PAGE]);

  always @(posedge clk) begin
    if (rst) begin
      c2_valid_reg <= 1'b0;
    end else if (c2_take) begin
      c2_valid_reg <= c1_advance;
    end
    if (c1_advance) begin
      c2_vaddr_reg <= c1_vaddr_reg;
      c2_end_reg <= {1'b0, c1_vaddr_reg} + {52'd0, c1_len_reg};
      c2_last_reg <= c1_vaddr_reg + {51'd0, c1_len_reg} - 64'd1;
      c2_empty_reg <= (c1_len_reg == 13'd0);
      c2_region_reg <= c1_key_reg[`VTR_KEY_INDEX];
      c2_key_reg <= c1_key_reg;
      c2_entry_reg <= c1_region;
      c2_fault_reg  <= !c1_region[`VTR_PLC_REG_VALID] ||
          (c1_region[`VTR_PLC_REG_KEY] != c1_key_reg) ||
          (c1_region[`VTR_PLC_REG_PD] != c1_conn[`VTR_PLC_CONN_PD]) ||
          ((c1_region[`VTR_PLC_REG_RIGHTS] & c1_right) == 4'd0) ||
          (dereg_active && (c1_key_reg[`VTR_KEY_INDEX] == dereg_region));
    end
  end

  // LOOK-AHEAD
  // Each check names the second page after its last byte. The walker's
  // prefetch answers the next page only inside its page-table line, so a
  // check whose last page opens a line would otherwise wait a whole walk
  // while its neighbours hit, and its packet would leave that much late.
  // The second page is walked a packet earlier than the next page would be,
  // which covers a walk at one 4 KiB packet per page.
  wire [63:0] c2_page_mask;

  assign c2_page_mask  = mask_of(c2_entry_reg[`VTR_PLC_REG_PAGE]);
  assign m_ahead_valid = c2_advance && !c2_skip;
  assign m_ahead_key   = c2_key_reg;
  assign m_ahead_vaddr = (c2_last_reg | c2_page_mask) + c2_page_mask + 64'd2;

  // ==========================================================================
  // TRANSLATION QUEUE AND ANSWER
  // ==========================================================================

  // Checks are answered in request order. A miss holds the answers behind
  // it, while their lookups and walks go on.
  localparam Q_W = `VTR_ADDR_W + `VTR_PAGE_W + 3;

  wire                        queue_valid;
  wire                        queue_pop;
  wire                        queue_ok;
  wire                        queue_error;
  wire [`VTR_PLC_FRAME_W-1:0] queue_frame_first;
  wire [`VTR_PLC_FRAME_W-1:0] queue_frame_last;
  wire [             Q_W-1:0] queue_data;
  wire [     `VTR_ADDR_W-1:0] head_vaddr;
  wire [     `VTR_PAGE_W-1:0] head_page;
  wire                        head_skip;
  wire                        head_empty;
  wire                        head_two;
  wire [                63:0] head_mask;
  wire                        head_ok;

  vtr_plc_xpipe #(
      .DEPTH (XLAT_DEPTH),
      .DATA_W(Q_W)
  ) queue (
      .clk(clk),
      .rst(rst),
      .s_valid(c2_valid_reg),
      .s_ready(queue_ready),
      .s_skip(c2_skip),
      .s_region(c2_region_reg),
      .s_page(c2_entry_reg[`VTR_PLC_REG_PAGE]),
      .s_base(c2_entry_reg[`VTR_PLC_REG_BASE]),
      .s_table(c2_entry_reg[`VTR_PLC_REG_TABLE]),
      .s_vpn_first(c2_vpn_first),
      .s_vpn_last(c2_vpn_last),
      .s_data({
        c2_vaddr_reg,
        c2_entry_reg[`VTR_PLC_REG_PAGE],
        c2_skip,
        c2_empty_reg,
        (c2_vpn_first != c2_vpn_last)
      }),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_ok(queue_ok),
      .m_error(queue_error),
      .m_frame_first(queue_frame_first),
      .m_frame_last(queue_frame_last),
      .m_data(queue_data),
      .m_look_valid(m_look_valid),
      .m_look_ready(m_look_ready),
      .m_look_region(m_look_region),
      .m_look_vpn(m_look_vpn),
      .s_hit_valid(s_hit_valid),
      .s_hit(s_hit),
      .s_hit_frame(s_hit_frame),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_region(m_walk_region),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_page(m_walk_page),
      .m_walk_base(m_walk_base),
      .m_walk_table(m_walk_table),
      .s_done_valid(s_done_valid),
      .s_done_region(s_done_region),
      .s_done_vpn(s_done_vpn),
      .s_done_ok(s_done_ok),
      .s_done_error(s_done_error),
      .s_done_frame(s_done_frame),
      .probe_region(dereg_region),
      .probe_hit(),
      .count()
  );

  assign {head_vaddr, head_page, head_skip, head_empty, head_two} = queue_data;
  assign head_mask = mask_of(head_page);
  assign head_ok = head_skip ? head_empty : queue_ok;

  // ANSWER REGISTER
  reg                   answer_valid_reg;
  reg                   answer_ok_reg;
  reg                   answer_error_reg;
  reg [`VTR_ADDR_W-1:0] answer_paddr_reg;
  reg [`VTR_ADDR_W-1:0] answer_paddr_next_reg;
  reg [`VTR_PAGE_W-1:0] answer_page_reg;

  assign queue_pop = queue_valid && (!answer_valid_reg || m_txck_ready);

  always @(posedge clk) begin
    if (rst) begin
      answer_valid_reg <= 1'b0;
    end else if (queue_pop) begin
      answer_valid_reg <= 1'b1;
    end else if (m_txck_ready) begin
      answer_valid_reg <= 1'b0;
    end
    if (queue_pop) begin
      answer_ok_reg <= head_ok;
      answer_error_reg <= !head_skip && !queue_ok && queue_error;
      answer_page_reg <= head_page;
      answer_paddr_reg <= (head_ok && !head_skip) ?
          (({queue_frame_first, 12'd0} & ~head_mask) | (head_vaddr & head_mask)) : 64'd0;
      answer_paddr_next_reg <= (head_ok && !head_skip && head_two) ?
          ({queue_frame_last, 12'd0} & ~head_mask) : 64'd0;
    end
  end

  assign m_txck_valid      = !rst && answer_valid_reg;
  assign m_txck_ok         = answer_ok_reg;
  assign m_txck_error      = answer_error_reg;
  assign m_txck_paddr      = answer_paddr_reg;
  assign m_txck_paddr_next = answer_paddr_next_reg;
  assign m_txck_page       = answer_page_reg;

  wire [`VTR_GEN_W-1:0] unused_gen;
  assign unused_gen = s_txck_gen;

endmodule

// Page walker of placement, with its miss table and fills for the translation cache.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_walk #(
    parameter WALKS   = 32,  // walks outstanding, power of two, 256 or less
    parameter CLIENTS = 3
) (
    input wire clk,
    input wire rst,
    input wire enable,

    // WALK REQUESTS
    input  wire [               CLIENTS-1:0] s_walk_valid,
    output wire [               CLIENTS-1:0] s_walk_ready,
    input  wire [ CLIENTS*`VTR_REGION_W-1:0] s_walk_region,
    input  wire [CLIENTS*`VTR_PLC_VPN_W-1:0] s_walk_vpn,
    input  wire [   CLIENTS*`VTR_PAGE_W-1:0] s_walk_page,
    input  wire [            CLIENTS*64-1:0] s_walk_base,
    input  wire [            CLIENTS*58-1:0] s_walk_table,

    // WALK RESULTS
    output wire                        m_done_valid,
    output wire [   `VTR_REGION_W-1:0] m_done_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_done_vpn,
    output wire                        m_done_ok,
    output wire                        m_done_error,
    output wire [`VTR_PLC_FRAME_W-1:0] m_done_frame,

    // CACHE FILLS
    output wire                        m_fill_valid,
    output wire [   `VTR_REGION_W-1:0] m_fill_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_fill_vpn,
    output wire [`VTR_PLC_FRAME_W-1:0] m_fill_frame,

    // HOST PORT
    output wire         m_walk_ar_valid,
    input  wire         m_walk_ar_ready,
    output wire [ 63:0] m_walk_ar_addr,
    output wire [  8:0] m_walk_ar_bytes,
    output wire [  7:0] m_walk_ar_cookie,
    input  wire         s_walk_r_valid,
    output wire         s_walk_r_ready,
    input  wire [  7:0] s_walk_r_cookie,
    input  wire [511:0] s_walk_r_data,
    input  wire         s_walk_r_last,
    input  wire         s_walk_r_error,

    // DEREGISTER
    input  wire                     dereg_active,
    input  wire [`VTR_REGION_W-1:0] dereg_region,
    input  wire                     flush,
    output wire                     walk_busy,     // a walk of dereg_region is outstanding

    output wire [WALKS-1:0] walk_pending
);

  // SIZES
  localparam RW = `VTR_REGION_W;
  localparam VW = `VTR_PLC_VPN_W;
  localparam FW = `VTR_PLC_FRAME_W;
  localparam TAG_W = RW + VW;
  localparam WALK_W = (WALKS > 1) ? $clog2(WALKS) : 1;
  localparam CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam SLOTS = 1 << CLIENT_W;
  localparam RECENT = 4;  // fills remembered for walk requests
  localparam RECENT_W = 2;

  function [VW-1:0] vpn_of(input [63:0] address, input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: vpn_of = {4'd0, address[63:16]};
      `VTR_PAGE_2M:  vpn_of = {9'd0, address[63:21]};
      default:       vpn_of = address[63:12];
    endcase
  endfunction

  // CLIENT FIELDS
  // Padded with idle clients up to SLOTS, as the lookup fields of the cache.
  wire [         SLOTS*RW-1:0] walk_region_all;
  wire [         SLOTS*VW-1:0] walk_vpn_all;
  wire [SLOTS*`VTR_PAGE_W-1:0] walk_page_all;
  wire [         SLOTS*64-1:0] walk_base_all;
  wire [         SLOTS*58-1:0] walk_table_all;

  generate
    if (SLOTS > CLIENTS) begin : gen_pad
      assign walk_region_all = {{((SLOTS - CLIENTS) * RW) {1'b0}}, s_walk_region};
      assign walk_vpn_all    = {{((SLOTS - CLIENTS) * VW) {1'b0}}, s_walk_vpn};
      assign walk_page_all   = {{((SLOTS - CLIENTS) * `VTR_PAGE_W) {1'b0}}, s_walk_page};
      assign walk_base_all   = {{((SLOTS - CLIENTS) * 64) {1'b0}}, s_walk_base};
      assign walk_table_all  = {{((SLOTS - CLIENTS) * 58) {1'b0}}, s_walk_table};
    end else begin : gen_exact
      assign walk_region_all = s_walk_region;
      assign walk_vpn_all    = s_walk_vpn;
      assign walk_page_all   = s_walk_page;
      assign walk_base_all   = s_walk_base;
      assign walk_table_all  = s_walk_table;
    end
  endgenerate

  // REQUEST ARBITER
  reg     [ CLIENTS-1:0] walk_grant;
  reg     [CLIENT_W-1:0] walk_client;
  wire                   w0_take;
  integer                c;

  always @* begin
    walk_grant  = {CLIENTS{1'b0}};
    walk_client = {CLIENT_W{1'b0}};
    for (c = CLIENTS - 1; c >= 0; c = c - 1) begin
      if (s_walk_valid[c]) begin
        walk_grant    = {CLIENTS{1'b0}};
        walk_grant[c] = 1'b1;
        walk_client   = c[CLIENT_W-1:0];
      end
    end
    if (!w0_take) begin
      walk_grant = {CLIENTS{1'b0}};
    end
  end

  assign s_walk_ready = walk_grant;

  // W0: entry index, W1: entry address, W2: issue
  reg           w0_valid_reg;
  reg  [RW-1:0] w0_region_reg;
  reg  [VW-1:0] w0_vpn_reg;
  reg  [VW-1:0] w0_base_vpn_reg;
  reg  [  57:0] w0_table_reg;
  reg           w1_valid_reg;
  reg  [RW-1:0] w1_region_reg;
  reg  [VW-1:0] w1_vpn_reg;
  reg  [VW-1:0] w1_index_reg;
  reg  [  57:0] w1_table_reg;
  reg           w2_valid_reg;
  reg  [RW-1:0] w2_region_reg;
  reg  [VW-1:0] w2_vpn_reg;
  reg  [  63:0] w2_addr_reg;
  reg           w2_known_reg;  // filled lately, answered without a read
  reg  [FW-1:0] w2_known_frame_reg;
  wire          w2_done;
  wire          w1_take;
  wire          walk_fire;
  assign w1_take   = !w1_valid_reg || !w2_valid_reg || w2_done;
  assign w0_take   = enable && (!w0_valid_reg || w1_take);
  assign walk_fire = |walk_grant;

  // ENTRY INDEX
  // The index is formed as a carry select, with the upper half ready for
  // either borrow of the lower half. Synthesis builds the whole 52-bit
  // subtract as one ripple chain, which fills the cycle.
  localparam INDEX_LOW_W = VW / 2;
  localparam INDEX_HIGH_W = VW - INDEX_LOW_W;
  wire [INDEX_LOW_W:0] index_low;  // top bit is the borrow
  wire [INDEX_HIGH_W-1:0] index_high;
  wire [INDEX_HIGH_W-1:0] index_high_borrowed;
  wire [VW-1:0] index_next;
  assign index_low = {1'b0, w0_vpn_reg[INDEX_LOW_W-1:0]} - {1'b0, w0_base_vpn_reg[INDEX_LOW_W-1:0]};
  assign index_high = w0_vpn_reg[VW-1:INDEX_LOW_W] - w0_base_vpn_reg[VW-1:INDEX_LOW_W];
  assign index_high_borrowed = w0_vpn_reg[VW-1:INDEX_LOW_W] + ~w0_base_vpn_reg[VW-1:INDEX_LOW_W];
  assign index_next = {
    index_low[INDEX_LOW_W] ? index_high_borrowed : index_high, index_low[INDEX_LOW_W-1:0]
  };

  // ENTRY ADDRESS
  // The table base is 64-byte aligned, so the entry's bits 5:0 are the low
  // index bits and only bits 63:6 are added. The add is a carry select for
  // the same reason as the index.
  localparam TABLE_LOW_W = 29;
  localparam TABLE_HIGH_W = 58 - TABLE_LOW_W;
  wire [57:0] index_lines;
  wire [TABLE_LOW_W:0] entry_low;  // top bit is the carry
  wire [TABLE_HIGH_W-1:0] entry_high;
  wire [TABLE_HIGH_W-1:0] entry_high_carried;
  wire [63:0] entry_next;
  assign index_lines = {9'd0, w1_index_reg[VW-1:3]};
  assign entry_low = {1'b0, w1_table_reg[TABLE_LOW_W-1:0]} + {1'b0, index_lines[TABLE_LOW_W-1:0]};
  assign entry_high = w1_table_reg[57:TABLE_LOW_W] + index_lines[57:TABLE_LOW_W];
  assign entry_high_carried = w1_table_reg[57:TABLE_LOW_W] + index_lines[57:TABLE_LOW_W] +
      {{(TABLE_HIGH_W - 1) {1'b0}}, 1'b1};
  assign entry_next = {
    entry_low[TABLE_LOW_W] ? entry_high_carried : entry_high,
    entry_low[TABLE_LOW_W-1:0],
    w1_index_reg[2:0],
    3'd0
  };

  always @(posedge clk) begin
    if (rst) begin
      w0_valid_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
    end else begin
      if (w0_take) begin
        w0_valid_reg <= walk_fire;
      end
      if (w1_take) begin
        w1_valid_reg <= w0_valid_reg;
      end
      if (!w2_valid_reg || w2_done) begin
        w2_valid_reg <= w1_valid_reg;
      end
    end
    if (w0_take) begin
      w0_region_reg <= walk_region_all[walk_client*RW+:RW];
      w0_vpn_reg <= walk_vpn_all[walk_client*VW+:VW];
      w0_base_vpn_reg <= vpn_of(
          walk_base_all[walk_client*64+:64], walk_page_all[walk_client*`VTR_PAGE_W+:`VTR_PAGE_W]
      );
      w0_table_reg <= walk_table_all[walk_client*58+:58];
    end
    if (w1_take) begin
      w1_region_reg <= w0_region_reg;
      w1_vpn_reg    <= w0_vpn_reg;
      w1_index_reg  <= index_next;
      w1_table_reg  <= w0_table_reg;
    end
    if (!w2_valid_reg || w2_done) begin
      w2_region_reg <= w1_region_reg;
      w2_vpn_reg    <= w1_vpn_reg;
      w2_addr_reg   <= entry_next;
    end
  end

  // MISS TABLE
  reg     [   WALKS-1:0] mshr_valid_reg;
  reg     [   WALKS-1:0] mshr_discard_reg;
  reg     [WALKS*RW-1:0] mshr_region_reg;
  reg     [WALKS*VW-1:0] mshr_vpn_reg;
  reg     [ WALKS*3-1:0] mshr_slot_reg;
  reg                    duplicate;
  reg                    free_found;
  reg     [  WALK_W-1:0] free_index;
  reg                    busy_comb;
  integer                m;

  always @* begin
    duplicate  = 1'b0;
    free_found = 1'b0;
    free_index = {WALK_W{1'b0}};
    busy_comb  = 1'b0;
    for (m = WALKS - 1; m >= 0; m = m - 1) begin
      if (mshr_valid_reg[m] && (mshr_region_reg[m*RW+:RW] == w2_region_reg) &&
          (mshr_vpn_reg[m*VW+:VW] == w2_vpn_reg)) begin
        duplicate = 1'b1;
      end
      if (!mshr_valid_reg[m]) begin
        free_found = 1'b1;
        free_index = m[WALK_W-1:0];
      end
      if (mshr_valid_reg[m] && (mshr_region_reg[m*RW+:RW] == dereg_region)) begin
        busy_comb = 1'b1;
      end
    end
  end

  // A walk for a region being deregistered is answered at once as a fault,
  // because its requester waits for a result. Both local answers wait for a
  // cycle with no result on the broadcast.
  wire w2_refused;
  wire w2_local;
  wire w2_late_hit;
  wire w2_prefetch_hit;
  wire local_fire;
  wire r_fire;
  reg  prefetch_valid_reg;

  assign w2_refused = dereg_active && (w2_region_reg == dereg_region);
  assign w2_local = w2_refused || w2_known_reg;
  assign local_fire = w2_valid_reg && w2_local && !r_fire && !prefetch_valid_reg;
  assign m_walk_ar_valid = !rst && w2_valid_reg && !w2_local && !duplicate && free_found &&
      !w2_late_hit && !w2_prefetch_hit;
  assign m_walk_ar_addr = {w2_addr_reg[63:6], 6'd0};
  assign m_walk_ar_bytes = 9'd64;
  assign m_walk_ar_cookie = {{(8 - WALK_W) {1'b0}}, free_index};
  assign w2_done = (w2_local ? local_fire : (duplicate || (m_walk_ar_valid && m_walk_ar_ready)));
  assign walk_busy = busy_comb;
  assign walk_pending = mshr_valid_reg;

  // RESULTS
  reg  [    RW-1:0] prefetch_region_reg;
  reg  [    VW-1:0] prefetch_vpn_reg;
  reg  [    FW-1:0] prefetch_frame_reg;
  wire [WALK_W-1:0] r_index;
  wire [       2:0] r_slot;
  wire [       2:0] r_next_slot;
  wire [      63:0] r_entry;
  wire [      63:0] r_next_entry;
  wire              r_ok;

  assign s_walk_r_ready = !rst && !prefetch_valid_reg;
  assign r_fire = s_walk_r_valid && s_walk_r_ready;
  assign r_index = s_walk_r_cookie[WALK_W-1:0];
  assign r_slot = mshr_slot_reg[r_index*3+:3];
  assign r_next_slot = r_slot + 3'd1;
  assign r_entry = s_walk_r_data[r_slot*64+:64];
  assign r_next_entry = s_walk_r_data[r_next_slot*64+:64];
  assign r_ok = !s_walk_r_error && !mshr_discard_reg[r_index] && r_entry[`VTR_PTE_PRESENT];

  always @(posedge clk) begin
    if (rst) begin
      mshr_valid_reg     <= {WALKS{1'b0}};
      mshr_discard_reg   <= {WALKS{1'b0}};
      prefetch_valid_reg <= 1'b0;
    end else begin
      if (m_walk_ar_valid && m_walk_ar_ready) begin
        mshr_valid_reg[free_index]   <= 1'b1;
        mshr_discard_reg[free_index] <= 1'b0;
      end
      if (r_fire) begin
        mshr_valid_reg[r_index] <= 1'b0;
      end
      for (m = 0; m < WALKS; m = m + 1) begin
        if (flush && (mshr_region_reg[m*RW+:RW] == dereg_region)) begin
          mshr_discard_reg[m] <= 1'b1;
        end
      end
      prefetch_valid_reg <= r_fire && r_ok && (r_slot != 3'd7) &&
          r_next_entry[`VTR_PTE_PRESENT] && !flush;
    end
    if (m_walk_ar_valid && m_walk_ar_ready) begin
      mshr_region_reg[free_index*RW+:RW] <= w2_region_reg;
      mshr_vpn_reg[free_index*VW+:VW]    <= w2_vpn_reg;
      mshr_slot_reg[free_index*3+:3]     <= w2_addr_reg[5:3];
    end
    prefetch_region_reg <= mshr_region_reg[r_index*RW+:RW];
    prefetch_vpn_reg    <= mshr_vpn_reg[r_index*VW+:VW] + 1'b1;
    prefetch_frame_reg  <= r_next_entry[63:12];
  end

  // FILLS
  // A fill in the flush cycle is dropped, since it may belong to the region.
  wire prefetch_fill;
  wire fill_valid;
  wire [RW-1:0] fill_region;
  wire [VW-1:0] fill_vpn;
  wire [FW-1:0] fill_frame;

  assign prefetch_fill = prefetch_valid_reg && !flush;
  assign fill_valid    = !flush && ((r_fire && r_ok) || prefetch_valid_reg);
  assign fill_region   = prefetch_valid_reg ? prefetch_region_reg : mshr_region_reg[r_index*RW+:RW];
  assign fill_vpn      = prefetch_valid_reg ? prefetch_vpn_reg : mshr_vpn_reg[r_index*VW+:VW];
  assign fill_frame    = prefetch_valid_reg ? prefetch_frame_reg : r_entry[63:12];

  assign m_fill_valid  = fill_valid;
  assign m_fill_region = fill_region;
  assign m_fill_vpn    = fill_vpn;
  assign m_fill_frame  = fill_frame;

  // RECENT FILLS
  // A walk asked for after its lookup missed may find the page filled or
  // prefetched meanwhile. It is answered from the last fills at W2 without a
  // host read. A flush forgets them, since they may belong to the region.
  reg     [      RECENT-1:0] recent_valid_reg;
  reg     [RECENT*TAG_W-1:0] recent_tag_reg;
  reg     [   RECENT*FW-1:0] recent_frame_reg;
  reg     [    RECENT_W-1:0] recent_next_reg;
  reg                        recent_hit;
  reg     [          FW-1:0] recent_frame;
  integer                    r;

  always @(posedge clk) begin
    if (rst || flush) begin
      recent_valid_reg <= {RECENT{1'b0}};
    end else if (fill_valid) begin
      recent_valid_reg[recent_next_reg] <= 1'b1;
    end
    if (rst) begin
      recent_next_reg <= {RECENT_W{1'b0}};
    end else if (fill_valid) begin
      recent_next_reg <= recent_next_reg + 1'b1;
    end
    if (fill_valid) begin
      recent_tag_reg[recent_next_reg*TAG_W+:TAG_W] <= {fill_region, fill_vpn};
      recent_frame_reg[recent_next_reg*FW+:FW]     <= fill_frame;
    end
  end

  // A fill given while a request is at W1 or waits at W2 is not in the list
  // it was compared with, and a returned walk has left the miss table. The
  // newest entry and the prefetch are therefore compared at W2 as well. A
  // match holds the read and is kept, so the request is answered from the
  // list a cycle later, which keeps these compares off the dereg path.
  reg                 recent_new_reg;  // newest entry written last cycle
  reg                 ar_wait_reg;  // read offered last cycle and not taken
  wire [RECENT_W-1:0] recent_newest;
  wire [   TAG_W-1:0] recent_newest_tag;
  wire [      FW-1:0] recent_newest_frame;

  always @(posedge clk) begin
    if (rst || flush) begin
      recent_new_reg <= 1'b0;
    end else begin
      recent_new_reg <= fill_valid;
    end
    if (rst) begin
      ar_wait_reg <= 1'b0;
    end else begin
      ar_wait_reg <= m_walk_ar_valid && !m_walk_ar_ready;
    end
  end

  assign recent_newest = recent_next_reg - 1'b1;
  assign recent_newest_tag = recent_tag_reg[recent_newest*TAG_W+:TAG_W];
  assign recent_newest_frame = recent_frame_reg[recent_newest*FW+:FW];
  // A read already offered stays up until it is taken, as the read channel
  // requires, so a fill that lands while it waits only costs that read.
  assign w2_late_hit = !ar_wait_reg && recent_new_reg &&
      (recent_newest_tag == {w2_region_reg, w2_vpn_reg});
  assign w2_prefetch_hit = !ar_wait_reg && prefetch_valid_reg &&
      ({prefetch_region_reg, prefetch_vpn_reg} == {w2_region_reg, w2_vpn_reg});

  always @* begin
    recent_hit   = 1'b0;
    recent_frame = {FW{1'b0}};
    for (r = 0; r < RECENT; r = r + 1) begin
      if (recent_valid_reg[r] &&
          (recent_tag_reg[r*TAG_W+:TAG_W] == {w1_region_reg, w1_vpn_reg})) begin
        recent_hit   = 1'b1;
        recent_frame = recent_frame_reg[r*FW+:FW];
      end
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      w2_known_reg <= 1'b0;
    end else if (!w2_valid_reg || w2_done) begin
      w2_known_reg <= recent_hit;
    end else if (w2_late_hit || w2_prefetch_hit) begin
      w2_known_reg <= 1'b1;
    end
    if (!w2_valid_reg || w2_done) begin
      w2_known_frame_reg <= recent_frame;
    end else if (w2_prefetch_hit) begin
      w2_known_frame_reg <= prefetch_frame_reg;
    end else if (w2_late_hit) begin
      w2_known_frame_reg <= recent_newest_frame;
    end
  end

  // BROADCAST
  // The prefetch result is broadcast too, so a page that missed just before
  // it lands completes there rather than at its own walk. Every result is
  // held a cycle, so it goes out in the cycle its fill writes the cache, and
  // a lookup granted from then on sees the entry.
  wire          done_valid;
  wire [RW-1:0] done_region;
  wire [VW-1:0] done_vpn;
  wire          done_ok;
  wire          done_error;
  wire [FW-1:0] done_frame;
  reg           out_valid_reg;
  reg  [RW-1:0] out_region_reg;
  reg  [VW-1:0] out_vpn_reg;
  reg           out_ok_reg;
  reg           out_error_reg;
  reg  [FW-1:0] out_frame_reg;

  assign done_valid = r_fire || prefetch_fill || local_fire;
  assign done_region = r_fire ? mshr_region_reg[r_index*RW+:RW] :
                       prefetch_valid_reg ? prefetch_region_reg : w2_region_reg;
  assign done_vpn    = r_fire ? mshr_vpn_reg[r_index*VW+:VW] :
                       prefetch_valid_reg ? prefetch_vpn_reg : w2_vpn_reg;
  assign done_ok = r_fire ? r_ok : (prefetch_valid_reg || !w2_refused);
  assign done_error = r_fire && s_walk_r_error && !mshr_discard_reg[r_index];
  assign done_frame  = r_fire ? r_entry[63:12] :
                       prefetch_valid_reg ? prefetch_frame_reg : w2_known_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= done_valid;
    end
    out_region_reg <= done_region;
    out_vpn_reg    <= done_vpn;
    out_ok_reg     <= done_ok;
    out_error_reg  <= done_error;
    out_frame_reg  <= done_frame;
  end

  assign m_done_valid  = out_valid_reg;
  assign m_done_region = out_region_reg;
  assign m_done_vpn    = out_vpn_reg;
  assign m_done_ok     = out_ok_reg;
  assign m_done_error  = out_error_reg;
  assign m_done_frame  = out_frame_reg;

  wire unused_last;
  assign unused_last = s_walk_r_last;

endmodule

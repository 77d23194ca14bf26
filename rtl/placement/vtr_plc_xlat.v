// Translation cache and page walker of placement.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_xlat #(
    parameter WALKS   = 32,  // walks outstanding, power of two, 256 or less
    parameter CLIENTS = 3    // 0 admission, 1 transmit check, 2 hints
) (
    input wire clk,
    input wire rst,
    input wire enable, // initialization done

    // CACHE LOOKUPS, answered two cycles after the grant
    input  wire [               CLIENTS-1:0] s_look_valid,
    output wire [               CLIENTS-1:0] s_look_ready,
    input  wire [ CLIENTS*`VTR_REGION_W-1:0] s_look_region,
    input  wire [CLIENTS*`VTR_PLC_VPN_W-1:0] s_look_vpn,
    output wire [               CLIENTS-1:0] m_hit_valid,
    output wire                              m_hit,
    output wire [      `VTR_PLC_FRAME_W-1:0] m_hit_frame,

    // WALK REQUESTS
    input  wire [               CLIENTS-1:0] s_walk_valid,
    output wire [               CLIENTS-1:0] s_walk_ready,
    input  wire [ CLIENTS*`VTR_REGION_W-1:0] s_walk_region,
    input  wire [CLIENTS*`VTR_PLC_VPN_W-1:0] s_walk_vpn,
    input  wire [   CLIENTS*`VTR_PAGE_W-1:0] s_walk_page,
    input  wire [            CLIENTS*64-1:0] s_walk_base,
    input  wire [            CLIENTS*58-1:0] s_walk_table,

    // WALK RESULTS, seen by every client
    output wire                        m_done_valid,
    output wire [   `VTR_REGION_W-1:0] m_done_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_done_vpn,
    output wire                        m_done_ok,
    output wire                        m_done_error,   // host error on the walk read
    output wire [`VTR_PLC_FRAME_W-1:0] m_done_frame,

    // HOST PORT WALK CLIENT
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
    output wire                     walk_busy,

    output wire [WALKS-1:0] walk_pending  // walks outstanding, for the checker
);

  // SIZES
  localparam WAYS = 4;
  localparam SETS = `VTR_TLB_ENTRIES / WAYS;
  localparam SET_W = $clog2(SETS);
  localparam RW = `VTR_REGION_W;
  localparam VW = `VTR_PLC_VPN_W;
  localparam FW = `VTR_PLC_FRAME_W;
  localparam TAG_W = RW + VW;
  localparam ENTRY_W = TAG_W + FW;
  localparam WALK_W = (WALKS > 1) ? $clog2(WALKS) : 1;
  localparam CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam SLOTS = 1 << CLIENT_W;  // client fields padded to a power of two

  function [SET_W-1:0] set_of(input [RW-1:0] region, input [VW-1:0] vpn);
    set_of = vpn[SET_W-1:0] ^ region[SET_W-1:0];
  endfunction

  function [VW-1:0] vpn_of(input [63:0] address, input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: vpn_of = {4'd0, address[63:16]};
      `VTR_PAGE_2M:  vpn_of = {9'd0, address[63:21]};
      default:       vpn_of = address[63:12];
    endcase
  endfunction

  // CLIENT FIELDS
  // The request fields are padded with idle clients up to SLOTS, so a grant
  // index of CLIENT_W bits always reads inside them. The padding is never
  // granted, because its valid bits are zero.
  wire [   SLOTS*RW-1:0] look_region_all;
  wire [   SLOTS*VW-1:0] look_vpn_all;
  wire [   SLOTS*RW-1:0] walk_region_all;
  wire [   SLOTS*VW-1:0] walk_vpn_all;
  wire [SLOTS*`VTR_PAGE_W-1:0] walk_page_all;
  wire [   SLOTS*64-1:0] walk_base_all;
  wire [   SLOTS*58-1:0] walk_table_all;

  generate
    if (SLOTS > CLIENTS) begin : gen_pad
      assign look_region_all = {{((SLOTS - CLIENTS) * RW) {1'b0}}, s_look_region};
      assign look_vpn_all    = {{((SLOTS - CLIENTS) * VW) {1'b0}}, s_look_vpn};
      assign walk_region_all = {{((SLOTS - CLIENTS) * RW) {1'b0}}, s_walk_region};
      assign walk_vpn_all    = {{((SLOTS - CLIENTS) * VW) {1'b0}}, s_walk_vpn};
      assign walk_page_all   = {{((SLOTS - CLIENTS) * `VTR_PAGE_W) {1'b0}}, s_walk_page};
      assign walk_base_all   = {{((SLOTS - CLIENTS) * 64) {1'b0}}, s_walk_base};
      assign walk_table_all  = {{((SLOTS - CLIENTS) * 58) {1'b0}}, s_walk_table};
    end else begin : gen_exact
      assign look_region_all = s_look_region;
      assign look_vpn_all    = s_look_vpn;
      assign walk_region_all = s_walk_region;
      assign walk_vpn_all    = s_walk_vpn;
      assign walk_page_all   = s_walk_page;
      assign walk_base_all   = s_walk_base;
      assign walk_table_all  = s_walk_table;
    end
  endgenerate

  // ==========================================================================
  // TRANSLATION CACHE
  // ==========================================================================

  // DEREGISTER SWEEP
  // A deregister reads every set once and clears the ways that hold the
  // region, so other regions keep their entries. Lookups wait the 64 cycles.
  reg             sweep_active_reg;
  reg [SET_W-1:0] sweep_set_reg;
  reg             sweep_check_reg;
  reg [SET_W-1:0] sweep_check_set_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_active_reg <= 1'b0;
      sweep_check_reg  <= 1'b0;
    end else begin
      sweep_check_reg <= sweep_active_reg;
      if (flush) begin
        sweep_active_reg <= 1'b1;
      end else if (sweep_active_reg && (&sweep_set_reg)) begin
        sweep_active_reg <= 1'b0;
      end
    end
    sweep_set_reg       <= flush ? {SET_W{1'b0}} : sweep_set_reg + {{(SET_W - 1) {1'b0}}, 1'b1};
    sweep_check_set_reg <= sweep_set_reg;
  end

  // LOOKUP ARBITER
  reg     [ CLIENTS-1:0] look_grant;
  reg     [CLIENT_W-1:0] look_client;
  integer                c;

  always @* begin
    look_grant  = {CLIENTS{1'b0}};
    look_client = {CLIENT_W{1'b0}};
    for (c = CLIENTS - 1; c >= 0; c = c - 1) begin
      if (s_look_valid[c]) begin
        look_grant = {CLIENTS{1'b0}};
        look_grant[c] = 1'b1;
        look_client = c[CLIENT_W-1:0];
      end
    end
    if (!enable || sweep_active_reg) begin
      look_grant = {CLIENTS{1'b0}};
    end
  end

  assign s_look_ready = look_grant;

  wire          look_fire;
  wire [RW-1:0] look_region;
  wire [VW-1:0] look_vpn;

  assign look_fire   = |look_grant;
  assign look_region = look_region_all[look_client*RW+:RW];
  assign look_vpn    = look_vpn_all[look_client*VW+:VW];

  // L1: ways read
  wire                fill_valid;
  wire [      RW-1:0] fill_region;
  wire [      VW-1:0] fill_vpn;
  wire [      FW-1:0] fill_frame;
  wire [   SET_W-1:0] fill_set;
  reg                 l1_valid_reg;
  reg  [CLIENT_W-1:0] l1_client_reg;
  reg  [      RW-1:0] l1_region_reg;
  reg  [      VW-1:0] l1_vpn_reg;
  reg  [   SET_W-1:0] l1_set_reg;
  reg                 l1_clash_reg;  // a fill wrote the set while it was read

  always @(posedge clk) begin
    if (rst) begin
      l1_valid_reg <= 1'b0;
    end else begin
      l1_valid_reg <= look_fire;
    end
    l1_client_reg <= look_client;
    l1_region_reg <= look_region;
    l1_vpn_reg    <= look_vpn;
    l1_set_reg    <= set_of(look_region, look_vpn);
    l1_clash_reg  <= fill_valid && (fill_set == set_of(look_region, look_vpn));
  end

  // Valid bits stay in flops, so a flush clears the cache in one cycle.
  reg     [`VTR_TLB_ENTRIES-1:0] way_valid_reg;
  wire    [    WAYS*ENTRY_W-1:0] way_rdata;
  reg     [            WAYS-1:0] fill_way;
  reg     [                 1:0] victim_reg;
  integer                        w;

  assign fill_set = set_of(fill_region, fill_vpn);

  always @* begin
    fill_way = {WAYS{1'b0}};
    fill_way[victim_reg] = 1'b1;
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (!way_valid_reg[fill_set*WAYS+w]) begin
        fill_way    = {WAYS{1'b0}};
        fill_way[w] = 1'b1;
      end
    end
  end

  // A fill and a sweep clear of one set in the same cycle both apply, so the
  // fill may be lost, which only costs a later walk.
  reg [WAYS-1:0] sweep_clear;

  always @* begin
    sweep_clear = {WAYS{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      sweep_clear[w] = sweep_check_reg && (way_rdata[w*ENTRY_W+FW+VW+:RW] == dereg_region);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      way_valid_reg <= {`VTR_TLB_ENTRIES{1'b0}};
      victim_reg    <= 2'd0;
    end else begin
      if (fill_valid) begin
        way_valid_reg[fill_set*WAYS+:WAYS] <= way_valid_reg[fill_set*WAYS+:WAYS] | fill_way;
        victim_reg <= victim_reg + 1'b1;
      end
      if (sweep_check_reg) begin
        way_valid_reg[sweep_check_set_reg*WAYS+:WAYS] <=
            (way_valid_reg[sweep_check_set_reg*WAYS+:WAYS] |
             ((fill_valid && (fill_set == sweep_check_set_reg)) ? fill_way : {WAYS{1'b0}})) &
            ~sweep_clear;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_way
      vtr_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(ENTRY_W)
      ) way_ram (
          .clk  (clk),
          .rst  (rst),
          .we   (fill_valid && fill_way[g]),
          .waddr(fill_set),
          .wdata({fill_region, fill_vpn, fill_frame}),
          .re   (look_fire || sweep_active_reg),
          .raddr(sweep_active_reg ? sweep_set_reg : set_of(look_region, look_vpn)),
          .rdata(way_rdata[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // L2: compare and answer
  reg                hit_comb;
  reg [      FW-1:0] frame_comb;
  reg                l2_valid_reg;
  reg [CLIENT_W-1:0] l2_client_reg;
  reg                l2_hit_reg;
  reg [      FW-1:0] l2_frame_reg;

  always @* begin
    hit_comb   = 1'b0;
    frame_comb = {FW{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (way_valid_reg[l1_set_reg*WAYS+w] &&
          (way_rdata[w*ENTRY_W+FW+:TAG_W] == {l1_region_reg, l1_vpn_reg})) begin
        hit_comb   = 1'b1;
        frame_comb = way_rdata[w*ENTRY_W+:FW];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      l2_valid_reg <= 1'b0;
    end else begin
      l2_valid_reg <= l1_valid_reg;
    end
    l2_client_reg <= l1_client_reg;
    l2_hit_reg    <= hit_comb && !flush && !l1_clash_reg;
    l2_frame_reg  <= frame_comb;
  end

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : gen_hit
      assign m_hit_valid[g] = l2_valid_reg && (l2_client_reg == g);
    end
  endgenerate
  assign m_hit       = l2_hit_reg;
  assign m_hit_frame = l2_frame_reg;

  // ==========================================================================
  // PAGE WALKER
  // ==========================================================================

  // REQUEST ARBITER
  reg  [ CLIENTS-1:0] walk_grant;
  reg  [CLIENT_W-1:0] walk_client;
  wire                w0_take;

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
  // because its requester waits for a result.
  wire w2_refused;
  wire refuse_fire;
  wire r_fire;

  assign w2_refused = dereg_active && (w2_region_reg == dereg_region);
  assign refuse_fire = w2_valid_reg && w2_refused && !r_fire;
  assign m_walk_ar_valid = !rst && w2_valid_reg && !w2_refused && !duplicate && free_found;
  assign m_walk_ar_addr = {w2_addr_reg[63:6], 6'd0};
  assign m_walk_ar_bytes = 9'd64;
  assign m_walk_ar_cookie = {{(8 - WALK_W) {1'b0}}, free_index};
  assign w2_done = (w2_refused ? refuse_fire : (duplicate || (m_walk_ar_valid && m_walk_ar_ready)));
  assign walk_busy = busy_comb || sweep_active_reg || sweep_check_reg;
  assign walk_pending = mshr_valid_reg;

  // RESULTS
  reg               prefetch_valid_reg;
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

  // A fill in the flush cycle is dropped, since it may belong to the region.
  assign fill_valid    = !flush && ((r_fire && r_ok) || prefetch_valid_reg);
  assign fill_region   = prefetch_valid_reg ? prefetch_region_reg : mshr_region_reg[r_index*RW+:RW];
  assign fill_vpn      = prefetch_valid_reg ? prefetch_vpn_reg : mshr_vpn_reg[r_index*VW+:VW];
  assign fill_frame    = prefetch_valid_reg ? prefetch_frame_reg : r_entry[63:12];

  assign m_done_valid  = r_fire || refuse_fire;
  assign m_done_region = r_fire ? mshr_region_reg[r_index*RW+:RW] : w2_region_reg;
  assign m_done_vpn    = r_fire ? mshr_vpn_reg[r_index*VW+:VW] : w2_vpn_reg;
  assign m_done_ok     = r_fire && r_ok;
  assign m_done_error  = r_fire && s_walk_r_error && !mshr_discard_reg[r_index];
  assign m_done_frame  = r_entry[63:12];

  wire unused_last;
  assign unused_last = s_walk_r_last;

endmodule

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
  localparam CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam SLOTS = 1 << CLIENT_W;  // client fields padded to a power of two

  function [SET_W-1:0] set_of(input [RW-1:0] region, input [VW-1:0] vpn);
    set_of = vpn[SET_W-1:0] ^ region[SET_W-1:0];
  endfunction

  // CLIENT FIELDS
  // The request fields are padded with idle clients up to SLOTS, so a grant
  // index of CLIENT_W bits always reads inside them. The padding is never
  // granted, because its valid bits are zero.
  wire [SLOTS*RW-1:0] look_region_all;
  wire [SLOTS*VW-1:0] look_vpn_all;

  generate
    if (SLOTS > CLIENTS) begin : gen_pad
      assign look_region_all = {{((SLOTS - CLIENTS) * RW) {1'b0}}, s_look_region};
      assign look_vpn_all    = {{((SLOTS - CLIENTS) * VW) {1'b0}}, s_look_vpn};
    end else begin : gen_exact
      assign look_region_all = s_look_region;
      assign look_vpn_all    = s_look_vpn;
    end
  endgenerate

  // ==========================================================================
  // TRANSLATION CACHE
  // ==========================================================================

  // FILL STAGE
  // A fill is written one cycle after the walker gives it. The way is chosen
  // from a short tag of each way kept in flops, so the fill does not need the
  // read port. Valid ways of a set never share a short tag, so a fill whose
  // short tag matches a way rewrites it, and a cached page is never filled
  // twice. A fill that matches a different page evicts it.
  localparam SHORT_W = 8;

  wire          fill_valid;
  wire [RW-1:0] fill_region;
  wire [VW-1:0] fill_vpn;
  wire [FW-1:0] fill_frame;
  wire          walk_region_busy;  // a walk of the region is outstanding
  reg           fq_valid_reg;
  reg  [RW-1:0] fq_region_reg;
  reg  [VW-1:0] fq_vpn_reg;
  reg  [FW-1:0] fq_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      fq_valid_reg <= 1'b0;
    end else begin
      fq_valid_reg <= fill_valid;
    end
    fq_region_reg <= fill_region;
    fq_vpn_reg    <= fill_vpn;
    fq_frame_reg  <= fill_frame;
  end

  reg     [        `VTR_TLB_ENTRIES-1:0] way_valid_reg;
  reg     [`VTR_TLB_ENTRIES*SHORT_W-1:0] short_reg;
  wire    [                   SET_W-1:0] fill_set;
  wire    [                 SHORT_W-1:0] fill_short;
  wire    [                    WAYS-1:0] fill_set_valid;
  wire    [                    WAYS-1:0] victim_way;
  wire                                   fill_write;
  reg     [                    WAYS-1:0] short_match;
  reg     [                    WAYS-1:0] fill_way;
  integer                                w;

  // A fill in the flush cycle is dropped, since it may belong to the region.
  assign fill_set       = set_of(fq_region_reg, fq_vpn_reg);
  assign fill_short     = fq_vpn_reg[SET_W+:SHORT_W] ^ fq_region_reg[SHORT_W-1:0];
  assign fill_set_valid = way_valid_reg[fill_set*WAYS+:WAYS];
  assign fill_write     = fq_valid_reg && !flush;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      short_match[w] = fill_set_valid[w] &&
          (short_reg[(fill_set*WAYS+w)*SHORT_W+:SHORT_W] == fill_short);
    end
    fill_way = victim_way;
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (!fill_set_valid[w]) begin
        fill_way    = {WAYS{1'b0}};
        fill_way[w] = 1'b1;
      end
    end
    if (|short_match) begin
      fill_way = short_match;
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      if (fill_write && fill_way[w]) begin
        short_reg[(fill_set*WAYS+w)*SHORT_W+:SHORT_W] <= fill_short;
      end
    end
  end

  // DEREGISTER SWEEP
  // A deregister reads every set once and clears the ways that hold the
  // region, so other regions keep their entries. Lookups wait the 64 cycles.
  reg             sweep_active_reg;
  reg [SET_W-1:0] sweep_set_reg;
  reg             sweep_check_reg;  // the set read is at L1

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
    sweep_set_reg <= flush ? {SET_W{1'b0}} : sweep_set_reg + {{(SET_W - 1) {1'b0}}, 1'b1};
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
  reg                l1_valid_reg;
  reg [CLIENT_W-1:0] l1_client_reg;
  reg [      RW-1:0] l1_region_reg;
  reg [      VW-1:0] l1_vpn_reg;
  reg [   SET_W-1:0] l1_set_reg;

  always @(posedge clk) begin
    if (rst) begin
      l1_valid_reg <= 1'b0;
    end else begin
      l1_valid_reg <= look_fire;
    end
    l1_client_reg <= look_client;
    l1_region_reg <= look_region;
    l1_vpn_reg    <= look_vpn;
    l1_set_reg    <= sweep_active_reg ? sweep_set_reg : set_of(look_region, look_vpn);
  end

  wire [WAYS*ENTRY_W-1:0] way_rdata;
  wire [        WAYS-1:0] set_valid;

  assign set_valid = way_valid_reg[l1_set_reg*WAYS+:WAYS];

  // WRITE FORWARD
  // The ways return the old entry when the set is written in the read cycle,
  // so the entry written then replaces the way's data at L1.
  reg                    wf_valid_reg;
  reg [       SET_W-1:0] wf_set_reg;
  reg [        WAYS-1:0] wf_way_reg;
  reg [     ENTRY_W-1:0] wf_entry_reg;
  reg [WAYS*ENTRY_W-1:0] entry;
  reg [        WAYS-1:0] match;

  always @(posedge clk) begin
    if (rst) begin
      wf_valid_reg <= 1'b0;
    end else begin
      wf_valid_reg <= fill_write;
    end
    wf_set_reg   <= fill_set;
    wf_way_reg   <= fill_way;
    wf_entry_reg <= {fq_region_reg, fq_vpn_reg, fq_frame_reg};
  end

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      entry[w*ENTRY_W+:ENTRY_W] = (wf_valid_reg && wf_way_reg[w] && (wf_set_reg == l1_set_reg)) ?
          wf_entry_reg : way_rdata[w*ENTRY_W+:ENTRY_W];
      match[w] = set_valid[w] && (entry[w*ENTRY_W+FW+:TAG_W] == {l1_region_reg, l1_vpn_reg});
    end
  end

  // VICTIM ORDER
  // Hits and fills both count as uses.
  vtr_plc_xlat_lru #(
      .SETS(SETS)
  ) lru (
      .clk       (clk),
      .rst       (rst),
      .fill      (fill_write),
      .fill_set  (fill_set),
      .fill_way  (fill_way),
      .hit       (l1_valid_reg && (|match)),
      .hit_set   (l1_set_reg),
      .hit_way   (match),
      .victim_way(victim_way)
  );

  // VALID BITS
  // A fill and a sweep clear of one set in the same cycle both apply, so the
  // fill may be lost, which only costs a later walk.
  reg [WAYS-1:0] sweep_clear;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      sweep_clear[w] = sweep_check_reg && (entry[w*ENTRY_W+FW+VW+:RW] == dereg_region);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      way_valid_reg <= {`VTR_TLB_ENTRIES{1'b0}};
    end else begin
      if (fill_write) begin
        way_valid_reg[fill_set*WAYS+:WAYS] <= fill_set_valid | fill_way;
      end
      if (sweep_check_reg) begin
        way_valid_reg[l1_set_reg*WAYS+:WAYS] <=
            (set_valid | ((fill_write && (fill_set == l1_set_reg)) ? fill_way : {WAYS{1'b0}})) &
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
          .we   (fill_write && fill_way[g]),
          .waddr(fill_set),
          .wdata({fq_region_reg, fq_vpn_reg, fq_frame_reg}),
          .re   (look_fire || sweep_active_reg),
          .raddr(sweep_active_reg ? sweep_set_reg : set_of(look_region, look_vpn)),
          .rdata(way_rdata[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // L2: answer
  reg                hit_comb;
  reg [      FW-1:0] frame_comb;
  reg                l2_valid_reg;
  reg [CLIENT_W-1:0] l2_client_reg;
  reg                l2_hit_reg;
  reg [      FW-1:0] l2_frame_reg;

  always @* begin
    hit_comb   = |match;
    frame_comb = {FW{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (match[w]) begin
        frame_comb = entry[w*ENTRY_W+:FW];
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
    l2_hit_reg    <= hit_comb && !flush;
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

  vtr_plc_walk #(
      .WALKS  (WALKS),
      .CLIENTS(CLIENTS)
  ) walk (
      .clk             (clk),
      .rst             (rst),
      .enable          (enable),
      .s_walk_valid    (s_walk_valid),
      .s_walk_ready    (s_walk_ready),
      .s_walk_region   (s_walk_region),
      .s_walk_vpn      (s_walk_vpn),
      .s_walk_page     (s_walk_page),
      .s_walk_base     (s_walk_base),
      .s_walk_table    (s_walk_table),
      .m_done_valid    (m_done_valid),
      .m_done_region   (m_done_region),
      .m_done_vpn      (m_done_vpn),
      .m_done_ok       (m_done_ok),
      .m_done_error    (m_done_error),
      .m_done_frame    (m_done_frame),
      .m_fill_valid    (fill_valid),
      .m_fill_region   (fill_region),
      .m_fill_vpn      (fill_vpn),
      .m_fill_frame    (fill_frame),
      .m_walk_ar_valid (m_walk_ar_valid),
      .m_walk_ar_ready (m_walk_ar_ready),
      .m_walk_ar_addr  (m_walk_ar_addr),
      .m_walk_ar_bytes (m_walk_ar_bytes),
      .m_walk_ar_cookie(m_walk_ar_cookie),
      .s_walk_r_valid  (s_walk_r_valid),
      .s_walk_r_ready  (s_walk_r_ready),
      .s_walk_r_cookie (s_walk_r_cookie),
      .s_walk_r_data   (s_walk_r_data),
      .s_walk_r_last   (s_walk_r_last),
      .s_walk_r_error  (s_walk_r_error),
      .dereg_active    (dereg_active),
      .dereg_region    (dereg_region),
      .flush           (flush),
      .walk_busy       (walk_region_busy),
      .walk_pending    (walk_pending)
  );

  assign walk_busy = walk_region_busy || sweep_active_reg || sweep_check_reg;

endmodule

// Pipelined translation of the first and last page of several accesses, answered in order.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_xpipe #(
    parameter DEPTH  = 4,             // accesses in flight, power of two, 2 or more
    parameter DATA_W = 1,             // requester fields carried with each access
    parameter PTR_W  = $clog2(DEPTH)  // derived
) (
    input wire clk,
    input wire rst,

    // ACCESSES
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire                      s_skip,       // nothing to translate
    input  wire [ `VTR_REGION_W-1:0] s_region,
    input  wire [   `VTR_PAGE_W-1:0] s_page,
    input  wire [              63:0] s_base,
    input  wire [              57:0] s_table,
    input  wire [`VTR_PLC_VPN_W-1:0] s_vpn_first,
    input  wire [`VTR_PLC_VPN_W-1:0] s_vpn_last,
    input  wire [        DATA_W-1:0] s_data,

    // RESULTS, in access order
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire                        m_ok,
    output wire                        m_error,        // a walk returned a host error
    output wire [`VTR_PLC_FRAME_W-1:0] m_frame_first,
    output wire [`VTR_PLC_FRAME_W-1:0] m_frame_last,
    output wire [          DATA_W-1:0] m_data,

    // CACHE CLIENT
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

    // REGION PROBE, for the deregister drain
    input  wire [`VTR_REGION_W-1:0] probe_region,
    output wire                     probe_hit,

    output wire [PTR_W:0] count  // accesses held, for the checker
);

  // SIZES
  localparam RW = `VTR_REGION_W;
  localparam VW = `VTR_PLC_VPN_W;
  localparam FW = `VTR_PLC_FRAME_W;
  localparam PAGES = 2 * DEPTH;  // page p of slot s is entry 2s + p
  localparam PAGE_IDX_W = PTR_W + 1;
  localparam [PTR_W:0] FULL_COUNT = DEPTH;

  // SLOTS
  reg  [         RW-1:0] region_mem                                           [0:DEPTH-1];
  reg  [`VTR_PAGE_W-1:0] page_mem                                             [0:DEPTH-1];
  reg  [           63:0] base_mem                                             [0:DEPTH-1];
  reg  [           57:0] table_mem                                            [0:DEPTH-1];
  reg  [         VW-1:0] vpn_mem                                              [0:PAGES-1];
  reg  [         FW-1:0] frame_mem                                            [0:PAGES-1];
  reg  [     DATA_W-1:0] data_mem                                             [0:DEPTH-1];
  reg  [      DEPTH-1:0] skip_reg;
  reg  [      DEPTH-1:0] two_reg;
  reg  [      PAGES-1:0] done_reg;
  reg  [      PAGES-1:0] ok_reg;
  reg  [      PAGES-1:0] error_reg;
  reg  [      PAGES-1:0] need_walk_reg;
  reg  [      PAGES-1:0] watch_reg;  // taking walk broadcasts
  reg  [      DEPTH-1:0] live_reg;

  reg  [        PTR_W:0] head_reg;
  reg  [        PTR_W:0] tail_reg;
  reg  [        PTR_W:0] issue_reg;
  reg                    issue_last_reg;  // issuing the last page of the slot

  wire [      PTR_W-1:0] head;
  wire [      PTR_W-1:0] tail;
  wire [      PTR_W-1:0] issue;
  wire                   push;
  wire                   pop;

  assign head = head_reg[PTR_W-1:0];
  assign tail = tail_reg[PTR_W-1:0];
  assign issue = issue_reg[PTR_W-1:0];
  assign count = tail_reg - head_reg;
  assign s_ready = !rst && (count != FULL_COUNT);
  assign push = s_valid && s_ready;

  // LOOKUP ISSUE
  // Pages are looked up in access order, one a cycle. A page that is already
  // translated, and every page of a skipped access, takes no lookup. When
  // every held access has been issued, the first page of an arriving access
  // is looked up straight from the request, which saves a cycle of latency.
  wire                  issue_pending;
  wire                  issue_bypass;
  wire [PAGE_IDX_W-1:0] issue_entry;
  wire                  issue_needless;
  wire                  issue_two;
  wire                  issue_step;
  wire                  issue_at_head;

  assign issue_pending = (issue_reg != tail_reg);
  assign issue_bypass = !issue_pending && push && !s_skip;
  assign issue_entry = {issue, issue_last_reg};
  assign issue_needless = skip_reg[issue] || done_reg[issue_entry];
  assign issue_two = issue_pending ? (two_reg[issue] && !skip_reg[issue]) :
      (s_vpn_first != s_vpn_last);
  assign issue_step = issue_pending ? (issue_needless || m_look_ready) :
      (issue_bypass && m_look_ready);
  assign issue_at_head = (issue_reg == head_reg);

  assign m_look_valid = !rst && (issue_pending ? !issue_needless : issue_bypass);
  assign m_look_region = issue_pending ? region_mem[issue] : s_region;
  assign m_look_vpn = issue_pending ? vpn_mem[issue_entry] : s_vpn_first;

  // Lookups are answered two cycles after the grant. A tag whose slot is
  // released meanwhile is dropped, because the slot may be taken again.
  reg                   tag1_valid_reg;
  reg  [PAGE_IDX_W-1:0] tag1_entry_reg;
  reg                   tag2_valid_reg;
  reg  [PAGE_IDX_W-1:0] tag2_entry_reg;
  wire                  look_fire;
  wire                  answer;
  wire [     PTR_W-1:0] answer_slot;

  assign look_fire = m_look_valid && m_look_ready;
  assign answer = tag2_valid_reg && s_hit_valid;
  assign answer_slot = tag2_entry_reg[PAGE_IDX_W-1:1];

  always @(posedge clk) begin
    if (rst) begin
      tag1_valid_reg <= 1'b0;
      tag2_valid_reg <= 1'b0;
    end else begin
      tag1_valid_reg <= look_fire && !(pop && (issue == head));
      tag2_valid_reg <= tag1_valid_reg && !(pop && (tag1_entry_reg[PAGE_IDX_W-1:1] == head));
    end
    tag1_entry_reg <= issue_entry;
    tag2_entry_reg <= tag1_entry_reg;
  end

  // WALK ISSUE
  // Missed pages ask for a walk, lowest entry first. The walker drops a
  // request for a page it is already walking, and its broadcast answers both.
  reg                      walk_found;
  reg     [PAGE_IDX_W-1:0] walk_entry;
  integer                  e;

  always @* begin
    walk_found = 1'b0;
    walk_entry = {PAGE_IDX_W{1'b0}};
    for (e = PAGES - 1; e >= 0; e = e - 1) begin
      if (need_walk_reg[e]) begin
        walk_found = 1'b1;
        walk_entry = e[PAGE_IDX_W-1:0];
      end
    end
  end

  assign m_walk_valid = !rst && walk_found;
  assign m_walk_region = region_mem[walk_entry[PAGE_IDX_W-1:1]];
  assign m_walk_vpn = vpn_mem[walk_entry];
  assign m_walk_page = page_mem[walk_entry[PAGE_IDX_W-1:1]];
  assign m_walk_base = base_mem[walk_entry[PAGE_IDX_W-1:1]];
  assign m_walk_table = table_mem[walk_entry[PAGE_IDX_W-1:1]];

  // BROADCAST MATCH
  // A page takes any walk result for it from the push on, so a walk that
  // ends between the lookup and the walk request is never missed.
  wire    [PAGES-1:0] caught;
  integer             p;
  genvar g;

  generate
    for (g = 0; g < PAGES; g = g + 1) begin : gen_catch
      assign caught[g] = s_done_valid && watch_reg[g] && !done_reg[g] &&
          (region_mem[g/2] == s_done_region) && (vpn_mem[g] == s_done_vpn);
    end
  endgenerate

  // REGION PROBE
  wire [DEPTH-1:0] probe_match;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : gen_probe
      assign probe_match[g] = live_reg[g] && (region_mem[g] == probe_region);
    end
  endgenerate

  assign probe_hit = |probe_match;

  // HEAD
  // A cache hit that completes the head is used in the cycle it arrives.
  wire [PAGE_IDX_W-1:0] head_first;
  wire [PAGE_IDX_W-1:0] head_last;
  wire                  head_held;
  wire                  head_complete;
  wire                  head_hit;
  wire                  hit_first;  // the hit completes the head with its first page
  wire                  hit_last;  // the hit completes the head with its last page
  wire                  ok_first;
  wire                  ok_last;
  wire                  error_first;
  wire                  error_last;

  assign head_first = {head, 1'b0};
  assign head_last = {head, 1'b1};
  assign head_held = (head_reg != tail_reg);
  assign head_complete = done_reg[head_first] &&
      (!two_reg[head] || done_reg[head_last] || !ok_reg[head_first]);
  assign head_hit = answer && s_hit && head_held && (answer_slot == head) &&
      !done_reg[tag2_entry_reg];
  assign hit_first = head_hit && !tag2_entry_reg[0] && (!two_reg[head] || done_reg[head_last]);
  assign hit_last = head_hit && tag2_entry_reg[0] && done_reg[head_first] && ok_reg[head_first];
  assign ok_first = hit_first || ok_reg[head_first];
  assign ok_last = hit_last || ok_reg[head_last];
  assign error_first = !hit_first && error_reg[head_first];
  assign error_last = !hit_last && error_reg[head_last];

  assign m_valid = !rst && head_held && (head_complete || hit_first || hit_last);
  assign pop = m_valid && m_ready;
  assign m_ok = ok_first && (!two_reg[head] || ok_last);
  assign m_error = !ok_first ? error_first : (two_reg[head] && error_last);
  assign m_frame_first = hit_first ? s_hit_frame : frame_mem[head_first];
  assign m_frame_last = !two_reg[head] ? m_frame_first :
      (hit_last ? s_hit_frame : frame_mem[head_last]);
  assign m_data = data_mem[head];

  // POINTERS
  always @(posedge clk) begin
    if (rst) begin
      head_reg       <= {(PTR_W + 1) {1'b0}};
      tail_reg       <= {(PTR_W + 1) {1'b0}};
      issue_reg      <= {(PTR_W + 1) {1'b0}};
      issue_last_reg <= 1'b0;
    end else begin
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end

      // The issuer never lags behind the head: an access released before
      // its lookups went out moves the issuer on with it.
      if (pop && issue_at_head) begin
        issue_reg      <= head_reg + 1'b1;
        issue_last_reg <= 1'b0;
      end else if (issue_step) begin
        if (!issue_last_reg && issue_two) begin
          issue_last_reg <= 1'b1;
        end else begin
          issue_reg      <= issue_reg + 1'b1;
          issue_last_reg <= 1'b0;
        end
      end
    end
  end

  // SLOT STATE
  always @(posedge clk) begin
    if (rst) begin
      done_reg      <= {PAGES{1'b0}};
      need_walk_reg <= {PAGES{1'b0}};
      watch_reg     <= {PAGES{1'b0}};
      live_reg      <= {DEPTH{1'b0}};
    end else begin
      // Cache answers
      if (answer && !done_reg[tag2_entry_reg] && !(pop && (answer_slot == head))) begin
        if (s_hit) begin
          done_reg[tag2_entry_reg] <= 1'b1;
        end else begin
          need_walk_reg[tag2_entry_reg] <= 1'b1;
        end
      end

      // Walk requests taken
      if (m_walk_valid && m_walk_ready) begin
        need_walk_reg[walk_entry] <= 1'b0;
      end

      // Walk broadcasts
      for (p = 0; p < PAGES; p = p + 1) begin
        if (caught[p]) begin
          done_reg[p]      <= 1'b1;
          need_walk_reg[p] <= 1'b0;
        end
      end

      // Release, then allocation, which may reuse the slot in the same cycle
      if (pop) begin
        done_reg[head_first]      <= 1'b0;
        done_reg[head_last]       <= 1'b0;
        need_walk_reg[head_first] <= 1'b0;
        need_walk_reg[head_last]  <= 1'b0;
        watch_reg[head_first]     <= 1'b0;
        watch_reg[head_last]      <= 1'b0;
        live_reg[head]            <= 1'b0;
      end
      if (push) begin
        done_reg[{tail, 1'b0}]      <= s_skip;
        done_reg[{tail, 1'b1}]      <= s_skip;
        need_walk_reg[{tail, 1'b0}] <= 1'b0;
        need_walk_reg[{tail, 1'b1}] <= 1'b0;
        watch_reg[{tail, 1'b0}]     <= !s_skip;
        watch_reg[{tail, 1'b1}]     <= !s_skip && (s_vpn_first != s_vpn_last);
        live_reg[tail]              <= 1'b1;
      end
    end
  end

  // Results and fields, which need no reset
  always @(posedge clk) begin
    if (answer && s_hit && !done_reg[tag2_entry_reg]) begin
      ok_reg[tag2_entry_reg]    <= 1'b1;
      error_reg[tag2_entry_reg] <= 1'b0;
      frame_mem[tag2_entry_reg] <= s_hit_frame;
    end
    for (p = 0; p < PAGES; p = p + 1) begin
      if (caught[p]) begin
        ok_reg[p]    <= s_done_ok;
        error_reg[p] <= s_done_error;
        frame_mem[p] <= s_done_frame;
      end
    end
    if (push) begin
      ok_reg[{tail, 1'b0}]    <= 1'b1;
      ok_reg[{tail, 1'b1}]    <= 1'b1;
      error_reg[{tail, 1'b0}] <= 1'b0;
      error_reg[{tail, 1'b1}] <= 1'b0;
      skip_reg[tail]          <= s_skip;
      two_reg[tail]           <= !s_skip && (s_vpn_first != s_vpn_last);
      region_mem[tail]        <= s_region;
      page_mem[tail]          <= s_page;
      base_mem[tail]          <= s_base;
      table_mem[tail]         <= s_table;
      vpn_mem[{tail, 1'b0}]   <= s_vpn_first;
      vpn_mem[{tail, 1'b1}]   <= s_vpn_last;
      data_mem[tail]          <= s_data;
    end
  end

endmodule

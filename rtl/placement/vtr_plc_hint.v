// Look-ahead translation: each hint looks up the pages of its byte range and walks the ones missed.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_hint #(
    parameter WINDOW = 4,  // most pages looked up from one hint, 2 to 4
    parameter WALK_DEPTH = 4  // missed pages waiting for the walker, power of two
) (
    input wire clk,
    input wire rst,
    input wire enable,

    input  wire                   s_hint_valid,
    output wire                   s_hint_ready,
    input  wire [ `VTR_KEY_W-1:0] s_hint_key,
    input  wire [`VTR_ADDR_W-1:0] s_hint_vaddr,
    input  wire [           15:0] s_hint_span,   // bytes after s_hint_vaddr

    output wire                      region_re,
    output wire [ `VTR_REGION_W-1:0] region_addr,
    input  wire [`VTR_PLC_REG_W-1:0] region_data,

    output wire                      m_look_valid,
    input  wire                      m_look_ready,
    output wire [ `VTR_REGION_W-1:0] m_look_region,
    output wire [`VTR_PLC_VPN_W-1:0] m_look_vpn,
    input  wire                      s_hit_valid,
    input  wire                      s_hit,

    output wire                      m_walk_valid,
    input  wire                      m_walk_ready,
    output wire [ `VTR_REGION_W-1:0] m_walk_region,
    output wire [`VTR_PLC_VPN_W-1:0] m_walk_vpn,
    output wire [   `VTR_PAGE_W-1:0] m_walk_page,
    output wire [              63:0] m_walk_base,
    output wire [              57:0] m_walk_table,

    input wire                     dereg_active,
    input wire [`VTR_REGION_W-1:0] dereg_region
);

  // SIZES
  localparam RW = `VTR_REGION_W;
  localparam VW = `VTR_PLC_VPN_W;
  localparam PW = `VTR_PAGE_W;
  localparam FIELD_W = RW + VW + PW + 64 + 58;  // one page to walk
  localparam PTR_W = $clog2(WALK_DEPTH);
  localparam [PTR_W:0] WALK_SLOTS = WALK_DEPTH;
  localparam [2:0] WINDOW_PAGES = WINDOW[2:0];
  localparam [1:0] LAST_PAGE = WINDOW_PAGES[1:0] - 2'd1;

  function [VW-1:0] vpn_of(input [63:0] address, input [PW-1:0] page);
    case (page)
      `VTR_PAGE_64K: vpn_of = {4'd0, address[63:16]};
      `VTR_PAGE_2M:  vpn_of = {9'd0, address[63:21]};
      default:       vpn_of = address[63:12];
    endcase
  endfunction

  // Pages that the span reaches past the page of the address
  function [4:0] pages_after(input [63:0] address, input [15:0] span, input [PW-1:0] page);
    reg [21:0] sum;
    begin
      case (page)
        `VTR_PAGE_64K: begin
          sum = {6'd0, address[15:0]} + {6'd0, span};
          pages_after = {4'd0, sum[16]};
        end
        `VTR_PAGE_2M: begin
          sum = {1'b0, address[20:0]} + {6'd0, span};
          pages_after = {4'd0, sum[21]};
        end
        default: begin
          sum = {10'd0, address[11:0]} + {6'd0, span};
          pages_after = sum[16:12];
        end
      endcase
    end
  endfunction

  function [63:0] page_mask(input [PW-1:0] page);
    case (page)
      `VTR_PAGE_64K: page_mask = 64'h0000_0000_0000_FFFF;
      `VTR_PAGE_2M:  page_mask = 64'h0000_0000_001F_FFFF;
      default:       page_mask = 64'h0000_0000_0000_0FFF;
    endcase
  endfunction

  // H1: REGION ENTRY
  reg                       read_valid_reg;
  reg                       read_fresh_reg;
  reg  [    `VTR_KEY_W-1:0] read_key_reg;
  reg  [   `VTR_ADDR_W-1:0] read_vaddr_reg;
  reg  [              15:0] read_span_reg;
  wire [               4:0] read_more;  // pages of the hint's bytes after its first
  reg  [`VTR_PLC_REG_W-1:0] read_entry_reg;
  wire [`VTR_PLC_REG_W-1:0] read_entry;
  wire [            PW-1:0] read_page;
  wire [     `VTR_ADDR_W:0] read_end;
  wire                      read_take;
  wire                      read_advance;
  wire                      usable;
  wire                      hint_fire;
  wire                      check_take;

  assign read_take = !read_valid_reg || read_advance;
  assign read_advance = read_valid_reg && check_take;
  assign s_hint_ready = enable && read_take;
  assign hint_fire = s_hint_valid && s_hint_ready;
  assign region_re = hint_fire;
  assign region_addr = s_hint_key[`VTR_KEY_INDEX];
  assign read_entry = read_fresh_reg ? region_data : read_entry_reg;
  assign read_page = read_entry[`VTR_PLC_REG_PAGE];
  assign read_end = read_entry[`VTR_PLC_REG_END];

  // Only the offset in the page and the span are added, so the page count
  // stays off the wide compares of H2
  assign read_more = pages_after(read_vaddr_reg, read_span_reg, read_page);

  // A hint only starts work; every access is checked again at admission.
  assign usable = read_entry[`VTR_PLC_REG_VALID] &&
      (read_entry[`VTR_PLC_REG_KEY] == read_key_reg) &&
      !(dereg_active && (read_key_reg[`VTR_KEY_INDEX] == dereg_region)) &&
      (read_vaddr_reg >= read_entry[`VTR_PLC_REG_BASE]) &&
      ({1'b0, read_vaddr_reg} < read_entry[`VTR_PLC_REG_END]);

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      read_fresh_reg <= 1'b0;
    end else begin
      if (read_take) begin
        read_valid_reg <= hint_fire;
      end
      read_fresh_reg <= hint_fire;
    end
    read_entry_reg <= read_entry;
    if (hint_fire) begin
      read_key_reg   <= s_hint_key;
      read_vaddr_reg <= s_hint_vaddr;
      read_span_reg  <= s_hint_span;
    end
  end

  // H2: WINDOW SIZE
  // The window ends at the last page of the hint's bytes, at WINDOW pages,
  // or at the last page of the region, so no walk reads past the end of its
  // page table.
  reg           check_valid_reg;
  reg  [RW-1:0] check_region_reg;
  reg  [VW-1:0] check_vpn_reg;
  reg  [VW-1:0] check_end_vpn_reg;
  reg  [   4:0] check_more_reg;  // pages of the hint's bytes after its first
  reg           check_end_part_reg;  // the region ends inside a page
  reg           check_end_far_reg;  // the region ends above 2^64
  reg  [PW-1:0] check_page_reg;
  reg  [  63:0] check_base_reg;
  reg  [  57:0] check_table_reg;
  wire [VW-1:0] check_span;
  reg  [   1:0] check_region_step;
  reg  [   1:0] check_bytes_step;
  wire          check_advance;
  wire          check_killed;
  wire          window_take;

  assign check_take = !check_valid_reg || check_advance;
  assign check_advance = check_valid_reg && window_take;
  assign check_killed = dereg_active && (check_region_reg == dereg_region);
  assign check_span = check_end_vpn_reg - check_vpn_reg;

  always @* begin
    check_region_step = LAST_PAGE;
    if (!check_end_far_reg && (check_span < {{(VW - 3) {1'b0}}, WINDOW_PAGES}) &&
        (({1'b0, check_span[1:0]} + {2'd0, check_end_part_reg}) < WINDOW_PAGES)) begin
      check_region_step = check_span[1:0] + {1'b0, check_end_part_reg} - 2'd1;
    end
    check_bytes_step = LAST_PAGE;
    if (check_more_reg < {2'd0, WINDOW_PAGES}) begin
      check_bytes_step = check_more_reg[1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      check_valid_reg <= 1'b0;
    end else if (check_take) begin
      check_valid_reg <= read_advance && usable;
    end
    if (check_take) begin
      check_region_reg   <= read_key_reg[`VTR_KEY_INDEX];
      check_vpn_reg      <= vpn_of(read_vaddr_reg, read_page);
      check_end_vpn_reg  <= vpn_of(read_end[63:0], read_page);
      check_more_reg     <= read_more;
      check_end_part_reg <= |(read_end[63:0] & page_mask(read_page));
      check_end_far_reg  <= read_end[64];
      check_page_reg     <= read_page;
      check_base_reg     <= read_entry[`VTR_PLC_REG_BASE];
      check_table_reg    <= read_entry[`VTR_PLC_REG_TABLE];
    end
  end

  // H3: WINDOW LOOKUPS
  // The pages of a window are looked up one a cycle. A lookup leaves only
  // while the walk queue has a place for every lookup still unanswered, so
  // a miss never waits for room. Both last pages are kept and the window
  // ends at the first one reached, so the region end's wide compare meets
  // no other compare before the register.
  reg            window_valid_reg;
  reg  [ RW-1:0] window_region_reg;
  reg  [ VW-1:0] window_vpn_reg;
  reg  [ PW-1:0] window_page_reg;
  reg  [   63:0] window_base_reg;
  reg  [   57:0] window_table_reg;
  reg  [    1:0] window_step_reg;  // page of the window looked up next
  reg  [    1:0] window_last_reg;  // last page before the region ends
  reg  [    1:0] window_bytes_reg;  // last page of the hint's bytes
  reg            window_dead_reg;  // its region is being deregistered
  wire           look_fire;
  wire [PTR_W:0] walk_count;
  reg            tag1_valid_reg;
  reg            tag2_valid_reg;
  wire           room;

  assign room = ({1'b0, walk_count} + {{PTR_W{1'b0}}, tag1_valid_reg} +
      {{PTR_W{1'b0}}, tag2_valid_reg}) < {1'b0, WALK_SLOTS};
  assign m_look_valid = !rst && window_valid_reg && !window_dead_reg && room;
  assign m_look_region = window_region_reg;
  assign m_look_vpn = window_vpn_reg;
  assign look_fire = m_look_valid && m_look_ready;
  assign window_take = !window_valid_reg || window_dead_reg ||
      (look_fire && ((window_step_reg == window_last_reg) || (window_step_reg == window_bytes_reg)));

  always @(posedge clk) begin
    if (rst) begin
      window_valid_reg <= 1'b0;
      window_dead_reg  <= 1'b0;
    end else begin
      if (window_take) begin
        window_valid_reg <= check_advance && !check_killed;
      end
      window_dead_reg <= !window_take && dereg_active && (window_region_reg == dereg_region);
    end
    if (window_take) begin
      window_region_reg <= check_region_reg;
      window_vpn_reg    <= check_vpn_reg;
      window_page_reg   <= check_page_reg;
      window_base_reg   <= check_base_reg;
      window_table_reg  <= check_table_reg;
      window_step_reg   <= 2'd0;
      window_last_reg   <= check_region_step;
      window_bytes_reg  <= check_bytes_step;
    end else if (look_fire) begin
      window_vpn_reg  <= window_vpn_reg + 1'b1;
      window_step_reg <= window_step_reg + 1'b1;
    end
  end

  // H3, H4: CACHE ANSWER, two cycles after the grant
  reg  [FIELD_W-1:0] tag1_reg;
  reg  [FIELD_W-1:0] tag2_reg;
  wire               tag2_killed;
  wire               miss;

  assign tag2_killed = dereg_active && (tag2_reg[FIELD_W-1-:RW] == dereg_region);
  assign miss = tag2_valid_reg && s_hit_valid && !s_hit && !tag2_killed;

  always @(posedge clk) begin
    if (rst) begin
      tag1_valid_reg <= 1'b0;
      tag2_valid_reg <= 1'b0;
    end else begin
      tag1_valid_reg <= look_fire;
      tag2_valid_reg <= tag1_valid_reg;
    end
    tag1_reg <= {
      window_region_reg, window_vpn_reg, window_page_reg, window_base_reg, window_table_reg
    };
    tag2_reg <= tag1_reg;
  end

  // WALK QUEUE
  // Entries of a region under deregister are dropped, because the region
  // may be registered again with another table once the drain ends. The
  // drop is registered to keep the deregister command out of the lookup and
  // walk requests, and the walker itself refuses a walk of that region in
  // the cycle between.
  reg     [   FIELD_W-1:0] walk_mem      [0:WALK_DEPTH-1];
  reg     [WALK_DEPTH-1:0] walk_dead_reg;
  reg     [       PTR_W:0] walk_head_reg;
  reg     [       PTR_W:0] walk_tail_reg;
  wire    [     PTR_W-1:0] walk_head;
  wire    [   FIELD_W-1:0] walk_entry;
  wire                     walk_held;
  wire                     walk_pop;
  integer                  q;

  assign walk_count = walk_tail_reg - walk_head_reg;
  assign walk_head = walk_head_reg[PTR_W-1:0];
  assign walk_entry = walk_mem[walk_head];
  assign walk_held = (walk_count != {(PTR_W + 1) {1'b0}});
  assign m_walk_valid = !rst && walk_held && !walk_dead_reg[walk_head];
  assign walk_pop = walk_held && (walk_dead_reg[walk_head] || m_walk_ready);
  assign {m_walk_region, m_walk_vpn, m_walk_page, m_walk_base, m_walk_table} = walk_entry;

  always @(posedge clk) begin
    if (rst) begin
      walk_head_reg <= {(PTR_W + 1) {1'b0}};
      walk_tail_reg <= {(PTR_W + 1) {1'b0}};
      walk_dead_reg <= {WALK_DEPTH{1'b0}};
    end else begin
      if (miss) begin
        walk_tail_reg <= walk_tail_reg + 1'b1;
      end
      if (walk_pop) begin
        walk_head_reg <= walk_head_reg + 1'b1;
      end
      for (q = 0; q < WALK_DEPTH; q = q + 1) begin
        if (dereg_active && (walk_mem[q][FIELD_W-1-:RW] == dereg_region)) begin
          walk_dead_reg[q] <= 1'b1;
        end
      end
      if (miss) begin
        walk_dead_reg[walk_tail_reg[PTR_W-1:0]] <= 1'b0;
      end
    end
    if (miss) begin
      walk_mem[walk_tail_reg[PTR_W-1:0]] <= tag2_reg;
    end
  end

endmodule

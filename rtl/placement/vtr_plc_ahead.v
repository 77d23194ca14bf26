// Candidate byte ranges for look-ahead translation, filtered by the pages hinted last.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_ahead #(
    parameter PAGES        = 32,    // pages hinted last, power of two
    parameter DEPTH        = 4,     // candidates waiting for the hint path, power of two
    parameter ACCESS_BYTES = 4096,  // bytes hinted past each written access, 1 to 65536
    parameter FRESH_TICKS  = 4      // ticks of 64 cycles that a hinted page counts as fresh
) (
    input wire clk,
    input wire rst,

    // PARSER HINTS
    input  wire                   s_parser_valid,
    output wire                   s_parser_ready,
    input  wire [ `VTR_KEY_W-1:0] s_parser_key,
    input  wire [`VTR_ADDR_W-1:0] s_parser_vaddr,
    input  wire [           12:0] s_parser_len,

    // RECEIVE BUFFERS, as their descriptor answers arrive
    input wire                   s_buffer_valid,
    input wire [ `VTR_KEY_W-1:0] s_buffer_key,
    input wire [`VTR_ADDR_W-1:0] s_buffer_vaddr,
    input wire [ `VTR_LEN_W-1:0] s_buffer_length,

    // PAGES AFTER WRITTEN ACCESSES
    input wire                   s_access_valid,
    input wire [ `VTR_KEY_W-1:0] s_access_key,
    input wire [`VTR_ADDR_W-1:0] s_access_vaddr,

    // PAGES AHEAD OF TRANSMIT CHECKS
    input wire                   s_transmit_valid,
    input wire [ `VTR_KEY_W-1:0] s_transmit_key,
    input wire [`VTR_ADDR_W-1:0] s_transmit_vaddr,

    // CANDIDATES
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [ `VTR_KEY_W-1:0] m_key,
    output wire [`VTR_ADDR_W-1:0] m_vaddr,
    output wire [           15:0] m_span,   // bytes after m_vaddr, clipped

    input wire dereg_active
);

  // SIZES
  localparam SOURCES = 3;  // 0 buffer, 1 access, 2 parser
  localparam INDEX_W = $clog2(PAGES);
  localparam PTR_W = $clog2(DEPTH);
  localparam PAGE_W = 16;  // low bits of the 4 KiB page compared
  localparam RW = `VTR_REGION_W;
  localparam KW = `VTR_KEY_W;
  localparam AW = `VTR_ADDR_W;
  localparam SW = 16;
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] FRESH_AGE = FRESH_TICKS;
  localparam [SW-1:0] ACCESS_SPAN = ACCESS_BYTES - 1;
  localparam [PTR_W:0] FULL_COUNT = DEPTH;

  // SOURCE REGISTERS
  // A buffer or access candidate that arrives while the last one of its
  // source still waits replaces it, because the newer page is the one its
  // stream needs next. Parser hints wait for room instead.
  reg  [      SOURCES-1:0] source_valid_reg;
  reg  [   SOURCES*KW-1:0] source_key_reg;
  reg  [   SOURCES*AW-1:0] source_vaddr_reg;
  reg  [   SOURCES*SW-1:0] source_span_reg;
  wire [      SOURCES-1:0] source_known;
  wire [SOURCES*PAGES-1:0] source_match;
  wire                     access_fresh;  // found, and hinted within FRESH_TICKS
  wire                     access_step;
  reg                      access_stepped_reg;
  wire [      SOURCES-1:0] source_new;
  wire [      SOURCES-1:0] source_done;
  wire                     parser_fire;

  // PAGES HINTED LAST
  reg  [        PAGES-1:0] page_valid_reg;
  reg  [     PAGES*RW-1:0] page_region_reg;
  reg  [ PAGES*PAGE_W-1:0] page_number_reg;
  reg  [      INDEX_W-1:0] page_next_reg;  // entry replaced next
  reg  [  PAGES*AGE_W-1:0] page_age_reg;  // ticks since hinted or named, saturating
  reg  [              5:0] tick_reg;
  wire [        PAGES-1:0] page_fresh;

  // Bytes after the first byte, clipped, so a zero length names one byte
  function [SW-1:0] span_of(input [`VTR_LEN_W-1:0] length);
    if (length == {`VTR_LEN_W{1'b0}}) begin
      span_of = {SW{1'b0}};
    end else if (length > (1 << SW)) begin
      span_of = {SW{1'b1}};
    end else begin
      span_of = length[SW-1:0] - 1'b1;
    end
  endfunction

  genvar s;
  genvar e;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      wire [RW-1:0] region;
      wire [PAGE_W-1:0] number;
      assign region = source_key_reg[s*KW+:RW];
      assign number = source_vaddr_reg[s*AW+12+:PAGE_W];
      for (e = 0; e < PAGES; e = e + 1) begin : g_entry
        assign source_match[s*PAGES+e] = page_valid_reg[e] && (page_region_reg[e*RW+:RW] == region) &&
            (page_number_reg[e*PAGE_W+:PAGE_W] == number);
      end
      assign source_known[s] = |source_match[s*PAGES+:PAGES];
    end
    for (e = 0; e < PAGES; e = e + 1) begin : g_age
      assign page_fresh[e] = page_age_reg[e*AGE_W+:AGE_W] < FRESH_AGE;
    end
  endgenerate

  // TRANSMIT CANDIDATES
  // A transmit candidate shares the access source. It waits in a register
  // of its own while admission gives an access, and the next transmit
  // candidate replaces it.
  reg           transmit_valid_reg;
  reg  [KW-1:0] transmit_key_reg;
  reg  [AW-1:0] transmit_vaddr_reg;
  wire          access_valid;
  wire [KW-1:0] access_key;
  wire [AW-1:0] access_vaddr;

  always @(posedge clk) begin
    if (rst) begin
      transmit_valid_reg <= 1'b0;
    end else begin
      transmit_valid_reg <= s_transmit_valid || (transmit_valid_reg && s_access_valid);
    end
    if (s_transmit_valid) begin
      transmit_key_reg   <= s_transmit_key;
      transmit_vaddr_reg <= s_transmit_vaddr;
    end
  end

  assign access_valid = s_access_valid || transmit_valid_reg;
  assign access_key   = s_access_valid ? s_access_key : transmit_key_reg;
  assign access_vaddr = s_access_valid ? s_access_vaddr : transmit_vaddr_reg;

  // SECOND PAGE OF A FAST STREAM
  // Every access that names a page of the table makes it fresh again. An
  // access that finds its next page fresh comes from a stream that returned
  // to its page within about 256 cycles, so it is moved on once to the page
  // after. At one packet every 6 cycles only about 256 / 6 streams can do
  // so, which bounds the cache entries held ahead whatever the number of
  // connections. Slower streams get their next page only.
  assign access_fresh = |(source_match[PAGES+:PAGES] & page_fresh);
  assign access_step  = source_valid_reg[1] && access_fresh && !access_stepped_reg;

  // CHOICE
  // One new candidate a cycle enters the queue and the table together, so a
  // candidate of the same page in the next cycle already finds it there.
  wire [PTR_W:0] count;
  wire           push;
  wire           pop;
  reg  [    1:0] chosen;

  assign source_new = source_valid_reg & ~source_known;

  always @* begin
    chosen = 2'd2;
    if (source_new[1]) begin
      chosen = 2'd1;
    end
    if (source_new[0]) begin
      chosen = 2'd0;
    end
  end

  assign push = (|source_new) && (count != FULL_COUNT);
  assign source_done = (source_valid_reg & source_known & {1'b1, !access_step, 1'b1}) |
      ({SOURCES{push}} & (3'b001 << chosen));
  assign s_parser_ready = !rst && (!source_valid_reg[2] || source_done[2]);
  assign parser_fire = s_parser_valid && s_parser_ready;

  always @(posedge clk) begin
    if (rst) begin
      source_valid_reg <= {SOURCES{1'b0}};
    end else begin
      source_valid_reg[0] <= s_buffer_valid || (source_valid_reg[0] && !source_done[0]);
      source_valid_reg[1] <= access_valid || (source_valid_reg[1] && !source_done[1]);
      source_valid_reg[2] <= parser_fire || (source_valid_reg[2] && !source_done[2]);
    end
    if (s_buffer_valid) begin
      source_key_reg[0+:KW]   <= s_buffer_key;
      source_vaddr_reg[0+:AW] <= s_buffer_vaddr;
      source_span_reg[0+:SW]  <= span_of(s_buffer_length);
    end
    if (access_valid) begin
      source_key_reg[KW+:KW]   <= access_key;
      source_vaddr_reg[AW+:AW] <= access_vaddr;
      source_span_reg[SW+:SW]  <= ACCESS_SPAN;
      access_stepped_reg       <= 1'b0;
    end else if (access_step) begin
      source_vaddr_reg[AW+12+:AW-12] <= source_vaddr_reg[AW+12+:AW-12] + 1'b1;
      access_stepped_reg <= 1'b1;
    end
    if (parser_fire) begin
      source_key_reg[2*KW+:KW]   <= s_parser_key;
      source_vaddr_reg[2*AW+:AW] <= s_parser_vaddr;
      source_span_reg[2*SW+:SW]  <= span_of({{(`VTR_LEN_W - 13) {1'b0}}, s_parser_len});
    end
  end

  // A deregister forgets every page, so a region registered again is hinted anew
  integer a;

  always @(posedge clk) begin
    if (rst) begin
      tick_reg <= 6'd0;
    end else begin
      tick_reg <= tick_reg + 1'b1;
    end
    for (a = 0; a < PAGES; a = a + 1) begin
      if ((push && (page_next_reg == a[INDEX_W-1:0])) ||
          (source_valid_reg[1] && source_match[PAGES+a])) begin
        page_age_reg[a*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
      end else if ((tick_reg == 6'd63) && (page_age_reg[a*AGE_W+:AGE_W] != AGE_MAX)) begin
        page_age_reg[a*AGE_W+:AGE_W] <= page_age_reg[a*AGE_W+:AGE_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || dereg_active) begin
      page_valid_reg <= {PAGES{1'b0}};
      page_next_reg  <= {INDEX_W{1'b0}};
    end else if (push) begin
      page_valid_reg[page_next_reg] <= 1'b1;
      page_next_reg <= page_next_reg + 1'b1;
    end
    if (push) begin
      page_region_reg[page_next_reg*RW+:RW] <= source_key_reg[chosen*KW+:RW];
      page_number_reg[page_next_reg*PAGE_W+:PAGE_W] <= source_vaddr_reg[chosen*AW+12+:PAGE_W];
    end
  end

  // CANDIDATE QUEUE
  reg [ KW-1:0] key_mem  [0:DEPTH-1];
  reg [ AW-1:0] vaddr_mem[0:DEPTH-1];
  reg [ SW-1:0] span_mem [0:DEPTH-1];
  reg [PTR_W:0] head_reg;
  reg [PTR_W:0] tail_reg;

  assign count = tail_reg - head_reg;
  assign pop   = m_valid && m_ready;

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {(PTR_W + 1) {1'b0}};
      tail_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
    end
    if (push) begin
      key_mem[tail_reg[PTR_W-1:0]]   <= source_key_reg[chosen*KW+:KW];
      vaddr_mem[tail_reg[PTR_W-1:0]] <= source_vaddr_reg[chosen*AW+:AW];
      span_mem[tail_reg[PTR_W-1:0]]  <= source_span_reg[chosen*SW+:SW];
    end
  end

  assign m_valid = !rst && (count != {(PTR_W + 1) {1'b0}});
  assign m_key   = key_mem[head_reg[PTR_W-1:0]];
  assign m_vaddr = vaddr_mem[head_reg[PTR_W-1:0]];
  assign m_span  = span_mem[head_reg[PTR_W-1:0]];

endmodule

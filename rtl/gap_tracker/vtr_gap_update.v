// Three-stage verdict and range update for one gap tracker lookup.
`include "vtr_defs.vh"

module vtr_gap_update #(
    parameter CONN_W     = 12,
    parameter GAP_RANGES = 8,
    parameter PSN_W      = 24,
    parameter WINDOW     = 64,
    parameter IDX_W      = 9,
    parameter OFS_W      = $clog2(WINDOW),                           // derived
    parameter TOP_W      = OFS_W + 1,                                // derived
    parameter ENTRY_W    = 2 * OFS_W,                                // derived
    parameter GAP_W      = PSN_W + TOP_W + GAP_RANGES * (1 + IDX_W)  // derived
) (
    input wire clk,

    input wire                          s_valid,
    input wire                          r1_valid,
    input wire                          r2_valid,
    input wire [            CONN_W-1:0] s_conn,
    input wire [             PSN_W-1:0] s_psn,
    input wire [             GAP_W-1:0] s_word,
    input wire [GAP_RANGES*ENTRY_W-1:0] s_entry,
    input wire [    `VTR_GAP_BANKS-1:0] bank_avail,

    output reg [            CONN_W-1:0] m_conn,
    output reg [             PSN_W-1:0] m_psn,
    output reg [    `VTR_VERDICT_W-1:0] m_code,
    output reg [             PSN_W-1:0] m_expected,
    output reg [            WINDOW-1:0] m_bitmap,
    output reg                          m_gap_opened,
    output reg                          m_gap_closed,
    output reg [             TOP_W-1:0] m_top,
    output reg [        GAP_RANGES-1:0] m_slot_valid,
    output reg [  GAP_RANGES*IDX_W-1:0] m_slot_index,
    output reg [GAP_RANGES*ENTRY_W-1:0] m_slot_entry,
    output reg [        GAP_RANGES-1:0] m_alloc,
    output reg [        GAP_RANGES-1:0] m_free,
    output reg [        GAP_RANGES-1:0] m_write
);

  localparam SLOT_W = 1 + IDX_W;
  localparam BANK_W = $clog2(`VTR_GAP_BANKS);
  localparam [TOP_W-1:0] TOP_ONE = 1;
  localparam [OFS_W-1:0] LENGTH_ONE = 1;

  integer                        slot;
  integer                        bit_index;

  // STAGE 0: OFFSETS AND HITS
  // Entries hold the low PSN bits of their start, which is enough because
  // every range lies inside the window above the expected PSN.
  reg     [           PSN_W-1:0] s_expected;
  reg     [           TOP_W-1:0] s_top;
  reg     [      GAP_RANGES-1:0] s_slot_valid;
  reg     [           PSN_W-1:0] s_distance;
  reg     [           TOP_W-1:0] s_offset;
  reg                            s_in_window;
  reg     [GAP_RANGES*OFS_W-1:0] s_rel_start;
  reg     [GAP_RANGES*TOP_W-1:0] s_rel_end;
  reg     [      GAP_RANGES-1:0] s_hit;
  reg     [           OFS_W-1:0] start_value;
  reg     [           OFS_W-1:0] length_value;

  always @* begin
    s_expected  = s_word[PSN_W-1:0];
    s_top       = s_word[PSN_W+:TOP_W];
    s_distance  = s_psn - s_expected;
    s_in_window = (s_distance[PSN_W-1:OFS_W] == {(PSN_W - OFS_W) {1'b0}});
    s_offset    = {1'b0, s_distance[OFS_W-1:0]};
    for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
      s_slot_valid[slot] = s_word[PSN_W+TOP_W+slot*SLOT_W+IDX_W];
      start_value = s_entry[slot*ENTRY_W+OFS_W+:OFS_W];
      length_value = s_entry[slot*ENTRY_W+:OFS_W];
      s_rel_start[slot*OFS_W+:OFS_W] = start_value - s_expected[OFS_W-1:0];
      s_rel_end[slot*TOP_W+:TOP_W] = {1'b0, s_rel_start[slot*OFS_W+:OFS_W]} + {1'b0, length_value};
      s_hit[slot] = s_slot_valid[slot] && s_in_window &&
          (s_offset >= {1'b0, s_rel_start[slot*OFS_W+:OFS_W]}) &&
          (s_offset < s_rel_end[slot*TOP_W+:TOP_W]);
    end
  end

  reg [          CONN_W-1:0] r1_conn_reg;
  reg [           PSN_W-1:0] r1_psn_reg;
  reg [           PSN_W-1:0] r1_expected_reg;
  reg [           TOP_W-1:0] r1_top_reg;
  reg [      GAP_RANGES-1:0] r1_slot_valid_reg;
  reg [GAP_RANGES*IDX_W-1:0] r1_index_reg;
  reg [GAP_RANGES*OFS_W-1:0] r1_length_reg;
  reg [GAP_RANGES*OFS_W-1:0] r1_rel_start_reg;
  reg [GAP_RANGES*TOP_W-1:0] r1_rel_end_reg;
  reg [           TOP_W-1:0] r1_offset_reg;
  reg                        r1_in_window_reg;
  reg                        r1_late_reg;
  reg                        r1_beyond_reg;
  reg [      GAP_RANGES-1:0] r1_hit_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      r1_conn_reg       <= s_conn;
      r1_psn_reg        <= s_psn;
      r1_expected_reg   <= s_expected;
      r1_top_reg        <= s_top;
      r1_slot_valid_reg <= s_slot_valid;
      for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
        r1_index_reg[slot*IDX_W+:IDX_W]  <= s_word[PSN_W+TOP_W+slot*SLOT_W+:IDX_W];
        r1_length_reg[slot*OFS_W+:OFS_W] <= s_entry[slot*ENTRY_W+:OFS_W];
      end
      r1_rel_start_reg <= s_rel_start;
      r1_rel_end_reg   <= s_rel_end;
      r1_offset_reg    <= s_offset;
      r1_in_window_reg <= s_in_window;
      r1_late_reg      <= s_distance[PSN_W-1];
      r1_beyond_reg    <= s_in_window && (s_offset >= s_top);
      r1_hit_reg       <= s_hit;
    end
  end

  // STAGE 1: VERDICT AND NEW RANGES
  reg [           TOP_W-1:0] hit_start;
  reg [           TOP_W-1:0] hit_end;
  reg [           OFS_W-1:0] hit_length;
  reg                        fill;
  reg                        need_new;
  reg                        free_range;
  reg                        shrink_front;
  reg                        shrink_back;
  reg [      GAP_RANGES-1:0] slot_open;
  reg [      GAP_RANGES-1:0] alloc;
  reg                        no_range;
  reg                        accept;
  reg [  `VTR_VERDICT_W-1:0] code;
  reg [           TOP_W-1:0] new_top;
  reg [           TOP_W-1:0] min_other;
  reg [           TOP_W-1:0] advance;
  reg [           TOP_W-1:0] slot_start;
  reg [          BANK_W-1:0] slot_bank;
  reg                        alloc_found;
  reg [      GAP_RANGES-1:0] post_valid;
  reg [GAP_RANGES*TOP_W-1:0] post_rel_start;
  reg [GAP_RANGES*OFS_W-1:0] post_length;
  reg [      GAP_RANGES-1:0] write_slot;
  reg [      GAP_RANGES-1:0] free_slot;

  always @* begin
    hit_start  = {TOP_W{1'b0}};
    hit_end    = {TOP_W{1'b0}};
    hit_length = {OFS_W{1'b0}};
    for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
      if (r1_hit_reg[slot]) begin
        hit_start  = hit_start | {1'b0, r1_rel_start_reg[slot*OFS_W+:OFS_W]};
        hit_end    = hit_end | r1_rel_end_reg[slot*TOP_W+:TOP_W];
        hit_length = hit_length | r1_length_reg[slot*OFS_W+:OFS_W];
      end
    end

    fill = !r1_beyond_reg && (|r1_hit_reg);
    free_range = fill && (hit_length == LENGTH_ONE);
    shrink_front = fill && !free_range && (r1_offset_reg == hit_start);
    shrink_back = fill && !free_range && (r1_offset_reg == hit_end - TOP_ONE);
    need_new     = (r1_beyond_reg && (r1_offset_reg != r1_top_reg)) ||
        (fill && !free_range && !shrink_front && !shrink_back);

    // Lowest free slot whose bank still has an entry
    alloc = {GAP_RANGES{1'b0}};
    alloc_found = 1'b0;
    for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
      slot_bank = slot[BANK_W-1:0] + r1_conn_reg[BANK_W-1:0];
      slot_open[slot] = !r1_slot_valid_reg[slot] && bank_avail[slot_bank];
      if (slot_open[slot] && !alloc_found && need_new) begin
        alloc[slot] = 1'b1;
        alloc_found = 1'b1;
      end
    end
    no_range = need_new && !alloc_found;
    accept   = r1_in_window_reg && (r1_beyond_reg || fill) && !no_range;

    if (!r1_in_window_reg) begin
      code = r1_late_reg ? `VTR_VERDICT_DUPLICATE : `VTR_VERDICT_WINDOW;
    end else if (!r1_beyond_reg && !fill) begin
      code = `VTR_VERDICT_DUPLICATE;
    end else if (no_range) begin
      code = `VTR_VERDICT_NO_RANGE;
    end else begin
      code = `VTR_VERDICT_ACCEPT;
    end

    // Per-slot result, relative to the old expected PSN
    for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
      post_valid[slot] = r1_slot_valid_reg[slot];
      post_rel_start[slot*TOP_W+:TOP_W] = {1'b0, r1_rel_start_reg[slot*OFS_W+:OFS_W]};
      post_length[slot*OFS_W+:OFS_W] = r1_length_reg[slot*OFS_W+:OFS_W];
      write_slot[slot] = 1'b0;
      free_slot[slot] = 1'b0;
      if (accept && r1_hit_reg[slot]) begin
        if (free_range) begin
          post_valid[slot] = 1'b0;
          free_slot[slot]  = 1'b1;
        end else begin
          write_slot[slot] = 1'b1;
          if (shrink_front) begin
            post_rel_start[slot*TOP_W+:TOP_W] = hit_start + TOP_ONE;
            post_length[slot*OFS_W+:OFS_W] = hit_length - LENGTH_ONE;
          end else if (shrink_back) begin
            post_length[slot*OFS_W+:OFS_W] = hit_length - LENGTH_ONE;
          end else begin
            post_length[slot*OFS_W+:OFS_W] = r1_offset_reg[OFS_W-1:0] - hit_start[OFS_W-1:0];
          end
        end
      end
      if (accept && alloc[slot]) begin
        post_valid[slot] = 1'b1;
        write_slot[slot] = 1'b1;
        if (r1_beyond_reg) begin
          post_rel_start[slot*TOP_W+:TOP_W] = r1_top_reg;
          post_length[slot*OFS_W+:OFS_W] = r1_offset_reg[OFS_W-1:0] - r1_top_reg[OFS_W-1:0];
        end else begin
          post_rel_start[slot*TOP_W+:TOP_W] = r1_offset_reg + TOP_ONE;
          post_length[slot*OFS_W+:OFS_W] = hit_end[OFS_W-1:0] - r1_offset_reg[OFS_W-1:0] -
              LENGTH_ONE;
        end
      end
    end

    // Advance of the expected PSN
    // Only a packet at the expected PSN moves it. Filling a one-packet range
    // there moves it to the lowest remaining range, or to the top.
    min_other = r1_top_reg;
    for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
      slot_start = {1'b0, r1_rel_start_reg[slot*OFS_W+:OFS_W]};
      if (r1_slot_valid_reg[slot] && !r1_hit_reg[slot] && (slot_start < min_other)) begin
        min_other = slot_start;
      end
    end
    new_top = r1_top_reg;
    advance = {TOP_W{1'b0}};
    if (accept) begin
      if (r1_beyond_reg) begin
        new_top = r1_offset_reg + TOP_ONE;
      end
      if (r1_offset_reg == {TOP_W{1'b0}}) begin
        advance = (r1_beyond_reg || !free_range) ? TOP_ONE : min_other;
      end
    end
  end

  reg [          CONN_W-1:0] r2_conn_reg;
  reg [           PSN_W-1:0] r2_psn_reg;
  reg [  `VTR_VERDICT_W-1:0] r2_code_reg;
  reg                        r2_opened_reg;
  reg                        r2_closed_reg;
  reg [           PSN_W-1:0] r2_expected_reg;
  reg [           TOP_W-1:0] r2_advance_reg;
  reg [           TOP_W-1:0] r2_new_top_reg;
  reg [      GAP_RANGES-1:0] r2_slot_valid_reg;
  reg [GAP_RANGES*IDX_W-1:0] r2_index_reg;
  reg [GAP_RANGES*TOP_W-1:0] r2_rel_start_reg;
  reg [GAP_RANGES*OFS_W-1:0] r2_length_reg;
  reg [      GAP_RANGES-1:0] r2_alloc_reg;
  reg [      GAP_RANGES-1:0] r2_free_reg;
  reg [      GAP_RANGES-1:0] r2_write_reg;

  always @(posedge clk) begin
    if (r1_valid) begin
      r2_conn_reg       <= r1_conn_reg;
      r2_psn_reg        <= r1_psn_reg;
      r2_code_reg       <= code;
      r2_opened_reg     <= accept && need_new;
      r2_closed_reg     <= accept && free_range;
      r2_expected_reg   <= r1_expected_reg;
      r2_advance_reg    <= advance;
      r2_new_top_reg    <= new_top;
      r2_slot_valid_reg <= post_valid;
      r2_index_reg      <= r1_index_reg;
      r2_rel_start_reg  <= post_rel_start;
      r2_length_reg     <= post_length;
      r2_alloc_reg      <= accept ? alloc : {GAP_RANGES{1'b0}};
      r2_free_reg       <= free_slot;
      r2_write_reg      <= write_slot;
    end
  end

  // STAGE 2: SNAPSHOT
  reg [PSN_W-1:0] post_expected;
  reg [TOP_W-1:0] post_top;
  reg [TOP_W-1:0] range_start;
  reg [TOP_W-1:0] range_end;
  reg [WINDOW-1:0] missing;
  reg [WINDOW-1:0] bitmap;
  reg [GAP_RANGES*ENTRY_W-1:0] entry;
  reg [TOP_W-1:0] bit_position;

  always @* begin
    post_expected = r2_expected_reg + {{(PSN_W - TOP_W) {1'b0}}, r2_advance_reg};
    post_top      = r2_new_top_reg - r2_advance_reg;
    missing       = {WINDOW{1'b0}};
    for (slot = 0; slot < GAP_RANGES; slot = slot + 1) begin
      range_start = r2_rel_start_reg[slot*TOP_W+:TOP_W] - r2_advance_reg;
      range_end   = range_start + {1'b0, r2_length_reg[slot*OFS_W+:OFS_W]};
      for (bit_index = 0; bit_index < WINDOW; bit_index = bit_index + 1) begin
        bit_position = bit_index[TOP_W-1:0];
        if (r2_slot_valid_reg[slot] && (bit_position >= range_start) &&
            (bit_position < range_end)) begin
          missing[bit_index] = 1'b1;
        end
      end
      entry[slot*ENTRY_W+OFS_W+:OFS_W] = r2_expected_reg[OFS_W-1:0] +
          r2_rel_start_reg[slot*TOP_W+:OFS_W];
      entry[slot*ENTRY_W+:OFS_W] = r2_length_reg[slot*OFS_W+:OFS_W];
    end
    for (bit_index = 0; bit_index < WINDOW; bit_index = bit_index + 1) begin
      bit_position = bit_index[TOP_W-1:0];
      bitmap[bit_index] = (bit_position < post_top) && !missing[bit_index];
    end
  end

  always @(posedge clk) begin
    if (r2_valid) begin
      m_conn       <= r2_conn_reg;
      m_psn        <= r2_psn_reg;
      m_code       <= r2_code_reg;
      m_expected   <= post_expected;
      m_bitmap     <= bitmap;
      m_gap_opened <= r2_opened_reg;
      m_gap_closed <= r2_closed_reg;
      m_top        <= post_top;
      m_slot_valid <= r2_slot_valid_reg;
      m_slot_index <= r2_index_reg;
      m_slot_entry <= entry;
      m_alloc      <= r2_alloc_reg;
      m_free       <= r2_free_reg;
      m_write      <= r2_write_reg;
    end
  end

endmodule

// Tag array of the context cache, with lookup, victim choice and lock bits.
module vtr_ctx_tags #(
    parameter LINE_COUNT = 64,
    parameter TAG_W      = 13,
    parameter LINE_W     = (LINE_COUNT > 1) ? $clog2(LINE_COUNT) : 1  // derived
) (
    input wire clk,
    input wire rst,

    // Lookup
    input  wire [ TAG_W-1:0] lookup_tag,
    output wire              hit,
    output reg  [LINE_W-1:0] hit_line,
    output wire              hit_locked,

    // Victim
    output wire              victim_found,
    output reg  [LINE_W-1:0] victim_line,
    output wire              victim_valid,
    output wire              victim_dirty,
    output wire [ TAG_W-1:0] victim_tag,

    // Updates from the lookup stage
    input wire alloc,        // victim_line takes lookup_tag, locked and clean
    input wire lock_take,    // lock hit_line
    input wire unlock,       // free hit_line
    input wire unlock_dirty, // with unlock: the line was written

    // Update from the data stage
    input wire              undo,
    input wire [LINE_W-1:0] undo_line
);

  reg     [LINE_COUNT-1:0] valid_reg;
  reg     [LINE_COUNT-1:0] lock_reg;
  reg     [LINE_COUNT-1:0] dirty_reg;
  reg     [     TAG_W-1:0] tag_reg         [0:LINE_COUNT-1];
  reg     [    LINE_W-1:0] pointer_reg;

  wire    [LINE_COUNT-1:0] hit_vector;
  wire    [LINE_COUNT-1:0] free_vector;
  wire    [LINE_COUNT-1:0] free_pick;
  wire    [LINE_COUNT-1:0] unlocked_vector;
  wire    [LINE_COUNT-1:0] upper_vector;
  wire    [LINE_COUNT-1:0] upper_pick;
  wire    [LINE_COUNT-1:0] lower_pick;
  wire    [LINE_COUNT-1:0] victim_vector;
  reg     [LINE_COUNT-1:0] above_pointer;

  integer                  i;

  // LOOKUP
  genvar line;
  generate
    for (line = 0; line < LINE_COUNT; line = line + 1) begin : g_compare
      assign hit_vector[line] = valid_reg[line] && (tag_reg[line] == lookup_tag);
    end
  endgenerate

  assign hit        = |hit_vector;
  assign hit_locked = |(hit_vector & lock_reg);

  always @* begin
    hit_line = {LINE_W{1'b0}};
    for (i = 0; i < LINE_COUNT; i = i + 1) begin
      if (hit_vector[i]) begin
        hit_line = hit_line | i[LINE_W-1:0];
      end
    end
  end

  // VICTIM
  // An invalid line is taken first. Otherwise the lowest unlocked line at or
  // above the pointer, and failing that the lowest unlocked line.
  always @* begin
    for (i = 0; i < LINE_COUNT; i = i + 1) begin
      above_pointer[i] = (i[LINE_W:0] >= {1'b0, pointer_reg});
    end
  end

  assign free_vector     = ~valid_reg;
  assign free_pick       = free_vector & (~free_vector + 1'b1);
  assign unlocked_vector = ~lock_reg;
  assign upper_vector    = unlocked_vector & above_pointer;
  assign upper_pick      = upper_vector & (~upper_vector + 1'b1);
  assign lower_pick      = unlocked_vector & (~unlocked_vector + 1'b1);
  assign victim_vector   = (|free_vector) ? free_pick : ((|upper_vector) ? upper_pick : lower_pick);
  assign victim_found    = |unlocked_vector;

  always @* begin
    victim_line = {LINE_W{1'b0}};
    for (i = 0; i < LINE_COUNT; i = i + 1) begin
      if (victim_vector[i]) begin
        victim_line = victim_line | i[LINE_W-1:0];
      end
    end
  end

  assign victim_valid = valid_reg[victim_line];
  assign victim_dirty = dirty_reg[victim_line];
  assign victim_tag   = tag_reg[victim_line];

  // UPDATE
  // The undo is applied first. It never meets a lookup-stage update of the
  // same line, because that line is locked throughout.
  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {LINE_COUNT{1'b0}};
      lock_reg    <= {LINE_COUNT{1'b0}};
      dirty_reg   <= {LINE_COUNT{1'b0}};
      pointer_reg <= {LINE_W{1'b0}};
    end else begin
      if (undo) begin
        lock_reg[undo_line] <= 1'b0;
      end
      if (alloc) begin
        valid_reg[victim_line] <= 1'b1;
        lock_reg[victim_line]  <= 1'b1;
        dirty_reg[victim_line] <= 1'b0;
        pointer_reg            <= victim_line + 1'b1;
      end
      if (lock_take) begin
        lock_reg[hit_line] <= 1'b1;
      end
      if (unlock) begin
        lock_reg[hit_line] <= 1'b0;
        if (unlock_dirty) begin
          dirty_reg[hit_line] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      tag_reg[victim_line] <= lookup_tag;
    end
  end

endmodule

// Bound checker for vtr_ctx_tags: tag uniqueness and lock bit rules.
module vtr_ctx_tags_chk #(
    parameter LINE_COUNT = 64,
    parameter TAG_W      = 13,
    parameter LINE_W     = 6
) (
    input logic                  clk,
    input logic                  rst,
    input logic [     TAG_W-1:0] lookup_tag,
    input logic                  hit,
    input logic [    LINE_W-1:0] hit_line,
    input logic                  hit_locked,
    input logic                  victim_found,
    input logic [    LINE_W-1:0] victim_line,
    input logic                  alloc,
    input logic                  lock_take,
    input logic                  unlock,
    input logic                  undo,
    input logic [    LINE_W-1:0] undo_line,
    input logic [LINE_COUNT-1:0] valid_reg,
    input logic [LINE_COUNT-1:0] lock_reg,
    input logic [LINE_COUNT-1:0] dirty_reg
);

  logic [TAG_W-1:0] tags[LINE_COUNT];

  // GHOST TAGS
  // The tag array itself is not reset, so the checker keeps its own copy.
  always @(posedge clk) begin
    if (alloc) begin
      tags[victim_line] <= lookup_tag;
    end
  end

  // UNIQUE TAGS
  always @(posedge clk) begin
    if (!rst) begin
      for (int line = 0; line < LINE_COUNT; line++) begin
        if (valid_reg[line]) begin
          for (int other = line + 1; other < LINE_COUNT; other++) begin
            a_unique_tag :
            assert (!(valid_reg[other] && tags[other] == tags[line]))
            else $error("%m: lines %0d and %0d hold the same tag %h", line, other, tags[line]);
          end
        end
      end
    end
  end

  // LOCK BITS
  a_lock_only_valid :
  assert property (@(posedge clk) disable iff (rst) (lock_reg & ~valid_reg) == '0)
  else $error("%m: an invalid line is locked");

  a_dirty_only_valid :
  assert property (@(posedge clk) disable iff (rst) (dirty_reg & ~valid_reg) == '0)
  else $error("%m: an invalid line is dirty");

  a_alloc_on_miss :
  assert property (@(posedge clk) disable iff (rst) alloc |-> !hit && victim_found)
  else $error("%m: allocation on a hit or with no victim");

  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (rst) alloc |-> !lock_reg[victim_line])
  else $error("%m: locked line %0d chosen as victim", victim_line);

  a_take_unlocked :
  assert property (@(posedge clk) disable iff (rst) lock_take |-> hit && !hit_locked)
  else $error("%m: lock taken on a locked or missing line");

  a_unlock_locked :
  assert property (@(posedge clk) disable iff (rst) unlock |-> hit && hit_locked)
  else $error("%m: writeback or release of a record that is not locked");

  a_undo_locked :
  assert property (@(posedge clk) disable iff (rst) undo |-> lock_reg[undo_line])
  else $error("%m: undo of unlocked line %0d", undo_line);

  a_one_update :
  assert property (@(posedge clk) disable iff (rst) $onehot0({alloc, lock_take, unlock}))
  else $error("%m: more than one lookup-stage update");

  a_undo_apart :
  assert property (@(posedge clk) disable iff (rst)
      undo && (alloc || lock_take || unlock) |-> (alloc ? victim_line : hit_line) != undo_line)
  else $error("%m: undo and lookup update on line %0d", undo_line);

  // COVERAGE
  c_full_cache :
  cover property (@(posedge clk) disable iff (rst) (&valid_reg) && alloc);

  c_all_locked :
  cover property (@(posedge clk) disable iff (rst) !victim_found);

  c_dirty_victim :
  cover property (@(posedge clk) disable iff (rst) alloc && dirty_reg[victim_line]);

endmodule

// Bound assertions for the receive descriptor store of the work-queue fetch.
module vtr_wq_rcache_chk #(
    parameter ENTRIES = 1024,
    parameter LIVE_W  = 11,
    parameter ENTRY_W = 10
) (
    input logic clk,
    input logic rst,

    input logic [ENTRIES-1:0] entry_free_reg,
    input logic [ENTRIES-1:0] page_free_reg,
    input logic [ENTRY_W-1:0] entry_first_reg,
    input logic               entry_first_valid_reg,
    input logic [ENTRY_W-1:0] page_first_reg,
    input logic               page_first_valid_reg,
    input logic [ LIVE_W-1:0] live_reg,
    input logic               w_shared_insert_reg,
    input logic               w_shared_remove_reg,
    input logic [ENTRY_W-1:0] entry,
    input logic               page_take,
    input logic               own_insert,
    input logic               held_reg,
    input logic               m_valid,
    input logic               m_hit,
    input logic               m_own
);

  // FREE ENTRIES AND PAGES
  a_entry_free :
  assert property (@(posedge clk) disable iff (rst) !rst && w_shared_insert_reg |->
      entry_free_reg != '0)
  else $error("%m: shared insert with no free entry");

  a_entry_once :
  assert property (@(posedge clk) disable iff (rst) !rst && w_shared_remove_reg |->
      !entry_free_reg[entry])
  else $error("%m: entry %0d given back twice", entry);

  a_page_free :
  assert property (@(posedge clk) disable iff (rst) !rst && page_take |-> page_free_reg != '0)
  else $error("%m: new page with none free");

  // The next entry and page are held free and are empty only when none is.
  a_entry_first_free :
  assert property (@(posedge clk) disable iff (rst) !rst |->
      entry_first_valid_reg == (entry_free_reg != '0) &&
      (!entry_first_valid_reg || entry_free_reg[entry_first_reg]))
  else $error("%m: next entry %0d is not free", entry_first_reg);

  a_page_first_free :
  assert property (@(posedge clk) disable iff (rst) !rst |->
      page_first_valid_reg == (page_free_reg != '0) &&
      (!page_first_valid_reg || page_free_reg[page_first_reg]))
  else $error("%m: next page %0d is not free", page_first_reg);

  a_live_bound :
  assert property (@(posedge clk) disable iff (rst) !rst |-> live_reg <= ENTRIES)
  else $error("%m: %0d shared entries in use", live_reg);

  // PAGE RAM
  // A held page write is written in the next cycle without a read, which
  // always comes before the next insert's write.
  a_held_alone :
  assert property (@(posedge clk) disable iff (rst) !rst && held_reg |-> !w_shared_insert_reg)
  else $error("%m: page write while another is held");

  c_held :
  cover property (@(posedge clk) disable iff (rst) held_reg);

  // OWN ENTRIES
  // An own entry is taken only with every shared entry in use.
  a_own_last :
  assert property (@(posedge clk) disable iff (rst) !rst && own_insert |-> live_reg == ENTRIES)
  else $error("%m: own entry taken with %0d shared entries in use", live_reg);

  a_own_hit :
  assert property (@(posedge clk) disable iff (rst) !rst && m_valid && m_own |-> m_hit)
  else $error("%m: own entry reported without a hit");

endmodule

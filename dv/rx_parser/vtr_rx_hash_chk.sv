// Bound checker for the connection hash table: lookup spacing and command answers.
module vtr_rx_hash_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_lookup_valid,
    input logic s_cmd_valid,
    input logic s_cmd_ready,
    input logic m_cmd_done_valid,
    input logic [2:0] cmd_state_reg,
    input logic ram_en,
    input logic ram_we
);

  // Lookups come at most every other cycle, so a command always finds a
  // free cycle for its read and its write.
  a_lookup_spacing :
  assert property (@(posedge clk) disable iff (rst) !rst && s_lookup_valid |=> !s_lookup_valid)
  else $error("%m: lookups in two consecutive cycles");

  a_no_lookup_in_sweep :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_lookup_valid)
  else $error("%m: lookup during the initialization sweep");

  // Every accepted command is answered once, and before the next is taken
  int unsigned open_commands;

  always @(posedge clk) begin
    if (rst) begin
      open_commands <= 0;
    end else begin
      open_commands <= open_commands + (s_cmd_valid && s_cmd_ready) - m_cmd_done_valid;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (rst) m_cmd_done_valid |-> open_commands == 1)
  else $error("%m: command answer without an open command");

  a_one_command :
  assert property (@(posedge clk) disable iff (rst) open_commands <= 1)
  else $error("%m: two commands open");

  a_command_progress :
  assert property (@(posedge clk) disable iff (rst)
                   !rst && (cmd_state_reg != 3'd0) |-> ##[0:8] (cmd_state_reg == 3'd0))
  else $error("%m: command stuck");

  a_write_known :
  assert property (@(posedge clk) disable iff (rst) ram_en |-> !$isunknown(ram_we))
  else $error("%m: unknown table write enable");

endmodule

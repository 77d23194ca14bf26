// Stop table invariants of the packet builder.
module vtr_tx_stop_chk #(
    parameter HOLDS = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             sweep_reg,
    input logic             state_valid_reg,
    input logic [HOLDS-1:0] hold_valid_reg,
    input logic             hold_write
);

  // A held fault reaches the table within two turns of the other sources and
  // the register block's writes, which come at most every other cycle.
  genvar hold;
  generate
    for (hold = 0; hold < HOLDS; hold++) begin : g_hold
      a_hold_written :
      assert property (@(posedge clk) disable iff (rst || sweep_reg)
                       hold_valid_reg[hold] |-> ##[0:7] !hold_valid_reg[hold])
      else $error("%m: a held stop waited more than 7 cycles for the table");
    end
  endgenerate

  a_state_first :
  assert property (@(posedge clk) disable iff (rst) state_valid_reg |-> !hold_write)
  else $error("%m: a held stop took the write port from the register block");

  a_state_spaced :
  assert property (@(posedge clk) disable iff (rst) state_valid_reg |=> !state_valid_reg)
  else $error("%m: two state writes in consecutive cycles");

endmodule

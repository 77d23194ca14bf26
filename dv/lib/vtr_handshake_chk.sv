// Valid/ready rules for one stream interface.
module vtr_handshake_chk #(
    parameter WIDTH = 1
) (
    input logic             clk,
    input logic             rst,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // VALID AND DATA HOLD
  // The antecedent samples rst as well, because the disable condition is
  // read after a synchronous reset has already been released in the same
  // time step, and an attempt started in the last reset cycle would
  // otherwise run on into the cleared state.
  a_valid_holds :
  assert property (@(posedge clk) disable iff (rst) !rst && valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (rst) !rst && valid && !ready |=> $stable(data))
  else $error("%m: data changed while valid waited for ready");

  // KNOWN CONTROL
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(valid))
  else $error("%m: valid is unknown out of reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (rst) valid |-> !$isunknown(ready))
  else $error("%m: ready is unknown while valid");

endmodule

// Start and done rules of one translation resolver.
module vtr_plc_resolve_chk (
    input logic clk,
    input logic rst,
    input logic start,
    input logic idle,
    input logic done
);

  // A resolver takes a new access only while it has none in hand.
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (rst) !rst && start |-> idle)
  else $error("%m: access started while the resolver was busy");

  // Done is a single-cycle pulse that ends an access and never meets a start.
  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) !rst && done |-> !start && !idle)
  else $error("%m: done raised outside an access");

endmodule

bind vtr_plc_resolve vtr_plc_resolve_chk u_vtr_plc_resolve_chk (
    .clk  (clk),
    .rst  (rst),
    .start(start),
    .idle (idle),
    .done (done)
);

// Stop list invariants of the packet builder.
module vtr_tx_stop_chk #(
    parameter STOP_COUNT = 8,
    parameter COUNT_W    = 7
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  pkt_freed,
    input logic [   COUNT_W-1:0] in_flight_reg,
    input logic [STOP_COUNT-1:0] entry_valid_reg,
    input logic                  stop_take,
    input logic [   COUNT_W-1:0] stop_left
);

  // Every packet between hand-off and free sits in the packet queue (16) or
  // a slot (32).
  a_in_flight_bounded :
  assert property (@(posedge clk) disable iff (rst) in_flight_reg <= 48)
  else $error("%m: more packets in flight than the queue and slots hold");

  a_free_in_flight :
  assert property (@(posedge clk) disable iff (rst) pkt_freed |-> in_flight_reg != 0)
  else $error("%m: slot freed with no packet in flight");

  // The record update's output queue holds up to four more written-back
  // packets.
  a_stop_left_bounded :
  assert property (@(posedge clk) disable iff (rst) stop_take |-> stop_left <= 52)
  else $error("%m: stop counts more packets ahead than can be in flight");

  a_take_with_room :
  assert property (@(posedge clk) disable iff (rst) stop_take |-> !(&entry_valid_reg))
  else $error("%m: stop taken with every entry in use");

endmodule

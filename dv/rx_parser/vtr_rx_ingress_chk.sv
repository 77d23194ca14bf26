// Bound checker for the receive intake: verdict pipeline timing.
module vtr_rx_ingress_chk (
    input logic clk,
    input logic rst,
    input logic take,
    input logic s_axis_rx_tlast,
    input logic crc_valid,
    input logic csum_valid,
    input logic e2_valid_reg,
    input logic e5_valid_reg,
    input logic in_frame_reg
);

  // The CRC and checksum verdicts are read at fixed stages of the frame end
  // pipeline, so their strobes must line up with those stages.
  a_crc_aligned :
  assert property (@(posedge clk) disable iff (rst) crc_valid == e2_valid_reg)
  else $error("%m: CRC verdict out of step with the frame end");

  a_csum_aligned :
  assert property (@(posedge clk) disable iff (rst) csum_valid == e5_valid_reg)
  else $error("%m: checksum verdict out of step with the frame end");

  // Each frame has one header event, so a last beat is followed by the next
  // frame's first beat
  a_frame_ends :
  assert property (@(posedge clk) disable iff (rst)
                   !rst && take && s_axis_rx_tlast |=> !in_frame_reg)
  else $error("%m: frame did not end at its last beat");

endmodule

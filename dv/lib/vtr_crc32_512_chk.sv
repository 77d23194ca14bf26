// Bound checker for vtr_crc32_512: frame structure and fixed latency.
module vtr_crc32_512_chk (
    input logic       clk,
    input logic       rst,
    input logic       s_valid,
    input logic       s_first,
    input logic       s_last,
    input logic [5:0] s_start,
    input logic [5:0] s_end,
    input logic       m_valid
);

  localparam int LATENCY = 2;

  logic in_frame;

  always @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
    end else if (s_valid) begin
      in_frame <= !s_last;
    end
  end

  // FRAMES
  a_first_after_last :
  assert property (@(posedge clk) disable iff (rst) s_valid && !in_frame |-> s_first)
  else $error("%m: frame starts without s_first");

  a_range_order :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_first && s_last |-> s_start <= s_end)
  else $error("%m: single-beat frame with start %0d after end %0d", s_start, s_end);

  a_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(s_valid))
  else $error("%m: s_valid is unknown out of reset");

  // LATENCY
  a_result_follows_last :
  assert property (@(posedge clk) disable iff (rst) !rst && s_valid && s_last |-> ##LATENCY m_valid)
  else $error("%m: no result %0d cycles after a last beat", LATENCY);

  a_result_has_last :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> $past(s_valid && s_last, LATENCY))
  else $error("%m: result without a last beat %0d cycles before", LATENCY);

endmodule

// Bound checker for vtr_fifo: occupancy, flags and data order.
module vtr_fifo_chk #(
    parameter WIDTH       = 32,
    parameter DEPTH       = 16,
    parameter ALMOST_FULL = DEPTH - 1,
    parameter BYPASS      = 0,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   almost_full
);

  logic                    push;
  logic                    pop;
  int unsigned             ghost_count;
  logic        [WIDTH-1:0] expected    [$];

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // PARAMETERS
  initial begin
    a_depth_power_of_two :
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("%m: DEPTH %0d is not a power of two of 2 or more", DEPTH);
    a_almost_full_range :
    assert (ALMOST_FULL >= 1 && ALMOST_FULL <= DEPTH)
    else $error("%m: ALMOST_FULL %0d is outside 1 to DEPTH", ALMOST_FULL);
  end

  // GHOST COUNT AND SCOREBOARD
  always @(posedge clk) begin
    if (rst) begin
      ghost_count <= 0;
      expected.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (expected.size() != 0 && m_data == expected[0])
        else $error("%m: popped data out of order");
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (push) begin
        expected.push_back(s_data);
      end
      ghost_count <= ghost_count + push - pop;
    end
  end

  // OCCUPANCY
  a_count_matches :
  assert property (@(posedge clk) disable iff (rst) 32'(count) == ghost_count)
  else $error("%m: count %0d, expected %0d", count, ghost_count);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (rst) s_ready |-> ghost_count < DEPTH)
  else $error("%m: ready while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> ghost_count != 0)
  else $error("%m: valid while empty");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && ghost_count < DEPTH |-> s_ready)
  else $error("%m: not ready with room");

  a_output_progress :
  assert property (@(posedge clk) disable iff (rst) !rst && ghost_count != 0 |-> ##[0:2] m_valid)
  else $error("%m: entries held but no valid");

  // A bypassed RAM queue must show its head as the flop queue does, in the
  // cycle after the push, because users pair it with a flop queue.
  if (BYPASS != 0) begin : g_bypass
    a_valid_when_held :
    assert property (@(posedge clk) disable iff (rst) m_valid == (ghost_count != 0))
    else $error("%m: valid %0d with %0d held", m_valid, ghost_count);
  end

  a_almost_full :
  assert property (@(posedge clk) disable iff (rst) almost_full == (ghost_count >= ALMOST_FULL))
  else $error("%m: almost_full disagrees with the count");

  // STREAM RULES
  vtr_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_input_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  vtr_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_output_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

endmodule

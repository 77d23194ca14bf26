// Bound checker for vtr_skid: capacity, order and full throughput.
module vtr_skid_chk #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic                    push;
  logic                    pop;
  int unsigned             ghost_count;
  logic        [WIDTH-1:0] expected    [$];

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // GHOST COUNT AND SCOREBOARD
  always @(posedge clk) begin
    if (rst) begin
      ghost_count <= 0;
      expected.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (expected.size() != 0 && m_data == expected[0])
        else $error("%m: output data out of order");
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

  // CAPACITY
  a_two_entries :
  assert property (@(posedge clk) disable iff (rst) ghost_count <= 2)
  else $error("%m: more than two entries held");

  a_ready_registered :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> s_ready == (ghost_count < 2))
  else $error("%m: ready disagrees with the occupancy");

  a_no_bubble :
  assert property (@(posedge clk) disable iff (rst) ghost_count != 0 |-> m_valid)
  else $error("%m: entry held without valid");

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

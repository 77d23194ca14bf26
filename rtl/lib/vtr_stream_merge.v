// Round-robin merge of several valid/ready streams of one width.
module vtr_stream_merge #(
    parameter N     = 2,
    parameter WIDTH = 32
) (
    input  wire               clk,
    input  wire               rst,
    input  wire [      N-1:0] s_valid,
    output wire [      N-1:0] s_ready,
    input  wire [N*WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data
);

  localparam INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  wire [          N-1:0] grant;
  wire [INDEX_WIDTH-1:0] grant_index;
  wire                   grant_valid;
  wire                   slice_ready;
  wire                   accept;

  vtr_rr_arb #(
      .N(N)
  ) arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (s_valid),
      .accept     (accept),
      .lock       (1'b0),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign accept  = grant_valid && slice_ready;
  assign s_ready = grant & {N{slice_ready}};

  // OUTPUT SLICE
  vtr_skid #(
      .WIDTH(WIDTH)
  ) slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(grant_valid),
      .s_ready(slice_ready),
      .s_data (s_data[grant_index*WIDTH+:WIDTH]),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

endmodule

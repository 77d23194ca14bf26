// Link model joining two instances back to back, one lane each way.
module vtr_link #(
    parameter int SALT = 1
) (
    input logic clk,
    input logic rst_a,
    input logic rst_b,

    input  logic [511:0] s_axis_a_tdata,
    input  logic [ 63:0] s_axis_a_tkeep,
    input  logic         s_axis_a_tlast,
    input  logic         s_axis_a_tvalid,
    output logic         s_axis_a_tready,

    output logic [511:0] m_axis_a_tdata,
    output logic [ 63:0] m_axis_a_tkeep,
    output logic         m_axis_a_tlast,
    output logic         m_axis_a_tuser,
    output logic         m_axis_a_tvalid,
    input  logic         m_axis_a_tready,

    input  logic [511:0] s_axis_b_tdata,
    input  logic [ 63:0] s_axis_b_tkeep,
    input  logic         s_axis_b_tlast,
    input  logic         s_axis_b_tvalid,
    output logic         s_axis_b_tready,

    output logic [511:0] m_axis_b_tdata,
    output logic [ 63:0] m_axis_b_tkeep,
    output logic         m_axis_b_tlast,
    output logic         m_axis_b_tuser,
    output logic         m_axis_b_tvalid,
    input  logic         m_axis_b_tready
);

  // A to B
  vtr_link_lane #(
      .SALT(SALT * 2)
  ) ab (
      .clk          (clk),
      .rst_tx       (rst_a),
      .rst_rx       (rst_b),
      .s_axis_tdata (s_axis_a_tdata),
      .s_axis_tkeep (s_axis_a_tkeep),
      .s_axis_tlast (s_axis_a_tlast),
      .s_axis_tvalid(s_axis_a_tvalid),
      .s_axis_tready(s_axis_a_tready),
      .m_axis_tdata (m_axis_b_tdata),
      .m_axis_tkeep (m_axis_b_tkeep),
      .m_axis_tlast (m_axis_b_tlast),
      .m_axis_tuser (m_axis_b_tuser),
      .m_axis_tvalid(m_axis_b_tvalid),
      .m_axis_tready(m_axis_b_tready)
  );

  // B to A
  vtr_link_lane #(
      .SALT(SALT * 2 + 1)
  ) ba (
      .clk          (clk),
      .rst_tx       (rst_b),
      .rst_rx       (rst_a),
      .s_axis_tdata (s_axis_b_tdata),
      .s_axis_tkeep (s_axis_b_tkeep),
      .s_axis_tlast (s_axis_b_tlast),
      .s_axis_tvalid(s_axis_b_tvalid),
      .s_axis_tready(s_axis_b_tready),
      .m_axis_tdata (m_axis_a_tdata),
      .m_axis_tkeep (m_axis_a_tkeep),
      .m_axis_tlast (m_axis_a_tlast),
      .m_axis_tuser (m_axis_a_tuser),
      .m_axis_tvalid(m_axis_a_tvalid),
      .m_axis_tready(m_axis_a_tready)
  );

endmodule

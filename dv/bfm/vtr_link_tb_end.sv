// Frame source and sink standing in for one instance in the link model test.
module vtr_link_tb_end #(
    parameter int SALT = 1
) (
    input logic clk,
    input logic rst,

    output logic [511:0] m_axis_tdata,
    output logic [ 63:0] m_axis_tkeep,
    output logic         m_axis_tlast,
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,

    input  logic [511:0] s_axis_tdata,
    input  logic [ 63:0] s_axis_tkeep,
    input  logic         s_axis_tlast,
    input  logic         s_axis_tuser,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready
);
  import vtr_dv_pkg::*;

  int start_percent = 50;  // chance a waiting frame starts in a given cycle
  int ready_percent = 70;
  bit gap_inside = 0;  // breaks the transmit rule for the negative check

  vtr_frame to_send[$];
  vtr_frame received[$];
  vtr_frame sending;
  vtr_frame receiving;
  int send_beat;
  longint cycle;
  vtr_rng rng;
  int sent_frames;

  initial rng = new(plusarg_seed(), 64'(SALT) + 64'h5E);

  function automatic void present();
    bit [511:0] data;
    bit [63:0] keep;
    int first;
    int count;
    first = send_beat * 64;
    count = sending.size() - first;
    if (count > 64) count = 64;
    data = '0;
    keep = '0;
    for (int lane = 0; lane < count; lane++) begin
      data[8*lane+:8] = sending.data[first+lane];
      keep[lane] = 1'b1;
    end
    m_axis_tvalid <= 1'b1;
    m_axis_tdata  <= data;
    m_axis_tkeep  <= keep;
    m_axis_tlast  <= first + 64 >= sending.size();
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      sending   = null;
      receiving = null;
      m_axis_tvalid <= 1'b0;
      s_axis_tready <= 1'b0;
    end else begin
      // Transmit, with tvalid held high from the first beat to the last
      if (m_axis_tvalid && m_axis_tready) begin
        send_beat++;
        if (m_axis_tlast) begin
          sending = null;
          sent_frames++;
        end
      end
      if (!m_axis_tvalid || m_axis_tready) begin
        if (sending == null && to_send.size() != 0 && rng.percent(unsigned'(start_percent))) begin
          sending   = to_send.pop_front();
          send_beat = 0;
        end
        if (sending != null && !(gap_inside && send_beat == 1 && m_axis_tvalid)) present();
        else m_axis_tvalid <= 1'b0;
      end

      // Receive
      if (s_axis_tvalid && s_axis_tready) begin
        if (receiving == null) receiving = new();
        for (int lane = 0; lane < 64; lane++)
        if (s_axis_tkeep[lane]) receiving.data.push_back(s_axis_tdata[8*lane+:8]);
        if (s_axis_tlast) begin
          receiving.mac_error = s_axis_tuser;
          receiving.cycle = cycle;
          received.push_back(receiving);
          receiving = null;
        end
      end
      s_axis_tready <= rng.percent(unsigned'(ready_percent));
    end
  end

endmodule

// Formal harness for the completion unit at 2 CQs and 2 vectors.
`include "vtr_defs.vh"

module vtr_completion_formal (
    input logic       clk,
    input logic       rst,
    input logic       s_scqe_valid,
    input logic       s_scqe_cq,
    input logic       s_rcqe_valid,
    input logic       s_rcqe_cq,
    input logic       s_cqdb_valid,
    input logic       s_event_irq_valid,
    input logic       m_cq_event_ready,
    input logic       m_cqe_aw_ready,
    input logic       m_cqe_w_ready,
    input logic       s_cqe_b_valid,
    input logic       s_cqe_b_error,
    input logic       m_msix_aw_ready,
    input logic       m_msix_w_ready,
    input logic       s_msix_b_valid,
    input logic       s_msix_b_error
);

  localparam int CQ_COUNT = 2;
  localparam int VECTOR_COUNT = 2;
  localparam int TICK_CYCLES = 4;
  localparam int SEQ_W = 5;
  localparam int WRITES = 16;  // CQE writes tracked between W and B
  localparam logic [31:0] VECTOR_BASE = 32'h0000_0100;  // vector v at VECTOR_BASE + 64 v

  // DEVICE UNDER TEST
  logic         init_done;
  logic         s_cmd_valid;
  logic         s_cmd_ready;
  logic [  1:0] s_cmd_op;
  logic [  0:0] s_cmd_index;
  logic [127:0] s_cmd_data;
  logic         m_cmd_done_valid;
  logic [  7:0] m_cmd_done_status;
  logic         s_cqdb_ready;
  logic         s_scqe_ready;
  logic         s_rcqe_ready;
  logic [ 63:0] s_scqe_wr_id;
  logic [ 63:0] s_rcqe_wr_id;
  logic         s_event_irq_ready;
  logic         m_cqe_aw_valid;
  logic [ 63:0] m_cqe_aw_addr;
  logic         m_cqe_w_valid;
  logic [511:0] m_cqe_w_data;
  logic [ 63:0] m_cqe_w_strb;
  logic         s_cqe_b_ready;
  logic         m_msix_aw_valid;
  logic [ 63:0] m_msix_aw_addr;
  logic         m_msix_w_valid;
  logic         s_msix_b_ready;

  vtr_completion #(
      .CQ_COUNT    (CQ_COUNT),
      .VECTOR_COUNT(VECTOR_COUNT),
      .TICK_CYCLES (TICK_CYCLES)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .s_cmd_valid        (s_cmd_valid),
      .s_cmd_ready        (s_cmd_ready),
      .s_cmd_op           (s_cmd_op),
      .s_cmd_index        (s_cmd_index),
      .s_cmd_data         (s_cmd_data),
      .m_cmd_done_valid   (m_cmd_done_valid),
      .m_cmd_done_status  (m_cmd_done_status),
      .s_cqdb_valid       (s_cqdb_valid),
      .s_cqdb_ready       (s_cqdb_ready),
      .s_cqdb_cq          (1'b0),
      .s_cqdb_consumer    (16'd0),
      .s_cqdb_arm         (1'b1),
      .s_scqe_valid       (s_scqe_valid),
      .s_scqe_ready       (s_scqe_ready),
      .s_scqe_conn        ('0),
      .s_scqe_gen         ('0),
      .s_scqe_cq          (s_scqe_cq),
      .s_scqe_wr_id       (s_scqe_wr_id),
      .s_scqe_byte_count  (32'd0),
      .s_scqe_index       (16'd0),
      .s_scqe_opcode      (8'd1),
      .s_scqe_status      (8'd0),
      .s_rcqe_valid       (s_rcqe_valid),
      .s_rcqe_ready       (s_rcqe_ready),
      .s_rcqe_conn        ('0),
      .s_rcqe_gen         ('0),
      .s_rcqe_cq          (s_rcqe_cq),
      .s_rcqe_wr_id       (s_rcqe_wr_id),
      .s_rcqe_byte_count  (32'd0),
      .s_rcqe_index       (16'd0),
      .s_rcqe_status      (8'd0),
      .m_cq_event_valid   (),
      .m_cq_event_ready   (m_cq_event_ready),
      .m_cq_event_cq      (),
      .m_cq_event_cause   (),
      .s_event_irq_valid  (s_event_irq_valid),
      .s_event_irq_ready  (s_event_irq_ready),
      .s_event_irq_vector (1'b1),
      .stat_cq_overflow   (),
      .stat_doorbell_error(),
      .stat_msix_error    (),
      .m_cqe_aw_valid     (m_cqe_aw_valid),
      .m_cqe_aw_ready     (m_cqe_aw_ready),
      .m_cqe_aw_addr      (m_cqe_aw_addr),
      .m_cqe_aw_len       (),
      .m_cqe_w_valid      (m_cqe_w_valid),
      .m_cqe_w_ready      (m_cqe_w_ready),
      .m_cqe_w_data       (m_cqe_w_data),
      .m_cqe_w_strb       (m_cqe_w_strb),
      .m_cqe_w_last       (),
      .s_cqe_b_valid      (s_cqe_b_valid),
      .s_cqe_b_ready      (s_cqe_b_ready),
      .s_cqe_b_error      (s_cqe_b_error),
      .m_msix_aw_valid    (m_msix_aw_valid),
      .m_msix_aw_ready    (m_msix_aw_ready),
      .m_msix_aw_addr     (m_msix_aw_addr),
      .m_msix_aw_len      (),
      .m_msix_w_valid     (m_msix_w_valid),
      .m_msix_w_ready     (m_msix_w_ready),
      .m_msix_w_data      (),
      .m_msix_w_strb      (),
      .m_msix_w_last      (),
      .s_msix_b_valid     (s_msix_b_valid),
      .s_msix_b_ready     (s_msix_b_ready),
      .s_msix_b_error     (s_msix_b_error)
  );

  // SETUP
  // Creates CQ 0 and CQ 1 (16 entries, vector 0, moderation count 1, no
  // moderation time) and unmasks vectors 0 and 1, one command at a time.
  logic [2:0] setup_step;
  logic       setup_sent;
  logic       traffic;

  assign traffic = setup_step == 3'd4;

  always @* begin
    s_cmd_valid = init_done && !traffic && !setup_sent;
    s_cmd_op    = setup_step[1] ? 2'd3 : 2'd0;
    s_cmd_index = setup_step[0];
    s_cmd_data  = '0;
    if (!setup_step[1]) begin
      s_cmd_data[31:0]   = {2'd0, 6'd0, 4'd0, 4'd4, 6'd0, 9'd0, setup_step[0]};
      s_cmd_data[63:32]  = setup_step[0] ? 32'h0002_0000 : 32'h0001_0000;
      s_cmd_data[127:96] = {16'd0, 16'd1};
    end else begin
      s_cmd_data[31:0]  = {31'd0, setup_step[0]};
      s_cmd_data[63:32] = VECTOR_BASE + {25'd0, setup_step[0], 6'd0};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      setup_step <= '0;
      setup_sent <= 1'b0;
    end else if (s_cmd_valid && s_cmd_ready) begin
      setup_sent <= 1'b1;
    end else if (m_cmd_done_valid) begin
      setup_sent <= 1'b0;
      setup_step <= setup_step + 3'd1;
    end
  end

  // POSTING
  // Each channel numbers its CQEs and puts the channel, the CQ and the number
  // in the work id, which the CQE carries back.
  logic [SEQ_W-1:0] posted [2];
  logic             scqe_take;
  logic             rcqe_take;

  assign scqe_take    = s_scqe_valid && s_scqe_ready;
  assign rcqe_take    = s_rcqe_valid && s_rcqe_ready;
  assign s_scqe_wr_id = {57'd0, s_scqe_cq, 1'b0, posted[0]};
  assign s_rcqe_wr_id = {57'd0, s_rcqe_cq, 1'b1, posted[1]};

  always @(posedge clk) begin
    if (rst) begin
      posted[0] <= '0;
      posted[1] <= '0;
    end else begin
      if (scqe_take) posted[0] <= posted[0] + 1'b1;
      if (rcqe_take) posted[1] <= posted[1] + 1'b1;
    end
  end

  // CQE WRITES
  logic             cqe_aw_take;
  logic             cqe_w_take;
  logic             cqe_b_take;
  logic [    255:0] cqe;
  logic [SEQ_W-1:0] written_seq;
  logic             written_channel;
  logic             written_cq;
  logic [      4:0] cqe_aws;
  logic [      4:0] cqe_ws;
  logic [      4:0] cqe_bs;
  logic [SEQ_W-1:0] entry_seq     [WRITES];
  logic             entry_channel [WRITES];
  logic             entry_cq      [WRITES];
  logic [SEQ_W:0]   last_written  [2][2];  // by CQ and channel, bit SEQ_W set before the first
  logic [      4:0] open_writes;

  assign cqe_aw_take     = m_cqe_aw_valid && m_cqe_aw_ready;
  assign cqe_w_take      = m_cqe_w_valid && m_cqe_w_ready;
  assign cqe_b_take      = s_cqe_b_valid && s_cqe_b_ready;
  assign cqe             = m_cqe_w_strb[0] ? m_cqe_w_data[255:0] : m_cqe_w_data[511:256];
  assign written_seq     = cqe[SEQ_W-1:0];
  assign written_channel = cqe[5];
  assign written_cq      = cqe[6];
  assign open_writes     = cqe_ws - cqe_bs;

  always @(posedge clk) begin
    if (rst) begin
      cqe_aws <= '0;
      cqe_ws  <= '0;
      cqe_bs  <= '0;
      for (int q = 0; q < 2; q++) begin
        last_written[q][0] <= {1'b1, {SEQ_W{1'b0}}};
        last_written[q][1] <= {1'b1, {SEQ_W{1'b0}}};
      end
      for (int i = 0; i < WRITES; i++) begin
        entry_seq[i]     <= '0;
        entry_channel[i] <= 1'b0;
        entry_cq[i]      <= 1'b0;
      end
    end else begin
      if (cqe_aw_take) cqe_aws <= cqe_aws + 5'd1;
      if (cqe_b_take) cqe_bs <= cqe_bs + 5'd1;
      if (cqe_w_take) begin
        cqe_ws <= cqe_ws + 5'd1;
        entry_seq[cqe_ws[3:0]]     <= written_seq;
        entry_channel[cqe_ws[3:0]] <= written_channel;
        entry_cq[cqe_ws[3:0]]      <= written_cq;
        last_written[written_cq][written_channel] <= {1'b0, written_seq};
      end
    end
  end

  // FENCES
  // An event message must follow the B responses of every CQE posted before
  // its request was taken. The arm doorbell of CQ 0 is rung once, so every
  // message on vector 0 announces at least the CQEs of CQ 0 posted before it.
  logic             event_open;      // request taken, message not yet issued
  logic [SEQ_W-1:0] event_mark [2];  // CQEs posted per channel at the request
  logic [SEQ_W-1:0] event_done [2];  // marks of the events whose message left
  logic             armed;
  logic [SEQ_W-1:0] arm_mark   [2];
  logic             arm_done;
  logic             msix_aw_take;
  logic             msix_vector;
  logic [      3:0] msix_aws;
  logic [      3:0] msix_ws;
  logic [      3:0] msix_bs;

  assign msix_aw_take = m_msix_aw_valid && m_msix_aw_ready;
  assign msix_vector  = m_msix_aw_addr[6];

  always @(posedge clk) begin
    if (rst) begin
      event_open <= 1'b0;
      armed      <= 1'b0;
      arm_done   <= 1'b0;
      msix_aws   <= '0;
      msix_ws    <= '0;
      msix_bs    <= '0;
      for (int ch = 0; ch < 2; ch++) begin
        event_mark[ch] <= '0;
        event_done[ch] <= '0;
        arm_mark[ch]   <= '0;
      end
    end else begin
      if (s_event_irq_valid && s_event_irq_ready) begin
        event_open    <= 1'b1;
        event_mark[0] <= posted[0];
        event_mark[1] <= posted[1];
      end
      if (s_cqdb_valid && s_cqdb_ready) begin
        armed       <= 1'b1;
        arm_mark[0] <= posted[0];
        arm_mark[1] <= posted[1];
      end
      if (msix_aw_take && msix_vector) begin
        event_open    <= 1'b0;
        event_done[0] <= event_mark[0];
        event_done[1] <= event_mark[1];
      end
      if (msix_aw_take && !msix_vector) arm_done <= 1'b1;
      if (msix_aw_take) msix_aws <= msix_aws + 4'd1;
      if (m_msix_w_valid && m_msix_w_ready) msix_ws <= msix_ws + 4'd1;
      if (s_msix_b_valid && s_msix_b_ready) msix_bs <= msix_bs + 4'd1;
    end
  end

  // ENVIRONMENT
  // One reset at the start. Inputs hold until taken. Traffic starts after the
  // setup. CQEs name existing CQs, at most one event request waits for its
  // message, and B responses come only for writes whose AW and W have gone.
  logic first_cycle = 1'b1;
  logic scqe_wait;
  logic scqe_cq_reg;
  logic rcqe_wait;
  logic rcqe_cq_reg;
  logic cqdb_wait;
  logic cqdb_sent;
  logic irq_wait;
  logic cqe_b_wait;
  logic cqe_b_error_reg;
  logic msix_b_wait;
  logic msix_b_error_reg;

  always @(posedge clk) begin
    first_cycle      <= 1'b0;
    scqe_wait        <= s_scqe_valid && !s_scqe_ready;
    scqe_cq_reg      <= s_scqe_cq;
    rcqe_wait        <= s_rcqe_valid && !s_rcqe_ready;
    rcqe_cq_reg      <= s_rcqe_cq;
    cqdb_wait        <= s_cqdb_valid && !s_cqdb_ready;
    irq_wait         <= s_event_irq_valid && !s_event_irq_ready;
    cqe_b_wait       <= s_cqe_b_valid && !s_cqe_b_ready;
    cqe_b_error_reg  <= s_cqe_b_error;
    msix_b_wait      <= s_msix_b_valid && !s_msix_b_ready;
    msix_b_error_reg <= s_msix_b_error;
    if (rst) cqdb_sent <= 1'b0;
    else if (s_cqdb_valid && s_cqdb_ready) cqdb_sent <= 1'b1;
  end

  always @* begin
    if (first_cycle) assume (rst);
    else assume (!rst);
    if (!traffic) assume (!s_scqe_valid && !s_rcqe_valid && !s_cqdb_valid && !s_event_irq_valid);
    if (!first_cycle && scqe_wait) assume (s_scqe_valid && s_scqe_cq == scqe_cq_reg);
    if (!first_cycle && rcqe_wait) assume (s_rcqe_valid && s_rcqe_cq == rcqe_cq_reg);
    if (!first_cycle && cqdb_wait) assume (s_cqdb_valid);
    if (!first_cycle && irq_wait) assume (s_event_irq_valid);
    if (s_cqdb_valid) assume (!cqdb_sent);
    if (s_event_irq_valid) assume (!event_open);
    if (!first_cycle && cqe_b_wait) assume (s_cqe_b_valid && s_cqe_b_error == cqe_b_error_reg);
    if (s_cqe_b_valid) assume (cqe_bs != cqe_aws && cqe_bs != cqe_ws);
    if (!first_cycle && msix_b_wait) assume (s_msix_b_valid && s_msix_b_error == msix_b_error_reg);
    if (s_msix_b_valid) assume (msix_bs != msix_aws && msix_bs != msix_ws);
    if (open_writes == WRITES) assume (!m_cqe_w_ready);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (!rst) begin
      if (!init_done) assert (!s_scqe_ready && !s_rcqe_ready && !s_cmd_ready);
      if (m_cmd_done_valid) assert (m_cmd_done_status == 8'd0);

      // Post order per CQ and channel
      if (cqe_w_take) begin
        assert (last_written[written_cq][written_channel][SEQ_W] ||
                written_seq > last_written[written_cq][written_channel][SEQ_W-1:0]);
        assert (written_seq < posted[written_channel]);
        if (written_seq < event_done[written_channel]) assert (1'b0);
        if (arm_done && !written_cq) assert (!(written_seq < arm_mark[written_channel]));
      end

      // Messages after the B responses they wait for
      if (m_msix_aw_valid) begin
        assert (m_msix_aw_addr[63:7] == VECTOR_BASE[31:7]);
        if (msix_vector) assert (event_open);
        else assert (armed && !arm_done);
        for (int i = 0; i < WRITES; i++) begin
          if ({1'b0, i[3:0] - cqe_bs[3:0]} < open_writes) begin
            if (msix_vector) assert (!(entry_seq[i] < event_mark[entry_channel[i]]));
            else if (!entry_cq[i]) assert (!(entry_seq[i] < arm_mark[entry_channel[i]]));
          end
        end
      end
    end
  end

  // REACHABILITY
  // The reach task expects this assertion to fail, which shows that an
  // event message following a posted CQE lies within the proof's depth.
`ifdef REACH
  always @(posedge clk) begin
    if (!rst) assert (!(m_msix_aw_valid && msix_vector && (event_mark[0] != '0 || event_mark[1] != '0)));
  end
`endif

endmodule

// Port properties of the completion unit: CQE post order and the B responses a message waits for.
`include "vtr_defs.vh"

module vtr_completion_props #(
    parameter CQ_W     = 10,
    parameter VECTOR_W = 6,
    parameter INDEX_W  = 10,
    parameter CONN_W   = 12
) (
    input logic                clk,
    input logic                rst,
    input logic                s_cmd_valid,
    input logic                s_cmd_ready,
    input logic [         1:0] s_cmd_op,
    input logic [ INDEX_W-1:0] s_cmd_index,
    input logic [       127:0] s_cmd_data,
    input logic                m_cmd_done_valid,
    input logic [         7:0] m_cmd_done_status,
    input logic                s_cqdb_valid,
    input logic                s_cqdb_ready,
    input logic [    CQ_W-1:0] s_cqdb_cq,
    input logic                s_cqdb_arm,
    input logic                s_scqe_valid,
    input logic                s_scqe_ready,
    input logic [  CONN_W-1:0] s_scqe_conn,
    input logic [    CQ_W-1:0] s_scqe_cq,
    input logic [        63:0] s_scqe_wr_id,
    input logic [        31:0] s_scqe_byte_count,
    input logic [        15:0] s_scqe_index,
    input logic                s_rcqe_valid,
    input logic                s_rcqe_ready,
    input logic [  CONN_W-1:0] s_rcqe_conn,
    input logic [    CQ_W-1:0] s_rcqe_cq,
    input logic [        63:0] s_rcqe_wr_id,
    input logic [        31:0] s_rcqe_byte_count,
    input logic [        15:0] s_rcqe_index,
    input logic                s_event_irq_valid,
    input logic                s_event_irq_ready,
    input logic [VECTOR_W-1:0] s_event_irq_vector,
    input logic                m_cqe_aw_valid,
    input logic                m_cqe_aw_ready,
    input logic                m_cqe_w_valid,
    input logic                m_cqe_w_ready,
    input logic [       511:0] m_cqe_w_data,
    input logic [        63:0] m_cqe_w_strb,
    input logic                s_cqe_b_valid,
    input logic                s_cqe_b_ready,
    input logic                m_msix_aw_valid,
    input logic                m_msix_aw_ready,
    input logic [        63:0] m_msix_aw_addr,
    input logic                m_msix_w_valid,
    input logic                m_msix_w_ready,
    input logic [       511:0] m_msix_w_data,
    input logic [        63:0] m_msix_w_strb
);

  localparam logic [7:0] OPCODE_RECEIVE = 8'h81;

  typedef struct {
    longint      number;  // position among all CQEs taken, both channels
    int          cq;
    logic [63:0] wr_id;
    logic [31:0] byte_count;
    logic [31:0] conn;
    logic [15:0] index;
  } posted_t;

  typedef struct {
    longint number;
    int     cq;
    longint write;  // position among CQE writes, which is also its B's position
  } written_t;

  typedef struct {
    logic [63:0] addr;
    logic [31:0] data;
    bit          known;
  } vector_t;

  posted_t  posted       [2][$];  // taken and not yet written, per channel
  written_t written      [$];
  longint   last_number  [int];  // last written CQE number by CQ and channel
  longint   taken_count;
  longint   write_count;
  longint   b_count;
  vector_t  vectors      [int];
  int       cq_vector    [int];  // live CQs and their vectors
  longint   event_marks  [int][$];  // open event requests per vector
  longint   arm_marks    [int][$];  // arm doorbells per CQ not yet matched to a message
  longint   event_done;  // every CQE before this number had its B at an event message
  longint   arm_done     [int];
  longint   aw_b_counts  [$];  // B count when each message AW was taken
  logic     [63:0] aw_addrs [$];
  int       judged_events;
  int       judged_arms;
  logic     pending_cmd_valid;
  logic     [1:0] pending_cmd_op;
  logic     [INDEX_W-1:0] pending_cmd_index;
  logic     [127:0] pending_cmd_data;

  // CQE WRITE VIEW
  logic [255:0] cqe;
  logic         cqe_channel;
  int           cqe_match;
  int           cqe_cq;
  longint       cqe_number;
  logic         order_kept;
  logic         fence_kept;

  assign cqe         = m_cqe_w_strb[0] ? m_cqe_w_data[255:0] : m_cqe_w_data[511:256];
  assign cqe_channel = cqe[167:160] == OPCODE_RECEIVE;

  function automatic void view_cqe();
    int key;
    cqe_match  = -1;
    cqe_cq     = -1;
    cqe_number = -1;
    for (int index = posted[cqe_channel].size() - 1; index >= 0; index--) begin
      posted_t entry;
      entry = posted[cqe_channel][index];
      if (entry.wr_id == cqe[63:0] && entry.byte_count == cqe[95:64] &&
          entry.conn == cqe[127:96] && entry.index == cqe[143:128]) begin
        cqe_match  = index;
        cqe_cq     = entry.cq;
        cqe_number = entry.number;
      end
    end
    order_kept = 1'b1;
    fence_kept = 1'b1;
    key        = cqe_cq * 2 + int'(cqe_channel);
    if (cqe_match >= 0) begin
      order_kept = !last_number.exists(key) || cqe_number > last_number[key];
      fence_kept = cqe_number >= event_done &&
          !(arm_done.exists(cqe_cq) && cqe_number < arm_done[cqe_cq]);
    end
  endfunction

  // MESSAGE VIEW
  // A message is judged when its W beat meets its AW. The vector is the one
  // whose address and data the beat carries. Only unambiguous cases are
  // judged: an event vector that no CQ uses, or a vector of one CQ with no
  // event request open. Each arming raises at most one message and messages
  // of one vector leave in order, so the k-th message is held to the k-th
  // arming, which is no later than its own.
  int     word;
  int     message_vector;
  int     vector_matches;
  int     vector_cqs;
  int     vector_cq;
  logic   message_aw;  // the AW of the message at the W channel has been taken
  logic   [63:0] message_addr;
  logic   message_checked;
  logic   message_kept;
  longint message_b_count;

  function automatic void view_message();
    word = 0;
    for (int index = 15; index >= 0; index--) if (m_msix_w_strb[index*4]) word = index;
    message_vector = -1;
    vector_matches = 0;
    message_aw     = aw_addrs.size() != 0 || (m_msix_aw_valid && m_msix_aw_ready);
    message_addr   = aw_addrs.size() != 0 ? aw_addrs[0] : m_msix_aw_addr;
    if (message_aw) begin
      foreach (vectors[v]) begin
        if (vectors[v].known && vectors[v].addr[63:2] == message_addr[63:2] + 62'(word) &&
            vectors[v].data == m_msix_w_data[word*32+:32]) begin
          message_vector = v;
          vector_matches++;
        end
      end
    end
    vector_cqs = 0;
    vector_cq  = -1;
    foreach (cq_vector[q]) begin
      if (cq_vector[q] == message_vector) begin
        vector_cqs++;
        vector_cq = q;
      end
    end
    message_b_count = aw_b_counts.size() != 0 ? aw_b_counts[0] : b_count;
    message_checked = 1'b0;
    message_kept    = 1'b1;
    if (m_msix_w_valid && message_aw && vector_matches == 1) begin
      if (vector_cqs == 0 && event_marks.exists(message_vector) &&
          event_marks[message_vector].size() != 0) begin
        message_checked = 1'b1;
        foreach (written[index]) begin
          if (written[index].number < event_marks[message_vector][0] &&
              written[index].write >= message_b_count)
            message_kept = 1'b0;
        end
      end else if (vector_cqs == 1 && !(event_marks.exists(message_vector) &&
                   event_marks[message_vector].size() != 0) && arm_marks.exists(vector_cq) &&
                   arm_marks[vector_cq].size() != 0) begin
        message_checked = 1'b1;
        foreach (written[index]) begin
          if (written[index].cq == vector_cq && written[index].number < arm_marks[vector_cq][0] &&
              written[index].write >= message_b_count)
            message_kept = 1'b0;
        end
      end
    end
  endfunction

  // TRACKING
  // The views are computed in the clocked process from the state before the
  // edge, and their verdicts are registered, so each property reports one
  // cycle after the transfer it judges. Verilator finds a scheduling loop
  // when the views are combinational processes over these queues.
  logic   order_broken;
  logic   fence_broken;
  logic   message_early;
  int     report_cq;
  int     report_vector;

  always @(posedge clk) begin
    view_cqe();
    view_message();
    order_broken  <= !rst && m_cqe_w_valid && cqe_match >= 0 && !order_kept;
    fence_broken  <= !rst && m_cqe_w_valid && cqe_match >= 0 && !fence_kept;
    message_early <= !rst && message_checked && !message_kept;
    report_cq     <= cqe_cq;
    report_vector <= message_vector;
    if (rst) begin
      posted[0].delete();
      posted[1].delete();
      written.delete();
      last_number.delete();
      vectors.delete();
      cq_vector.delete();
      event_marks.delete();
      arm_marks.delete();
      arm_done.delete();
      aw_b_counts.delete();
      aw_addrs.delete();
      taken_count = 0;
      write_count = 0;
      b_count     = 0;
      event_done  = 0;
      pending_cmd_valid <= 1'b0;
    end else begin
      // Commands take effect when they complete without error
      if (s_cmd_valid && s_cmd_ready) begin
        pending_cmd_valid <= 1'b1;
        pending_cmd_op    <= s_cmd_op;
        pending_cmd_index <= s_cmd_index;
        pending_cmd_data  <= s_cmd_data;
      end
      if (m_cmd_done_valid && pending_cmd_valid) begin
        pending_cmd_valid <= 1'b0;
        if (m_cmd_done_status == 8'd0) begin
          int number;
          number = int'(pending_cmd_data[9:0]);
          case (pending_cmd_op)
            2'd0: begin
              cq_vector[number] = int'(pending_cmd_data[29:24]);
              arm_marks.delete(number);
              arm_done.delete(number);
            end
            2'd1: cq_vector.delete(number);
            2'd3: begin
              vector_t entry;
              entry.addr  = {pending_cmd_data[95:64], pending_cmd_data[63:32]};
              entry.data  = pending_cmd_data[127:96];
              entry.known = 1;
              vectors[int'(pending_cmd_data[5:0])] = entry;
            end
            default: ;
          endcase
        end
      end

      // Posting
      if (s_scqe_valid && s_scqe_ready) begin
        posted_t entry;
        entry.number     = taken_count++;
        entry.cq         = int'(s_scqe_cq);
        entry.wr_id      = s_scqe_wr_id;
        entry.byte_count = s_scqe_byte_count;
        entry.conn       = 32'(s_scqe_conn);
        entry.index      = s_scqe_index;
        posted[0].push_back(entry);
      end
      if (s_rcqe_valid && s_rcqe_ready) begin
        posted_t entry;
        entry.number     = taken_count++;
        entry.cq         = int'(s_rcqe_cq);
        entry.wr_id      = s_rcqe_wr_id;
        entry.byte_count = s_rcqe_byte_count;
        entry.conn       = 32'(s_rcqe_conn);
        entry.index      = s_rcqe_index;
        posted[1].push_back(entry);
      end
      if (s_event_irq_valid && s_event_irq_ready)
        event_marks[int'(s_event_irq_vector)].push_back(taken_count);
      if (s_cqdb_valid && s_cqdb_ready && s_cqdb_arm) arm_marks[int'(s_cqdb_cq)].push_back(taken_count);

      // CQE writes and their B responses
      if (m_cqe_w_valid && m_cqe_w_ready && cqe_match >= 0) begin
        written_t entry;
        entry.number = cqe_number;
        entry.cq     = cqe_cq;
        entry.write  = write_count;
        written.push_back(entry);
        last_number[cqe_cq*2+int'(cqe_channel)] = cqe_number;
        posted[cqe_channel].delete(cqe_match);
      end
      if (m_cqe_w_valid && m_cqe_w_ready) write_count++;
      if (s_cqe_b_valid && s_cqe_b_ready) b_count++;
      while (written.size() != 0 &&
             written[0].write < (aw_b_counts.size() != 0 ? aw_b_counts[0] : b_count))
        void'(written.pop_front());

      // Messages
      // An AW taken with its W in the same cycle is never queued
      if (m_msix_aw_valid && m_msix_aw_ready &&
          !(m_msix_w_valid && m_msix_w_ready && aw_addrs.size() == 0)) begin
        aw_addrs.push_back(m_msix_aw_addr);
        aw_b_counts.push_back(b_count);
      end
      if (m_msix_w_valid && m_msix_w_ready && message_aw) begin
        if (message_checked && vector_cqs == 0) judged_events++;
        if (message_checked && vector_cqs == 1) judged_arms++;
        if (message_checked && vector_cqs == 0) begin
          if (event_marks[message_vector][0] > event_done) event_done = event_marks[message_vector][0];
          void'(event_marks[message_vector].pop_front());
        end else if (message_checked) begin
          arm_done[vector_cq] = arm_marks[vector_cq][0];
          void'(arm_marks[vector_cq].pop_front());
        end
        if (aw_addrs.size() != 0) begin
          void'(aw_addrs.pop_front());
          void'(aw_b_counts.pop_front());
        end
      end
    end
  end

  // PROPERTIES
  a_cqe_post_order :
  assert property (@(posedge clk) disable iff (rst) m_cqe_w_valid && cqe_match >= 0 |-> order_kept)
  else $error("%m: CQE of CQ %0d written out of post order on its channel", cqe_cq);

  a_cqe_after_message :
  assert property (@(posedge clk) disable iff (rst) m_cqe_w_valid && cqe_match >= 0 |-> fence_kept)
  else $error("%m: CQE of CQ %0d written after a message that announces it", cqe_cq);

  a_message_after_b :
  assert property (@(posedge clk) disable iff (rst) message_checked |-> message_kept)
  else $error("%m: message on vector %0d issued before the B responses of the CQEs it announces",
              message_vector);

  initial begin
    judged_events = 0;
    judged_arms   = 0;
  end

  final $display("%m: messages judged %0d after event requests, %0d after arming", judged_events,
                 judged_arms);

  c_message_checked :
  cover property (@(posedge clk) disable iff (rst) message_checked && vector_cqs == 0);

  c_arm_message_checked :
  cover property (@(posedge clk) disable iff (rst) message_checked && vector_cqs == 1);

endmodule

// Unit testbench of the completion unit through the host port into an AXI memory.
`include "vtr_defs.vh"

module vtr_completion_tb;
  import vtr_dv_pkg::*;

  // Full size: every CQ number width and the real tick, with the CQs in use
  // spread over the whole RAM
`ifdef VTR_CPL_TB_FULL
  localparam int CQ_COUNT = `VTR_CQ_COUNT;
  localparam int CQ_W = `VTR_CQ_W;
  localparam int INDEX_W = `VTR_CQ_W;
  localparam int TICK_CYCLES = `VTR_TICK_CYCLES;
  localparam int CQS_USED = 16;
  localparam int CQ_STRIDE = 61;
`else
  localparam int CQ_COUNT = 16;
  localparam int CQ_W = 4;
  localparam int INDEX_W = 6;
  localparam int TICK_CYCLES = 16;
  localparam int CQS_USED = 8;
  localparam int CQ_STRIDE = 1;
`endif
  localparam int VECTORS = 64;
  localparam int EVENT_VECTOR = 63;
  localparam int ERROR_CQ = (CQS_USED - 1) * CQ_STRIDE;
  localparam int SWEEP_TICKS = (CQ_COUNT + TICK_CYCLES - 1) / TICK_CYCLES;
  localparam longint RING_BASE = 64'h4000_0000;
  localparam longint VECTOR_BASE = 64'h9000_0000;
  localparam bit [31:0] VECTOR_DATA = 32'hD000_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst;
  always #1.5 clk = ~clk;

  // COMPLETION UNIT PORTS
  logic init_done;
  logic cmd_valid, cmd_ready;
  logic [1:0] cmd_op;
  logic [INDEX_W-1:0] cmd_index;
  logic [127:0] cmd_data;
  logic cmd_done_valid;
  logic [7:0] cmd_done_status;
  logic db_valid, db_ready, db_arm;
  logic [CQ_W-1:0] db_cq;
  logic [15:0] db_consumer;
  logic [1:0] cqe_valid, cqe_ready;
  logic [11:0] cqe_conn[2];
  logic [CQ_W-1:0] cqe_cq[2];
  logic [63:0] cqe_wr_id[2];
  logic [31:0] cqe_bytes[2];
  logic [15:0] cqe_index[2];
  logic [7:0] cqe_opcode[2];
  logic [7:0] cqe_status[2];
  logic cq_event_valid, cq_event_ready;
  logic [CQ_W-1:0] cq_event_cq;
  logic [7:0] cq_event_cause;
  logic irq_valid, irq_ready;
  logic [5:0] irq_vector;
  logic stat_overflow, stat_db_error, stat_msix_error;

  logic cqe_aw_valid, cqe_aw_ready, cqe_w_valid, cqe_w_ready, cqe_w_last;
  logic cqe_b_valid, cqe_b_ready, cqe_b_error;
  logic [63:0] cqe_aw_addr, cqe_w_strb;
  logic [  7:0] cqe_aw_len;
  logic [511:0] cqe_w_data;
  logic msix_aw_valid, msix_aw_ready, msix_w_valid, msix_w_ready, msix_w_last;
  logic msix_b_valid, msix_b_ready, msix_b_error;
  logic [63:0] msix_aw_addr, msix_w_strb;
  logic [  7:0] msix_aw_len;
  logic [511:0] msix_w_data;

  vtr_completion #(
      .CQ_COUNT   (CQ_COUNT),
      .TICK_CYCLES(TICK_CYCLES)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .s_cmd_valid        (cmd_valid),
      .s_cmd_ready        (cmd_ready),
      .s_cmd_op           (cmd_op),
      .s_cmd_index        (cmd_index),
      .s_cmd_data         (cmd_data),
      .m_cmd_done_valid   (cmd_done_valid),
      .m_cmd_done_status  (cmd_done_status),
      .s_cqdb_valid       (db_valid),
      .s_cqdb_ready       (db_ready),
      .s_cqdb_cq          (db_cq),
      .s_cqdb_consumer    (db_consumer),
      .s_cqdb_arm         (db_arm),
      .s_scqe_valid       (cqe_valid[0]),
      .s_scqe_ready       (cqe_ready[0]),
      .s_scqe_conn        (cqe_conn[0]),
      .s_scqe_gen         (8'd0),
      .s_scqe_cq          (cqe_cq[0]),
      .s_scqe_wr_id       (cqe_wr_id[0]),
      .s_scqe_byte_count  (cqe_bytes[0]),
      .s_scqe_index       (cqe_index[0]),
      .s_scqe_opcode      (cqe_opcode[0]),
      .s_scqe_status      (cqe_status[0]),
      .s_rcqe_valid       (cqe_valid[1]),
      .s_rcqe_ready       (cqe_ready[1]),
      .s_rcqe_conn        (cqe_conn[1]),
      .s_rcqe_gen         (8'd0),
      .s_rcqe_cq          (cqe_cq[1]),
      .s_rcqe_wr_id       (cqe_wr_id[1]),
      .s_rcqe_byte_count  (cqe_bytes[1]),
      .s_rcqe_index       (cqe_index[1]),
      .s_rcqe_status      (cqe_status[1]),
      .m_cq_event_valid   (cq_event_valid),
      .m_cq_event_ready   (cq_event_ready),
      .m_cq_event_cq      (cq_event_cq),
      .m_cq_event_cause   (cq_event_cause),
      .s_event_irq_valid  (irq_valid),
      .s_event_irq_ready  (irq_ready),
      .s_event_irq_vector (irq_vector),
      .stat_cq_overflow   (stat_overflow),
      .stat_doorbell_error(stat_db_error),
      .stat_msix_error    (stat_msix_error),
      .m_cqe_aw_valid     (cqe_aw_valid),
      .m_cqe_aw_ready     (cqe_aw_ready),
      .m_cqe_aw_addr      (cqe_aw_addr),
      .m_cqe_aw_len       (cqe_aw_len),
      .m_cqe_w_valid      (cqe_w_valid),
      .m_cqe_w_ready      (cqe_w_ready),
      .m_cqe_w_data       (cqe_w_data),
      .m_cqe_w_strb       (cqe_w_strb),
      .m_cqe_w_last       (cqe_w_last),
      .s_cqe_b_valid      (cqe_b_valid),
      .s_cqe_b_ready      (cqe_b_ready),
      .s_cqe_b_error      (cqe_b_error),
      .m_msix_aw_valid    (msix_aw_valid),
      .m_msix_aw_ready    (msix_aw_ready),
      .m_msix_aw_addr     (msix_aw_addr),
      .m_msix_aw_len      (msix_aw_len),
      .m_msix_w_valid     (msix_w_valid),
      .m_msix_w_ready     (msix_w_ready),
      .m_msix_w_data      (msix_w_data),
      .m_msix_w_strb      (msix_w_strb),
      .m_msix_w_last      (msix_w_last),
      .s_msix_b_valid     (msix_b_valid),
      .s_msix_b_ready     (msix_b_ready),
      .s_msix_b_error     (msix_b_error)
  );

  // HOST PORT AND MEMORY
  logic [7:0] awid, bid, arid, rid;
  logic [63:0] awaddr, araddr, wstrb;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic awlock, arlock, awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [511:0] wdata, rdata;

  vtr_host_port host (
      .clk             (clk),
      .rst             (rst),
      .init_done       (),
      .tag_busy        (),
      .s_desc_ar_valid (1'b0),
      .s_desc_ar_ready (),
      .s_desc_ar_addr  (64'd0),
      .s_desc_ar_bytes (9'd0),
      .s_desc_ar_cookie(8'd0),
      .m_desc_r_valid  (),
      .m_desc_r_ready  (1'b1),
      .m_desc_r_cookie (),
      .m_desc_r_data   (),
      .m_desc_r_last   (),
      .m_desc_r_error  (),
      .s_pay_ar_valid  (1'b0),
      .s_pay_ar_ready  (),
      .s_pay_ar_addr   (64'd0),
      .s_pay_ar_bytes  (9'd0),
      .s_pay_ar_cookie (8'd0),
      .m_pay_r_valid   (),
      .m_pay_r_ready   (1'b1),
      .m_pay_r_cookie  (),
      .m_pay_r_data    (),
      .m_pay_r_last    (),
      .m_pay_r_error   (),
      .s_walk_ar_valid (1'b0),
      .s_walk_ar_ready (),
      .s_walk_ar_addr  (64'd0),
      .s_walk_ar_bytes (9'd0),
      .s_walk_ar_cookie(8'd0),
      .m_walk_r_valid  (),
      .m_walk_r_ready  (1'b1),
      .m_walk_r_cookie (),
      .m_walk_r_data   (),
      .m_walk_r_last   (),
      .m_walk_r_error  (),
      .s_place_aw_valid(1'b0),
      .s_place_aw_ready(),
      .s_place_aw_addr (64'd0),
      .s_place_aw_len  (8'd0),
      .s_place_w_valid (1'b0),
      .s_place_w_ready (),
      .s_place_w_data  (512'd0),
      .s_place_w_strb  (64'd0),
      .s_place_w_last  (1'b0),
      .m_place_b_valid (),
      .m_place_b_ready (1'b1),
      .m_place_b_error (),
      .s_cqe_aw_valid  (cqe_aw_valid),
      .s_cqe_aw_ready  (cqe_aw_ready),
      .s_cqe_aw_addr   (cqe_aw_addr),
      .s_cqe_aw_len    (cqe_aw_len),
      .s_cqe_w_valid   (cqe_w_valid),
      .s_cqe_w_ready   (cqe_w_ready),
      .s_cqe_w_data    (cqe_w_data),
      .s_cqe_w_strb    (cqe_w_strb),
      .s_cqe_w_last    (cqe_w_last),
      .m_cqe_b_valid   (cqe_b_valid),
      .m_cqe_b_ready   (cqe_b_ready),
      .m_cqe_b_error   (cqe_b_error),
      .s_msix_aw_valid (msix_aw_valid),
      .s_msix_aw_ready (msix_aw_ready),
      .s_msix_aw_addr  (msix_aw_addr),
      .s_msix_aw_len   (msix_aw_len),
      .s_msix_w_valid  (msix_w_valid),
      .s_msix_w_ready  (msix_w_ready),
      .s_msix_w_data   (msix_w_data),
      .s_msix_w_strb   (msix_w_strb),
      .s_msix_w_last   (msix_w_last),
      .m_msix_b_valid  (msix_b_valid),
      .m_msix_b_ready  (msix_b_ready),
      .m_msix_b_error  (msix_b_error),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awlock    (awlock),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awqos     (awqos),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arlock    (arlock),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_arqos     (arqos),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready)
  );

  vtr_axi_mem #(
      .ID_W(8),
      .SALT(11)
  ) mem (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  // REFERENCE MODEL
  typedef struct {
    bit exists;
    bit error;
    int log_size;
    int vector;
    longint base;
    bit [15:0] producer;
    bit [15:0] consumer;
    int count;
    int time_ticks;
    bit armed;
    int pending;
    longint first;
  } cq_t;

  typedef struct {
    longint addr;
    bit [255:0] data;
  } cqe_t;

  cq_t cqs[CQ_COUNT];
  cqe_t expect_cqe[CQ_COUNT][$];
  longint expect_msg[VECTORS][$];  // CQEs answered before the message
  bit vector_mask[VECTORS];
  bit vector_pend[VECTORS];
  bit [17:0] expect_event[$];  // CQ and cause
  int irq_requests[$];  // vectors the register block still has to request
  int events_seen;
  bit [7:0] expect_status[$];
  longint written;  // CQEs written, in pipeline order
  longint expect_overflows;
  longint expect_db_errors;
  longint seen_overflows;
  longint seen_db_errors;
  longint expect_msix_errors;
  longint seen_msix_errors;
  bit msix_error_on;  // messages to the event vector's line get DECERR
  // Statistic pulses due one and two cycles after the accepting edge, so that
  // operations dropped by a reset are not expected
  bit [1:0] overflow_due;
  bit [1:0] db_error_due;
  longint cqe_b_seen;
  longint cycle = 0;
  longint tick;
  int tick_divider;
  int errors = 0;
  int messages_seen;
  int cqes_seen;
  bit late_flagged[CQ_COUNT];
  int cqe_write_cq[$];  // CQ of each CQE write awaiting its B response
  int host_error_cq[$];  // CQs whose CQE write was answered with an error
  vtr_rng rng;
  string scenario;
  bit traffic_on;
  int cqe_percent;
  int directed_cq = -1;  // the next send CQE goes to this CQ
  int min_log = 1;  // ring sizes of the CQs made by setup
  int log_span = 5;
  int steady_rounds;
  int cqes_taken;  // CQE handshakes on both channels

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    foreach (cqs[cq]) begin
      cqs[cq].exists = 0;
      expect_cqe[cq].delete();
      late_flagged[cq] = 0;
    end
    foreach (expect_msg[vector]) begin
      expect_msg[vector].delete();
      vector_mask[vector] = 1;
      vector_pend[vector] = 0;
    end
    expect_event.delete();
    irq_requests.delete();
    expect_status.delete();
    cqe_write_cq.delete();
    host_error_cq.delete();
    written = 0;
    cqe_b_seen = 0;
  endfunction

  function automatic void raise_message(int vector, longint after);
    if (vector_mask[vector]) vector_pend[vector] = 1;
    else expect_msg[vector].push_back(after);
  endfunction

  function automatic void raise_event(int cause, int cq);
    expect_event.push_back({10'(cq), 8'(cause)});
  endfunction

  function automatic void fire(int cq);
    cqs[cq].armed   = 0;
    cqs[cq].pending = 0;
    raise_message(cqs[cq].vector, written);
  endfunction

  function automatic void model_cqe(int channel, int cq, bit [11:0] conn, bit [63:0] wr_id,
                                    bit [31:0] bytes, bit [15:0] index, bit [7:0] opcode,
                                    bit [7:0] status);
    cqe_t entry;
    bit [15:0] slot;
    if (!cqs[cq].exists || cqs[cq].error) begin
      overflow_due[0] = 1;
      return;
    end
    if (16'(cqs[cq].producer - cqs[cq].consumer) == 16'(1 << cqs[cq].log_size)) begin
      overflow_due[0] = 1;
      cqs[cq].error   = 1;
      raise_event(0, cq);
      return;
    end
    slot = cqs[cq].producer & 16'((1 << cqs[cq].log_size) - 1);
    entry.addr = cqs[cq].base + 64'(slot) * 32;
    entry.data = '0;
    entry.data[63:0] = wr_id;
    entry.data[95:64] = bytes;
    entry.data[127:96] = 32'(conn);
    entry.data[159:128] = 32'(index);
    entry.data[167:160] = (channel == 1) ? 8'h81 : opcode;
    entry.data[175:168] = status;
    entry.data[191] = !cqs[cq].producer[cqs[cq].log_size];
    expect_cqe[cq].push_back(entry);
    cqs[cq].producer++;
    written++;
    if (cqs[cq].armed) begin
      cqs[cq].pending++;
      if (cqs[cq].pending >= cqs[cq].count) fire(cq);
      else if (cqs[cq].pending == 1 && cqs[cq].time_ticks != 0) cqs[cq].first = tick;
    end
  endfunction

  function automatic void model_doorbell(int cq, bit [15:0] consumer, bit arm);
    if (!cqs[cq].exists ||
        16'(consumer - cqs[cq].consumer) > 16'(cqs[cq].producer - cqs[cq].consumer)) begin
      db_error_due[0] = 1;
      return;
    end
    cqs[cq].consumer = consumer;
    if (arm) begin
      cqs[cq].pending = 0;
      if (cqs[cq].producer != consumer) fire(cq);
      else cqs[cq].armed = 1;
    end
  endfunction

  function automatic void model_cmd(bit [1:0] op, int index, bit [127:0] data);
    bit [7:0] status;
    status = 0;
    case (op)
      0: begin
        if (cqs[index].exists) status = 2;
        else begin
          cqs[index].exists = 1;
          cqs[index].error = 0;
          cqs[index].log_size = int'(data[19:16]);
          cqs[index].vector = int'(data[29:24]);
          cqs[index].base = longint'(data[95:32]);
          cqs[index].producer = 0;
          cqs[index].consumer = 0;
          cqs[index].count = int'(data[111:96]);
          cqs[index].time_ticks = int'(data[127:112]);
          cqs[index].armed = 0;
          cqs[index].pending = 0;
        end
      end
      1: begin
        if (!cqs[index].exists) status = 3;
        else cqs[index].exists = 0;
      end
      2: status = cqs[index].exists ? 8'd0 : 8'd3;
      default: begin
        vector_mask[index] = data[8];
        if (!data[8] && vector_pend[index]) begin
          vector_pend[index] = 0;
          expect_msg[index].push_back(written);
        end
      end
    endcase
    expect_status.push_back(status);
  endfunction

  // MODEL UPDATES AT EACH ACCEPTED INPUT
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      tick = 0;
      tick_divider = 0;
      overflow_due = 0;
      db_error_due = 0;
    end else begin
      // Statistic pulses of operations taken two edges ago
      if (stat_overflow !== overflow_due[1])
        fail($sformatf("overflow pulse %b, expected %b", stat_overflow, overflow_due[1]));
      if (stat_db_error !== db_error_due[1])
        fail($sformatf("doorbell error pulse %b, expected %b", stat_db_error, db_error_due[1]));
      expect_overflows += overflow_due[1];
      expect_db_errors += db_error_due[1];
      overflow_due = {overflow_due[0], 1'b0};
      db_error_due = {db_error_due[0], 1'b0};

      // A timer firing is decided by the unit; the model checks it was due.
      if (dut.s2_valid_reg && dut.s2_source_reg == 3'd2 && dut.fire) begin
        int cq;
        longint elapsed;
        cq = int'(dut.s2_cq_reg);
        elapsed = tick - cqs[cq].first;
        if (!cqs[cq].armed || cqs[cq].pending == 0 || cqs[cq].time_ticks == 0)
          fail($sformatf("CQ %0d: timer message while not armed with CQEs", cq));
        else if (elapsed < cqs[cq].time_ticks - 1)
          fail($sformatf(
               "CQ %0d: timer message after %0d ticks, moderation time %0d",
               cq,
               elapsed,
               cqs[cq].time_ticks
               ));
        fire(cq);
      end

      // A host error is applied when the unit takes it, and it must come
      // from a CQE write that the bus saw answered with an error.
      if (dut.s2_valid_reg && dut.s2_source_reg == 3'd1) begin
        int cq;
        cq = int'(dut.s2_cq_reg);
        if (host_error_cq.size() == 0 || host_error_cq[0] != cq)
          fail($sformatf("CQ %0d: host error taken with no error response", cq));
        if (host_error_cq.size() != 0) void'(host_error_cq.pop_front());
        if (cqs[cq].exists && !cqs[cq].error) begin
          cqs[cq].error = 1;
          raise_event(`VTR_ST_HOST_ERROR, cq);
        end
      end

      if (cmd_valid && cmd_ready) model_cmd(cmd_op, int'(cmd_index), cmd_data);
      if (db_valid && db_ready) model_doorbell(int'(db_cq), db_consumer, db_arm);
      if (irq_valid && irq_ready) raise_message(int'(irq_vector), written);
      for (int channel = 0; channel < 2; channel++)
      if (cqe_valid[channel] && cqe_ready[channel])
        model_cqe(channel, int'(cqe_cq[channel]), cqe_conn[channel], cqe_wr_id[channel],
                  cqe_bytes[channel], cqe_index[channel], cqe_opcode[channel], cqe_status[channel]);

      if (cmd_done_valid) begin
        if (expect_status.size() == 0) fail("command done with no command");
        else if (cmd_done_status != expect_status[0])
          fail($sformatf("command status %0d, expected %0d", cmd_done_status, expect_status[0]));
        if (expect_status.size() != 0) void'(expect_status.pop_front());
      end
      if (stat_overflow) seen_overflows++;
      if (stat_db_error) seen_db_errors++;
      if (stat_msix_error) seen_msix_errors++;

      // Moderation time must not be overrun by more than the sweep allows
      foreach (cqs[cq]) begin
        if (cqs[cq].exists && cqs[cq].armed && cqs[cq].pending > 0 && cqs[cq].time_ticks != 0 &&
            tick - cqs[cq].first > cqs[cq].time_ticks + SWEEP_TICKS + 2 && !late_flagged[cq]) begin
          late_flagged[cq] = 1;
          fail($sformatf(
               "CQ %0d: no message %0d ticks after its first CQE, time %0d",
               cq,
               tick - cqs[cq].first,
               cqs[cq].time_ticks
               ));
        end
      end

      if (tick_divider == TICK_CYCLES - 1) begin
        tick_divider = 0;
        tick++;
      end else begin
        tick_divider++;
      end
    end
  end

  // BUS MONITOR
  typedef struct {
    int id;
    longint addr;
    longint b_seen;
  } aw_t;
  aw_t aw_order[$];
  bit [511:0] w_order[$];
  bit [63:0] strb_order[$];
  bit [511:0] beat_data;
  bit [63:0] beat_strb;

  function automatic void check_cqe_write(aw_t aw);
    bit [255:0] half;
    longint addr;
    bit found;
    if (beat_strb == {32'hFFFF_FFFF, 32'd0}) begin
      half = beat_data[511:256];
      addr = aw.addr + 32;
    end else if (beat_strb == {32'd0, 32'hFFFF_FFFF}) begin
      half = beat_data[255:0];
      addr = aw.addr;
    end else begin
      fail($sformatf("CQE write strobes %h", beat_strb));
      return;
    end
    found = 0;
    foreach (expect_cqe[cq]) begin
      if (!found && expect_cqe[cq].size() > 0 && expect_cqe[cq][0].addr == addr) begin
        found = 1;
        if (half !== expect_cqe[cq][0].data)
          fail($sformatf(
               "CQ %0d CQE at %h is %h, expected %h", cq, addr, half, expect_cqe[cq][0].data));
        void'(expect_cqe[cq].pop_front());
      end
    end
    if (!found) fail($sformatf("CQE written at %h where none was due", addr));
    cqes_seen++;
  endfunction

  function automatic void check_message(aw_t aw);
    int word;
    int vector;
    bit [31:0] data;
    if ($countones(beat_strb) != 4) begin
      fail($sformatf("message strobes %h", beat_strb));
      return;
    end
    word = 0;
    for (int index = 0; index < 16; index++) if (beat_strb[4*index]) word = index;
    data   = beat_data[32*word+:32];
    vector = int'(data - VECTOR_DATA);
    if (vector < 0 || vector >= VECTORS || VECTOR_BASE + 64'(vector * 4) != aw.addr + 64'(word * 4))
    begin
      fail($sformatf("message data %h at %h word %0d names no vector", data, aw.addr, word));
      return;
    end
    if (expect_msg[vector].size() == 0) begin
      fail($sformatf("message on vector %0d that was not due", vector));
      return;
    end
    if (aw.b_seen < expect_msg[vector][0])
      fail($sformatf(
           "message on vector %0d issued after %0d CQE responses, needs %0d",
           vector,
           aw.b_seen,
           expect_msg[vector][0]
           ));
    void'(expect_msg[vector].pop_front());
    messages_seen++;
    if (msix_error_on && aw.addr == ((VECTOR_BASE + 64'(EVENT_VECTOR * 4)) & ~64'h3F))
      expect_msix_errors++;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      aw_order.delete();
      w_order.delete();
      strb_order.delete();
    end else begin
      if (awvalid && awready && awid == 1) cqe_write_cq.push_back(int'((awaddr - RING_BASE) >> 16));
      if (bvalid && bready && bid == 1) begin
        if (cqe_write_cq.size() == 0) fail("CQE write response with no write");
        else if (bresp != 2'b00) host_error_cq.push_back(cqe_write_cq[0]);
        if (cqe_write_cq.size() != 0) void'(cqe_write_cq.pop_front());
      end
      if (awvalid && awready) begin
        aw_t entry;
        entry.id = int'(awid);
        entry.addr = longint'(awaddr);
        entry.b_seen = cqe_b_seen;
        aw_order.push_back(entry);
      end
      // W may lead its AW on the bus, so beats and addresses pair up in order
      if (wvalid && wready) begin
        w_order.push_back(wdata);
        strb_order.push_back(wstrb);
      end
      while (aw_order.size() > 0 && w_order.size() > 0) begin
        aw_t entry;
        entry = aw_order.pop_front();
        beat_data = w_order.pop_front();
        beat_strb = strb_order.pop_front();
        if (entry.id == 1) check_cqe_write(entry);
        else if (entry.id == 2) check_message(entry);
        else fail($sformatf("write on ID %0d", entry.id));
      end
      if (bvalid && bready && bid == 1) cqe_b_seen++;
    end
  end

  // REGISTER BLOCK
  // Takes CQ events with random ready and asks for the event vector's
  // message for each, as the register block does with its event FIFO.
  always @(posedge clk) begin
    if (rst) begin
      cq_event_ready <= 1'b0;
      irq_valid <= 1'b0;
    end else begin
      if (cq_event_valid && cq_event_ready) begin
        events_seen++;
        if (expect_event.size() == 0)
          fail($sformatf("unexpected CQ event: CQ %0d cause %0d", cq_event_cq, cq_event_cause));
        else if ({10'(cq_event_cq), cq_event_cause} != expect_event[0])
          fail($sformatf(
               "CQ event %h, expected %h", {10'(cq_event_cq), cq_event_cause}, expect_event[0]));
        if (expect_event.size() != 0) void'(expect_event.pop_front());
        irq_requests.push_back(EVENT_VECTOR);
      end
      cq_event_ready <= rng.percent(60);
      if (irq_valid && irq_ready) irq_valid <= 1'b0;
      if ((!irq_valid || irq_ready) && irq_requests.size() != 0 && rng.percent(50)) begin
        irq_valid  <= 1'b1;
        irq_vector <= 6'(irq_requests.pop_front());
      end
    end
  end

  // CQE SOURCES
  always @(posedge clk) begin
    if (!rst) cqes_taken <= cqes_taken + $countones(cqe_valid & cqe_ready);
  end

  always @(posedge clk) begin
    if (rst) begin
      cqe_valid <= '0;
    end else begin
      for (int channel = 0; channel < 2; channel++) begin
        if (!cqe_valid[channel] || cqe_ready[channel]) begin
          if (traffic_on && (channel == 0 && directed_cq >= 0 || directed_cq < 0 && rng.percent(
                  unsigned'(cqe_percent)
              ))) begin
            cqe_valid[channel] <= 1'b1;
            cqe_cq[channel] <= CQ_W'(directed_cq >= 0 ? directed_cq : cq_number(
                rng.below(CQS_USED - 1)
            ));
            if (channel == 0) directed_cq = -1;
            cqe_conn[channel]   <= 12'(rng.next32());
            cqe_wr_id[channel]  <= {rng.next32(), rng.next32()};
            cqe_bytes[channel]  <= rng.next32();
            cqe_index[channel]  <= 16'(rng.next32());
            cqe_opcode[channel] <= 8'(1 + rng.below(3));
            cqe_status[channel] <= 8'(rng.below(8));
          end else begin
            cqe_valid[channel] <= 1'b0;
          end
        end
      end
    end
  end

  // SOFTWARE SIDE
  // Drivers change inputs on the falling edge and sample ready on the rising
  // edge, before the edge's register updates. Ready is combinational from
  // valid, so reading it in the time step that raised valid would see the
  // old value and repeat the handshake.
  task automatic command(bit [1:0] op, int index, bit [127:0] data);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd_op    = op;
    cmd_index = INDEX_W'(index);
    cmd_data  = data;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    while (!cmd_done_valid) @(posedge clk);
  endtask

  task automatic doorbell(int cq, bit [15:0] consumer, bit arm);
    @(negedge clk);
    db_valid    = 1'b1;
    db_cq       = CQ_W'(cq);
    db_consumer = consumer;
    db_arm      = arm;
    do @(posedge clk); while (!db_ready);
    @(negedge clk);
    db_valid = 1'b0;
  endtask

  // An event the register block raised by itself, such as a connection error
  task automatic event_request(int vector);
    @(negedge clk);
    irq_requests.push_back(vector);
  endtask

  function automatic int cq_number(int unsigned order);
    return int'(order) * CQ_STRIDE;
  endfunction

  task automatic create_cq(int cq, int vector, int log_size, int count, int time_ticks);
    bit [127:0] data;
    data = '0;
    data[9:0] = 10'(cq);
    data[19:16] = 4'(log_size);
    data[29:24] = 6'(vector);
    data[95:32] = RING_BASE + 64'(cq) * 64'h10000;
    data[111:96] = 16'(count);
    data[127:112] = 16'(time_ticks);
    command(0, cq, data);
  endtask

  task automatic set_vector(int vector, bit mask);
    bit [127:0] data;
    data = '0;
    data[5:0] = 6'(vector);
    data[8] = mask;
    data[95:32] = VECTOR_BASE + 64'(vector * 4);
    data[127:96] = VECTOR_DATA + 32'(vector);
    command(3, vector, data);
  endtask

  task automatic setup();
    wait (init_done);
    @(posedge clk);
    for (int order = 0; order < CQS_USED; order++)
      create_cq(cq_number(order), order, min_log + int'(rng.below(log_span)), 1 + int'(rng.below(4
                )), int'(rng.below(5)));
    create_cq(cq_number(3), 3, 2, 1, 0);  // IN_USE
    command(1, cq_number(CQS_USED - 1) + 1, '0);  // NOT_FOUND
    command(2, cq_number(2), '0);
    for (int vector = 0; vector < CQS_USED; vector++) set_vector(vector, 0);
    set_vector(EVENT_VECTOR, 0);
  endtask

  // Software consumes, arms and sometimes sends a stale doorbell
  task automatic software(int rounds);
    repeat (rounds) begin
      int cq;
      int step;
      repeat (int'(rng.below(40))) @(posedge clk);
      cq   = cq_number(rng.below(CQS_USED));
      step = int'(16'(cqs[cq].producer - cqs[cq].consumer));
      case (rng.below(
          10
      ))
        0: doorbell(cq, cqs[cq].producer + 16'd1, 1'b0);
        1: event_request(rng.percent(75) ? EVENT_VECTOR : int'(rng.below(CQS_USED)));
        default:
        doorbell(cq, cqs[cq].consumer + 16'(rng.below(unsigned'(step + 1))), rng.percent(60));
      endcase
    end
  endtask

  // Software that keeps up: it visits the CQs in turn, consumes every CQE
  // issued so far and mostly arms, with a stale doorbell or a connection
  // error now and then
  task automatic consumer(int rounds);
    int order;
    order = 0;
    repeat (rounds) begin
      int cq;
      repeat (int'(rng.below(10))) @(posedge clk);
      cq = cq_number(order);
      order = (order + 1) % CQS_USED;
      case (rng.below(
          40
      ))
        0: doorbell(cq, cqs[cq].producer + 16'd1, 1'b1);
        1: event_request(EVENT_VECTOR);
        default: doorbell(cq, cqs[cq].producer, rng.percent(70));
      endcase
    end
  endtask

  task automatic reset_pulse(int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst <= 1'b0;
  endtask

  function automatic bit drained();
    if (expect_event.size() != 0 || irq_requests.size() != 0 || irq_valid) return 0;
    foreach (expect_cqe[cq]) if (expect_cqe[cq].size() != 0) return 0;
    foreach (expect_msg[vector]) if (expect_msg[vector].size() != 0) return 0;
    return 1;
  endfunction

  task automatic finish_checks();
    int waited;
    traffic_on = 0;
    repeat (20) @(posedge clk);
    // Timers of armed CQs still run out, so wait past the longest time
    waited = 0;
    while (!drained() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!drained()) begin
      foreach (expect_cqe[cq])
      if (expect_cqe[cq].size() != 0)
        fail($sformatf("CQ %0d: %0d CQEs never written", cq, expect_cqe[cq].size()));
      foreach (expect_msg[vector])
      if (expect_msg[vector].size() != 0)
        fail($sformatf("vector %0d: %0d messages never sent", vector, expect_msg[vector].size()));
    end

    if (expect_event.size() != 0) fail($sformatf("%0d CQ events missing", expect_event.size()));
    if (seen_overflows != expect_overflows)
      fail($sformatf("%0d CQEs discarded, expected %0d", seen_overflows, expect_overflows));
    if (seen_db_errors != expect_db_errors)
      fail($sformatf("%0d doorbell errors, expected %0d", seen_db_errors, expect_db_errors));
    repeat (100) @(posedge clk);
    if (seen_msix_errors != expect_msix_errors)
      fail($sformatf(
           "%0d message errors counted, expected %0d", seen_msix_errors, expect_msix_errors));
  endtask

  initial begin
    longint seed;
    int ready_percent;
    seed = plusarg_seed();
    rng  = new(seed, 64'hC0E);
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    cqe_percent = 10;
    traffic_on = 0;
    cmd_valid = 0;
    db_valid = 0;
    events_seen = 0;
    cmd_op = 0;
    cmd_index = 0;
    cmd_data = 0;
    db_cq = 0;
    db_consumer = 0;
    db_arm = 0;
    expect_overflows = 0;
    expect_db_errors = 0;
    seen_overflows = 0;
    seen_db_errors = 0;
    expect_msix_errors = 0;
    seen_msix_errors = 0;
    msix_error_on = 0;
    messages_seen = 0;
    cqes_seen = 0;
    model_reset();
    mem.set_latency(10, 40);
    mem.set_backpressure(ready_percent, ready_percent, 100, ready_percent, 100);
    mem.add_error(RING_BASE + 64'(ERROR_CQ) * 64'h10000, RING_BASE + 64'(ERROR_CQ + 1) * 64'h10000,
                  RESP_SLVERR, 0, 1);
    if (scenario == "errors") begin
      // Messages on the event vector's line are answered with DECERR
      msix_error_on = 1;
      mem.add_error((VECTOR_BASE + 64'(EVENT_VECTOR * 4)) & ~64'h3F,
                    ((VECTOR_BASE + 64'(EVENT_VECTOR * 4)) & ~64'h3F) + 64, RESP_DECERR, 0, 1);
    end
    if (scenario == "steady") begin
      min_log  = 4;
      log_span = 3;
    end
    // The rate run keeps every ring large enough that nothing overflows, and
    // answers writes after 1 us with no backpressure.
    if (scenario == "rate") begin
      min_log  = 8;
      log_span = 1;
      mem.set_latency(333, 0);
      mem.set_backpressure(100, 100, 100, 100, 100);
    end
    if (!$value$plusargs("rounds=%d", steady_rounds)) steady_rounds = 400;

    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    setup();

    case (scenario)
      "errors": begin
        // A CQE that gets SLVERR puts its CQ in error, later ones are discarded
        create_cq(ERROR_CQ, CQS_USED - 1, 3, 1, 0);
        set_vector(CQS_USED - 1, 0);
        directed_cq = ERROR_CQ;
        traffic_on  = 1;
        wait (directed_cq < 0);
        traffic_on = 0;
        repeat (300) @(posedge clk);
        if (!cqs[ERROR_CQ].error) fail("the CQ answered with an error did not enter error");
        // Masked vector: the message is held and sent once at unmask
        set_vector(0, 1);
        doorbell(0, cqs[0].producer, 1'b1);
        cqe_percent = 30;
        traffic_on  = 1;
        software(60);
        traffic_on = 0;
        repeat (400) @(posedge clk);
        set_vector(0, 0);
        finish_checks();
        if (events_seen == 0) fail("the host error raised no CQ event");
      end
      "steady": begin
        traffic_on = 1;
        consumer(steady_rounds);
        finish_checks();
        if (seen_overflows != 0)
          fail($sformatf(
               "%0d of %0d CQEs discarded while software kept up", seen_overflows, cqes_seen));
      end
      "rate": begin
        int start_taken;
        int taken;
        cqe_percent = 100;
        traffic_on  = 1;
        repeat (600) @(posedge clk);
        start_taken = cqes_taken;
        repeat (3000) @(posedge clk);
        taken = cqes_taken - start_taken;
        traffic_on = 0;
        $display("MEASURE completion_rate: %0d CQEs taken in 3000 cycles, one every %0.2f cycles at 333 cycles of host latency (target 6, make test)",
                 taken, 3000.0 / real'(taken));
        if (taken * 6 < 3000) fail("CQEs taken slower than one every six cycles");
        // Moderation runs at the usual latency, because the model's message
        // deadline allows for short host latency only.
        repeat (800) @(posedge clk);
        mem.set_latency(10, 40);
        cqe_percent = 10;
        traffic_on  = 1;
        consumer(100);
        finish_checks();
      end
      "reset": begin
        traffic_on = 1;
        software(40);
        reset_pulse(3);
        traffic_on = 1;
        setup();
        software(40);
        // Two cycles, because the memory model's W stability property is not
        // disabled when it starts in the last reset cycle in the simulator.
        reset_pulse(2);
        setup();
        software(60);
        finish_checks();
      end
      default: begin
        traffic_on = 1;
        software(150);
        finish_checks();
      end
    endcase

    $display(
        "CQs %0d, CQEs %0d, messages %0d, CQ events %0d, discarded %0d, doorbell errors %0d, message errors %0d",
        CQ_COUNT, cqes_seen, messages_seen, events_seen, seen_overflows, seen_db_errors,
        seen_msix_errors);
    if (cqes_seen < 20 || messages_seen < 5) fail("too little traffic to mean anything");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 64'd200000;
    wait (cycle >= limit);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display(
        "state: cmd %0d db %0d irq %0d cqe %b room %0d cqe full %0d msix full %0d written %0d b %0d",
        cmd_valid, db_valid, irq_valid, cqe_valid, dut.room, dut.cqe_out_almost_full,
        dut.msix_almost_full, written, cqe_b_seen);
    $display("TEST FAILED");
    $finish;
  end

endmodule

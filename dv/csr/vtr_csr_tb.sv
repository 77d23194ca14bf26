// Register block bench: registers, commands against unit models, doorbells, events and counters.
`include "vtr_defs.vh"

module vtr_csr_tb;
  import vtr_dv_pkg::*;

  localparam int CONN_COUNT = 64;
  localparam int READ_TAGS = 32;
  localparam int ERROR_PORTS = 2;
  localparam int CONN_W = $clog2(CONN_COUNT);
  localparam int BUCKETS = CONN_COUNT / 4;
  localparam int CAUSE_LO = 448;

  localparam bit [15:0] A_CMD_ARG0 = 16'h0100;
  localparam bit [15:0] A_CMD_RES0 = 16'h0180;
  localparam bit [15:0] A_CMD_OPCODE = 16'h01C0;
  localparam bit [15:0] A_CMD_STATUS = 16'h01C4;
  localparam bit [15:0] A_EVENT_DATA = 16'h006C;
  localparam bit [15:0] A_EVENT_STATUS = 16'h0068;
  localparam bit [15:0] A_STATS_CONTROL = 16'h0070;
  localparam bit [15:0] A_SQ_DB = 16'h1000;
  localparam bit [15:0] A_RQ_DB = 16'h1004;
  localparam bit [15:0] A_CQ_DB = 16'h1008;

  // ==========================================================================
  // CLOCK, RESET, WATCHDOG
  // ==========================================================================

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic units_init_done = 1'b0;
  int errors = 0;
  longint cycle = 0;
  longint watchdog = 400000;
  string scenario = "commands";
  bit debug = 0;
  vtr_rng rng;

  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("FAIL at %0t: %s", $time, message);
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic [15:0] awaddr, araddr;
  logic [2:0] awprot, arprot;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic init_done;

  logic ctx_req_valid, ctx_req_ready, ctx_rsp_valid, ctx_rsp_ready, ctx_rsp_mismatch;
  logic [1:0] ctx_req_op, ctx_req_rec;
  logic [CONN_W-1:0] ctx_req_conn;
  logic [7:0] ctx_req_gen;
  logic [511:0] ctx_req_data, ctx_rsp_data;

  logic hash_valid, hash_ready, hash_done;
  logic [1:0] hash_op, hash_status;
  logic [11:0] hash_index;
  logic [ 7:0] hash_gen;
  logic [23:0] hash_data;

  logic gap_valid, gap_ready, gap_destroy;
  logic [CONN_W-1:0] gap_conn;
  logic [23:0] gap_psn;
  logic [7:0] gap_gen, cc_gen;
  logic timer_valid, timer_ready, timer_destroy, timer_modify;
  logic gapq_valid, gapq_ready, gapq_answer;
  logic [CONN_W-1:0] gapq_conn;
  logic [23:0] gapq_expected;
  logic timerq_valid, timerq_ready, timerq_answer;
  logic [CONN_W-1:0] timerq_conn;
  logic [19:0] timerq_rto;
  logic wqq_valid, wqq_ready, wqq_answer, wqq_answer_ready;
  logic [CONN_W-1:0] wqq_conn;
  logic [15:0] wqq_sq_done, wqq_rq_done;
  logic [CONN_W-1:0] timer_conn;
  logic [19:0] timer_rto;
  logic pclr_valid, pclr_ready;
  logic [CONN_W-1:0] pclr_conn;
  logic prate_valid, prate_ready;
  logic [CONN_W-1:0] prate_conn;
  logic [31:0] prate_peak, prate_average, prate_burst;
  logic cc_valid, cc_ready;
  logic [CONN_W-1:0] cc_conn;
  logic [31:0] cc_peak;
  logic [READ_TAGS-1:0] tag_busy;

  // Generic ports: 0 placement, 1 work-queue fetch, 2 completion, 3 ACK engine
  logic [3:0] unit_valid, unit_ready, unit_done;
  logic [1:0] unit_op[4];
  logic [11:0] unit_index[4];
  logic [7:0] unit_gen[4];
  logic [247:0] plc_data;
  logic [155:0] wq_data;
  logic [127:0] cmp_data;
  logic [23:0] ack_data;
  logic [3:0] plc_status;
  logic [7:0] cmp_status;

  logic wq_db_valid, wq_db_ready, wq_db_recv, cq_db_valid, cq_db_ready, cq_db_arm;
  logic [CONN_W-1:0] wq_db_conn;
  logic [15:0] wq_db_index, cq_db_index;
  logic [9:0] cq_db_cq;
  logic wq_db_ignored, cq_db_ignored;

  logic [ERROR_PORTS-1:0] error_valid, error_ready, error_done;
  logic [ERROR_PORTS*CONN_W-1:0] error_conn;
  logic [ERROR_PORTS*8-1:0] error_gen, error_status;
  logic cq_event_valid, cq_event_ready;
  logic [9:0] cq_event_cq;
  logic [7:0] cq_event_cause;
  logic irq_valid, irq_ready;
  logic [5:0] irq_vector;

  logic [1:0] drop_valid;
  logic [9:0] drop_cause;
  logic [45:0] stat_inc;
  logic tx_valid, rx_valid, release_valid, port_valid;
  logic [15:0] tx_bytes, release_late;
  logic [16:0] rx_bytes;
  logic [31:0] port_late;

  vtr_csr #(
      .CONN_COUNT (CONN_COUNT),
      .GAP_RANGES (4),
      .READ_TAGS  (READ_TAGS),
      .ERROR_PORTS(ERROR_PORTS)
  ) dut (
      .clk                         (clk),
      .rst                         (rst),
      .units_init_done             (units_init_done),
      .init_done                   (init_done),
      .s_axil_awaddr               (awaddr),
      .s_axil_awprot               (awprot),
      .s_axil_awvalid              (awvalid),
      .s_axil_awready              (awready),
      .s_axil_wdata                (wdata),
      .s_axil_wstrb                (wstrb),
      .s_axil_wvalid               (wvalid),
      .s_axil_wready               (wready),
      .s_axil_bresp                (bresp),
      .s_axil_bvalid               (bvalid),
      .s_axil_bready               (bready),
      .s_axil_araddr               (araddr),
      .s_axil_arprot               (arprot),
      .s_axil_arvalid              (arvalid),
      .s_axil_arready              (arready),
      .s_axil_rdata                (rdata),
      .s_axil_rresp                (rresp),
      .s_axil_rvalid               (rvalid),
      .s_axil_rready               (rready),
      .cfg_enable                  (),
      .cfg_local_mac               (),
      .cfg_local_ip4               (),
      .cfg_local_ip6               (),
      .cfg_udp_port                (),
      .cfg_send_credit             (),
      .cfg_recv_credit             (),
      .cfg_ack_coalesce            (),
      .cfg_cc_decrease             (),
      .cfg_cc_interval             (),
      .cfg_cc_increase             (),
      .cfg_cc_sweep                (),
      .cfg_rnr_delay               (),
      .cfg_retry_limit             (),
      .m_ctx_req_valid             (ctx_req_valid),
      .m_ctx_req_ready             (ctx_req_ready),
      .m_ctx_req_op                (ctx_req_op),
      .m_ctx_req_rec               (ctx_req_rec),
      .m_ctx_req_conn              (ctx_req_conn),
      .m_ctx_req_gen               (ctx_req_gen),
      .m_ctx_req_data              (ctx_req_data),
      .s_ctx_rsp_valid             (ctx_rsp_valid),
      .s_ctx_rsp_ready             (ctx_rsp_ready),
      .s_ctx_rsp_data              (ctx_rsp_data),
      .s_ctx_rsp_mismatch          (ctx_rsp_mismatch),
      .m_hash_cmd_valid            (hash_valid),
      .m_hash_cmd_ready            (hash_ready),
      .m_hash_cmd_op               (hash_op),
      .m_hash_cmd_index            (hash_index),
      .m_hash_cmd_gen              (hash_gen),
      .m_hash_cmd_data             (hash_data),
      .s_hash_cmd_done_valid       (hash_done),
      .s_hash_cmd_done_status      (hash_status),
      .m_gap_cmd_valid             (gap_valid),
      .m_gap_cmd_ready             (gap_ready),
      .m_gap_cmd_destroy           (gap_destroy),
      .m_gap_cmd_conn              (gap_conn),
      .m_gap_cmd_psn               (gap_psn),
      .m_gap_cmd_gen               (gap_gen),
      .m_timer_setup_valid         (timer_valid),
      .m_timer_setup_ready         (timer_ready),
      .m_timer_setup_conn          (timer_conn),
      .m_timer_setup_destroy       (timer_destroy),
      .m_timer_setup_modify        (timer_modify),
      .m_timer_setup_rto           (timer_rto),
      .m_gap_query_valid           (gapq_valid),
      .m_gap_query_ready           (gapq_ready),
      .m_gap_query_conn            (gapq_conn),
      .s_gap_query_valid           (gapq_answer),
      .s_gap_query_expected        (gapq_expected),
      .m_timer_query_valid         (timerq_valid),
      .m_timer_query_ready         (timerq_ready),
      .m_timer_query_conn          (timerq_conn),
      .s_timer_query_valid         (timerq_answer),
      .s_timer_query_rto           (timerq_rto),
      .m_wq_query_valid            (wqq_valid),
      .m_wq_query_ready            (wqq_ready),
      .m_wq_query_conn             (wqq_conn),
      .s_wq_query_valid            (wqq_answer),
      .s_wq_query_ready            (wqq_answer_ready),
      .s_wq_query_sq_done          (wqq_sq_done),
      .s_wq_query_rq_done          (wqq_rq_done),
      .m_pacer_clear_valid         (pclr_valid),
      .m_pacer_clear_ready         (pclr_ready),
      .m_pacer_clear_conn          (pclr_conn),
      .m_pacer_rate_valid          (prate_valid),
      .m_pacer_rate_ready          (prate_ready),
      .m_pacer_rate_conn           (prate_conn),
      .m_pacer_rate_peak           (prate_peak),
      .m_pacer_rate_average        (prate_average),
      .m_pacer_rate_burst          (prate_burst),
      .m_cc_rate_valid             (cc_valid),
      .m_cc_rate_ready             (cc_ready),
      .m_cc_rate_conn              (cc_conn),
      .m_cc_rate_peak              (cc_peak),
      .m_cc_rate_gen               (cc_gen),
      .tag_busy                    (tag_busy),
      .m_placement_cmd_valid       (unit_valid[0]),
      .m_placement_cmd_ready       (unit_ready[0]),
      .m_placement_cmd_op          (unit_op[0]),
      .m_placement_cmd_index       (unit_index[0]),
      .m_placement_cmd_gen         (unit_gen[0]),
      .m_placement_cmd_data        (plc_data),
      .s_placement_cmd_done_valid  (unit_done[0]),
      .s_placement_cmd_done_status (plc_status),
      .m_wq_cmd_valid              (unit_valid[1]),
      .m_wq_cmd_ready              (unit_ready[1]),
      .m_wq_cmd_op                 (unit_op[1]),
      .m_wq_cmd_index              (unit_index[1]),
      .m_wq_cmd_gen                (unit_gen[1]),
      .m_wq_cmd_data               (wq_data),
      .s_wq_cmd_done_valid         (unit_done[1]),
      .s_wq_cmd_done_status        (4'd0),
      .m_completion_cmd_valid      (unit_valid[2]),
      .m_completion_cmd_ready      (unit_ready[2]),
      .m_completion_cmd_op         (unit_op[2]),
      .m_completion_cmd_index      (unit_index[2]),
      .m_completion_cmd_gen        (unit_gen[2]),
      .m_completion_cmd_data       (cmp_data),
      .s_completion_cmd_done_valid (unit_done[2]),
      .s_completion_cmd_done_status(cmp_status),
      .m_ack_cmd_valid             (unit_valid[3]),
      .m_ack_cmd_ready             (unit_ready[3]),
      .m_ack_cmd_op                (unit_op[3]),
      .m_ack_cmd_index             (unit_index[3]),
      .m_ack_cmd_gen               (unit_gen[3]),
      .m_ack_cmd_data              (ack_data),
      .s_ack_cmd_done_valid        (unit_done[3]),
      .m_wq_db_valid               (wq_db_valid),
      .m_wq_db_ready               (wq_db_ready),
      .m_wq_db_recv                (wq_db_recv),
      .m_wq_db_conn                (wq_db_conn),
      .m_wq_db_index               (wq_db_index),
      .m_cq_db_valid               (cq_db_valid),
      .m_cq_db_ready               (cq_db_ready),
      .m_cq_db_cq                  (cq_db_cq),
      .m_cq_db_index               (cq_db_index),
      .m_cq_db_arm                 (cq_db_arm),
      .wq_db_ignored               (wq_db_ignored),
      .cq_db_ignored               (cq_db_ignored),
      .s_error_valid               (error_valid),
      .s_error_ready               (error_ready),
      .s_error_conn                (error_conn),
      .s_error_gen                 (error_gen),
      .s_error_status              (error_status),
      .m_error_done                (error_done),
      .s_cq_event_valid            (cq_event_valid),
      .s_cq_event_ready            (cq_event_ready),
      .s_cq_event_cq               (cq_event_cq),
      .s_cq_event_cause            (cq_event_cause),
      .m_event_irq_valid           (irq_valid),
      .m_event_irq_ready           (irq_ready),
      .m_event_irq_vector          (irq_vector),
      .stat_drop_valid             (drop_valid),
      .stat_drop_cause             (drop_cause),
      .stat_inc                    (stat_inc),
      .stat_tx_frame_valid         (tx_valid),
      .stat_tx_frame_bytes         (tx_bytes),
      .stat_rx_frame_valid         (rx_valid),
      .stat_rx_frame_bytes         (rx_bytes),
      .stat_release_valid          (release_valid),
      .stat_release_late           (release_late),
      .stat_port_valid             (port_valid),
      .stat_port_late              (port_late)
  );

  vtr_axil_drv #(
      .SALT(7)
  ) drv (
      .clk           (clk),
      .rst           (rst),
      .m_axil_awaddr (awaddr),
      .m_axil_awprot (awprot),
      .m_axil_awvalid(awvalid),
      .m_axil_awready(awready),
      .m_axil_wdata  (wdata),
      .m_axil_wstrb  (wstrb),
      .m_axil_wvalid (wvalid),
      .m_axil_wready (wready),
      .m_axil_bresp  (bresp),
      .m_axil_bvalid (bvalid),
      .m_axil_bready (bready),
      .m_axil_araddr (araddr),
      .m_axil_arprot (arprot),
      .m_axil_arvalid(arvalid),
      .m_axil_arready(arready),
      .m_axil_rdata  (rdata),
      .m_axil_rresp  (rresp),
      .m_axil_rvalid (rvalid),
      .m_axil_rready (rready)
  );

  // ==========================================================================
  // UNIT MODELS
  // ==========================================================================

  // Every operation a unit takes is logged as one line, and the bench
  // compares the log with the sequence its model expects.
  string op_log[$];
  string db_log[$];
  int ready_percent = 70;
  int done_delay_max = 12;

  // Context store
  logic [511:0] cfg_mem[int];
  logic [511:0] req_mem[int];
  logic [511:0] rsp_mem[int];
  typedef struct {
    logic [511:0] data;
    logic mismatch;
    int due;
  } ctx_answer_t;
  ctx_answer_t ctx_answers[$];

  function automatic logic [511:0] mem_get(int kind, int conn);
    if (kind == 0) return cfg_mem.exists(conn) ? cfg_mem[conn] : '0;
    if (kind == 1) return req_mem.exists(conn) ? req_mem[conn] : '0;
    return rsp_mem.exists(conn) ? rsp_mem[conn] : '0;
  endfunction

  // Hash table
  logic hash_valid_way[BUCKETS][4];
  logic [23:0] hash_number[BUCKETS][4];
  int hash_done_due[$];
  logic [1:0] hash_done_status[$];

  // Query answers of the gap tracker and the timers, a value per connection
  // that only the bench knows
  int gapq_due[$];
  int timerq_due[$];
  logic [23:0] gapq_value[$];
  logic [19:0] timerq_value[$];

  function automatic logic [23:0] gap_secret(int conn);
    return 24'(conn * 7919 + 24'h5A5A17);
  endfunction

  function automatic logic [19:0] timer_secret(int conn);
    return 20'(conn * 104729 + 20'h3C3C1);
  endfunction

  // Done indices of the work-queue fetch, answered with a valid that waits
  // for ready
  int wqq_due[$];
  logic [31:0] wqq_value[$];

  function automatic logic [31:0] wq_secret(int conn);
    return {16'(conn * 2039 + 16'h9E37), 16'(conn * 6007 + 16'h1B5D)};  // receive, send
  endfunction

  // Generic units
  int unit_due[4][$];
  bit plc_inject = 0;
  bit cmp_inject = 0;  // the completion unit refuses with IN_USE

  // Tags of the destroy wait
  logic [READ_TAGS-1:0] tags_waited;
  bit tags_armed = 0;

  task automatic reset_models();
    cfg_mem.delete();
    req_mem.delete();
    rsp_mem.delete();
    ctx_answers.delete();
    hash_done_due.delete();
    hash_done_status.delete();
    gapq_due.delete();
    timerq_due.delete();
    gapq_value.delete();
    timerq_value.delete();
    wqq_due.delete();
    wqq_value.delete();
    for (int unit = 0; unit < 4; unit++) unit_due[unit].delete();
    for (int bucket = 0; bucket < BUCKETS; bucket++)
      for (int way = 0; way < 4; way++) hash_valid_way[bucket][way] = 0;
    op_log.delete();
    db_log.delete();
    tags_armed = 0;
  endtask

  function automatic string unit_line(int unit);
    case (unit)
      0:
      return $sformatf("plc o%0d i%0d g%0d d%h", unit_op[0], unit_index[0], unit_gen[0], plc_data);
      1: return $sformatf("wq o%0d i%0d g%0d d%h", unit_op[1], unit_index[1], unit_gen[1], wq_data);
      2: return $sformatf("cmp o%0d i%0d d%h", unit_op[2], unit_index[2], cmp_data);
      default:
      return $sformatf("ack o%0d i%0d g%0d d%h", unit_op[3], unit_index[3], unit_gen[3], ack_data);
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      ctx_req_ready <= 1'b0;
      ctx_rsp_valid <= 1'b0;
      hash_ready <= 1'b0;
      hash_done <= 1'b0;
      gap_ready <= 1'b0;
      timer_ready <= 1'b0;
      gapq_ready <= 1'b0;
      gapq_answer <= 1'b0;
      timerq_ready <= 1'b0;
      timerq_answer <= 1'b0;
      wqq_ready <= 1'b0;
      wqq_answer <= 1'b0;
      pclr_ready <= 1'b0;
      prate_ready <= 1'b0;
      cc_ready <= 1'b0;
      unit_ready <= 4'd0;
      unit_done <= 4'd0;
      wq_db_ready <= 1'b0;
      cq_db_ready <= 1'b0;
      tag_busy <= '0;
    end else begin
      // Context store requests
      if (ctx_req_valid && ctx_req_ready) begin
        automatic int conn = int'(ctx_req_conn);
        if (ctx_req_op == `VTR_CTX_OP_WRITEBACK) begin
          op_log.push_back($sformatf("ctx wb r%0d c%0d d%h", ctx_req_rec, conn, ctx_req_data));
          if (ctx_req_rec == `VTR_CTX_REC_CFG) cfg_mem[conn] = ctx_req_data;
          else if (ctx_req_rec == `VTR_CTX_REC_REQ) req_mem[conn] = ctx_req_data;
          else rsp_mem[conn] = ctx_req_data;
          if (tags_armed == 0 && ctx_req_rec == `VTR_CTX_REC_CFG &&
              ctx_req_data[1:0] == `VTR_CS_DRAIN) begin
            tags_waited = tag_busy;
            tags_armed  = 1;
          end
        end else begin
          automatic ctx_answer_t answer;
          automatic logic [511:0] cfg_now = mem_get(0, conn);
          // A configuration snapshot is judged by its mismatch flag, so its
          // generation is left out of the line.
          if (ctx_req_rec == `VTR_CTX_REC_CFG)
            op_log.push_back($sformatf("ctx o%0d r0 c%0d", ctx_req_op, conn));
          else
            op_log.push_back(
                $sformatf("ctx o%0d r%0d c%0d g%0d", ctx_req_op, ctx_req_rec, conn, ctx_req_gen));
          answer.data = mem_get(int'(ctx_req_rec), conn);
          answer.mismatch = (cfg_now[`VTR_CFG_GEN] != ctx_req_gen);
          answer.due = int'(cycle) + int'(rng.below(8));
          ctx_answers.push_back(answer);
        end
      end
      ctx_req_ready <= rng.percent(ready_percent);

      // Context store answers, in order
      if (ctx_rsp_valid && ctx_rsp_ready) begin
        ctx_rsp_valid <= 1'b0;
        void'(ctx_answers.pop_front());
      end else if (!ctx_rsp_valid && ctx_answers.size() > 0 && ctx_answers[0].due <= cycle) begin
        ctx_rsp_valid    <= 1'b1;
        ctx_rsp_data     <= ctx_answers[0].data;
        ctx_rsp_mismatch <= ctx_answers[0].mismatch;
      end

      // Hash table
      hash_done <= 1'b0;
      if (hash_valid && hash_ready) begin
        automatic int bucket = int'(hash_data) % BUCKETS;
        automatic bit found = 0;
        automatic bit full = 1;
        automatic int free_way = -1;
        op_log.push_back($sformatf(
                         "hash o%0d i%0d g%0d n%h", hash_op, hash_index, hash_gen, hash_data));
        for (int way = 0; way < 4; way++) begin
          if (hash_valid_way[bucket][way] && hash_number[bucket][way] == hash_data) found = 1;
          if (!hash_valid_way[bucket][way]) begin
            full = 0;
            if (free_way < 0) free_way = way;
          end
        end
        if (hash_op == 2'd1 && !found && !full) begin
          hash_valid_way[bucket][free_way] = 1;
          hash_number[bucket][free_way] = hash_data;
        end
        if (hash_op == 2'd2) begin
          for (int way = 0; way < 4; way++)
          if (hash_valid_way[bucket][way] && hash_number[bucket][way] == hash_data)
            hash_valid_way[bucket][way] = 0;
        end
        hash_done_due.push_back(int'(cycle) + 1 + int'(rng.below(done_delay_max)));
        hash_done_status.push_back({full, found});
      end
      if (hash_done_due.size() > 0 && hash_done_due[0] <= cycle) begin
        hash_done   <= 1'b1;
        hash_status <= hash_done_status.pop_front();
        void'(hash_done_due.pop_front());
      end
      hash_ready <= rng.percent(ready_percent);

      // Units that act on the handshake
      if (gap_valid && gap_ready)
        op_log.push_back($sformatf(
                         "gap d%0d c%0d p%h g%0d", gap_destroy, gap_conn, gap_psn, gap_gen));
      if (timer_valid && timer_ready)
        op_log.push_back($sformatf(
                         "timer d%0d m%0d c%0d r%0d", timer_destroy, timer_modify, timer_conn, timer_rto
                         ));

      // Queries, answered by one pulse some cycles later
      gapq_answer   <= 1'b0;
      timerq_answer <= 1'b0;
      if (gapq_valid && gapq_ready) begin
        op_log.push_back($sformatf("gapq c%0d", gapq_conn));
        gapq_due.push_back(int'(cycle) + 1 + int'(rng.below(4)));
        gapq_value.push_back(gap_secret(int'(gapq_conn)));
      end
      if (timerq_valid && timerq_ready) begin
        op_log.push_back($sformatf("timerq c%0d", timerq_conn));
        timerq_due.push_back(int'(cycle) + 1 + int'(rng.below(4)));
        timerq_value.push_back(timer_secret(int'(timerq_conn)));
      end
      if (gapq_due.size() > 0 && gapq_due[0] <= cycle) begin
        gapq_answer   <= 1'b1;
        gapq_expected <= gapq_value.pop_front();
        void'(gapq_due.pop_front());
      end
      if (timerq_due.size() > 0 && timerq_due[0] <= cycle) begin
        timerq_answer <= 1'b1;
        timerq_rto    <= timerq_value.pop_front();
        void'(timerq_due.pop_front());
      end
      gapq_ready   <= rng.percent(ready_percent);
      timerq_ready <= rng.percent(ready_percent);

      // Work-queue fetch query: the answer holds until the block takes it
      if (wqq_valid && wqq_ready) begin
        op_log.push_back($sformatf("wqq c%0d", wqq_conn));
        wqq_due.push_back(int'(cycle) + 1 + int'(rng.below(6)));
        wqq_value.push_back(wq_secret(int'(wqq_conn)));
      end
      if (wqq_answer && wqq_answer_ready) begin
        wqq_answer <= 1'b0;
        void'(wqq_value.pop_front());
        void'(wqq_due.pop_front());
      end else if (!wqq_answer && wqq_due.size() > 0 && wqq_due[0] <= cycle) begin
        wqq_answer  <= 1'b1;
        wqq_rq_done <= wqq_value[0][31:16];
        wqq_sq_done <= wqq_value[0][15:0];
      end
      wqq_ready <= rng.percent(ready_percent);
      if (pclr_valid && pclr_ready) op_log.push_back($sformatf("pclr c%0d", pclr_conn));
      if (prate_valid && prate_ready)
        op_log.push_back(
            $sformatf("prate c%0d %h %h %h", prate_conn, prate_peak, prate_average, prate_burst));
      if (cc_valid && cc_ready)
        op_log.push_back($sformatf("cc c%0d %h g%0d", cc_conn, cc_peak, cc_gen));
      gap_ready   <= rng.percent(ready_percent);
      timer_ready <= rng.percent(ready_percent);
      pclr_ready  <= rng.percent(ready_percent);
      prate_ready <= rng.percent(ready_percent);
      cc_ready    <= rng.percent(ready_percent);

      // Generic units
      unit_done <= 4'd0;
      for (int unit = 0; unit < 4; unit++) begin
        if (unit_valid[unit] && unit_ready[unit]) begin
          op_log.push_back(unit_line(unit));
          unit_due[unit].push_back(int'(cycle) + int'(rng.below(done_delay_max)));
          if (unit == 1 && unit_op[1] == 2'd1 && tags_armed) begin
            if ((tags_waited) != '0)
              fail($sformatf("work-queue destroy before the read tags %h returned", tags_waited));
            tags_armed = 0;
          end
        end
        if (unit_due[unit].size() > 0 && unit_due[unit][0] <= cycle) begin
          unit_done[unit] <= 1'b1;
          void'(unit_due[unit].pop_front());
        end
        unit_ready[unit] <= rng.percent(ready_percent);
      end
      plc_status <= plc_inject ? 4'd6 : 4'd0;
      cmp_status <= cmp_inject ? 8'd2 : 8'd0;

      // Doorbells
      if (wq_db_valid && wq_db_ready)
        db_log.push_back($sformatf("db r%0d c%0d x%h", wq_db_recv, wq_db_conn, wq_db_index));
      if (cq_db_valid && cq_db_ready)
        db_log.push_back($sformatf("cqdb q%0d a%0d x%h", cq_db_cq, cq_db_arm, cq_db_index));
      wq_db_ready <= rng.percent(ready_percent);
      cq_db_ready <= rng.percent(ready_percent);

      // Read tags come and go
      for (int tag = 0; tag < READ_TAGS; tag++) begin
        if (tag_busy[tag] && rng.percent(3)) tag_busy[tag] <= 1'b0;
        else if (!tag_busy[tag] && rng.percent(2)) tag_busy[tag] <= 1'b1;
      end
      if (tags_armed) tags_waited = tags_waited & tag_busy;
    end
  end

  // ==========================================================================
  // REFERENCE MODEL OF THE COMMANDS
  // ==========================================================================

  typedef bit [31:0] args_t[24];

  typedef struct {
    int conn;
    int gen;
    bit [7:0] status;
  } report_t;


  int m_state[CONN_COUNT];
  int m_gen[CONN_COUNT];
  logic [511:0] m_cfg[CONN_COUNT];
  bit m_region[1024];
  bit m_cq[1024];
  int m_cq_refs[1024];
  bit [31:0] m_events[$];
  int m_conn_errors;
  int m_retry_errors;

  task automatic reset_reference();
    for (int conn = 0; conn < CONN_COUNT; conn++) begin
      m_state[conn] = 0;
      m_gen[conn]   = 0;
      m_cfg[conn]   = '0;
    end
    for (int index = 0; index < 1024; index++) begin
      m_region[index] = 0;
      m_cq[index] = 0;
      m_cq_refs[index] = 0;
    end
    m_events.delete();
    m_conn_errors = 0;
    m_retry_errors = 0;
  endtask

  function automatic bit misaligned(bit [63:0] base, int log_entries, int entry_bytes);
    longint unsigned bytes = longint'(entry_bytes) << log_entries;
    if (bytes > 4096) bytes = 4096;
    return (base % bytes) != 0;
  endfunction

  function automatic bit rates_bad(args_t args);
    bit [31:0] lo = 32'h0000F5C3;
    bit [31:0] hi = 32'h25800000;
    return args[18] < lo || args[18] > hi || args[19] < lo || args[19] > hi ||
        args[19] > args[18] || args[20] == 0 || longint'(args[20]) >= 8 * longint'(args[19]);
  endfunction

  function automatic bit rto_bad(args_t args);
    return args[17][19:0] < 8 || args[17][19:0] > 1001001;
  endfunction

  function automatic logic [511:0] create_record(args_t args, int gen);
    logic [511:0] record = '0;
    record[1:0] = 2'd1;
    record[9:2] = gen[7:0];
    record[11:10] = args[0][13:12];
    record[12] = args[0][14];
    record[13] = args[0][15];
    record[39:16] = args[1][23:0];
    record[63:40] = args[2][23:0];
    record[111:64] = {args[4][15:0], args[3]};
    record[127:112] = args[4][31:16];
    record[255:128] = args[0][15] ? {args[8], args[7], args[6], args[5]} : {96'd0, args[5]};
    record[271:256] = args[9][15:0];
    record[281:272] = args[10][9:0];
    record[291:282] = args[10][25:16];
    record[295:292] = args[0][19:16];
    record[299:296] = args[0][23:20];
    record[363:300] = {args[12], args[11]};
    record[427:364] = {args[14], args[13]};
    record[447:428] = args[17][19:0];
    return record;
  endfunction

  // Predicts the error and the unit operations of one command, and applies
  // its effect to the reference model.
  function automatic int predict(bit [7:0] opcode, args_t args, ref string expected[$],
                                 ref bit [31:0] results[8]);
    int conn = int'(args[0][11:0]);
    bit index_bad = conn >= CONN_COUNT;
    int err;
    expected.delete();
    foreach (results[word]) results[word] = '0;
    case (opcode)
      8'h01: begin
        int sq_log = int'(args[0][19:16]);
        int rq_log = int'(args[0][23:20]);
        int send_cq = int'(args[10][9:0]);
        int recv_cq = int'(args[10][25:16]);
        int bucket = int'(args[1][23:0]) % BUCKETS;
        bit found = 0;
        bit full = 1;
        int gen;
        logic [511:0] req_init = '0;
        logic [511:0] rsp_init = '0;
        if (index_bad || args[0][13:12] == 3 || sq_log == 0 || rq_log == 0 || misaligned(
                {args[12], args[11]}, sq_log, 64
            ) || misaligned(
                {args[14], args[13]}, rq_log, 32
            ) || rto_bad(
                args
            ) || rates_bad(
                args
            ))
          return 1;
        expected.push_back($sformatf("ctx o0 r0 c%0d", conn));
        if (m_state[conn] != 0) return 2;
        for (int way = 0; way < 4; way++) begin
          if (hash_valid_way[bucket][way] && hash_number[bucket][way] == args[1][23:0]) found = 1;
          if (!hash_valid_way[bucket][way]) full = 0;
        end
        gen = (m_gen[conn] + 1) % 256;
        expected.push_back($sformatf("hash o0 i%0d g%0d n%h", conn, gen, args[1][23:0]));
        if (found) return 2;
        if (!m_cq[send_cq] || !m_cq[recv_cq]) return 3;
        if (full) return 4;
        m_cfg[conn] = create_record(args, gen);
        req_init[23:0] = args[15][23:0];
        req_init[47:24] = args[15][23:0];
        req_init[71:48] = args[15][23:0];
        rsp_init[23:0] = args[16][23:0];
        expected.push_back($sformatf("ctx wb r0 c%0d d%h", conn, m_cfg[conn]));
        expected.push_back($sformatf("ctx o1 r1 c%0d g%0d", conn, gen));
        expected.push_back($sformatf("ctx wb r1 c%0d d%h", conn, req_init));
        expected.push_back($sformatf("ctx o1 r2 c%0d g%0d", conn, gen));
        expected.push_back($sformatf("ctx wb r2 c%0d d%h", conn, rsp_init));
        expected.push_back($sformatf("gap d0 c%0d p%h g%0d", conn, args[16][23:0], gen));
        expected.push_back($sformatf("timer d0 m0 c%0d r%0d", conn, args[17][19:0]));
        expected.push_back($sformatf("pclr c%0d", conn));
        expected.push_back($sformatf("prate c%0d %h %h %h", conn, args[18], args[19], args[20]));
        expected.push_back($sformatf("cc c%0d %h g%0d", conn, args[18], gen));
        expected.push_back($sformatf(
                           "wq o0 i%0d g%0d d%h",
                           conn,
                           gen,
                           {
                             args[10][25:16],
                             args[10][9:0],
                             args[0][23:20],
                             args[0][19:16],
                             args[14],
                             args[13],
                             args[12],
                             args[11]
                           }
                           ));
        expected.push_back($sformatf(
                           "plc o2 i%0d g%0d d%h",
                           conn,
                           gen,
                           {
                             args[0][13:12],
                             args[0][25:24],
                             args[0][19:16],
                             args[9][15:0],
                             args[1],
                             args[8],
                             args[7],
                             args[6],
                             args[5],
                             args[4],
                             args[3]
                           }
                           ));
        expected.push_back($sformatf("ack o0 i%0d g%0d d%h", conn, gen, args[15][23:0]));
        expected.push_back($sformatf("hash o1 i%0d g%0d n%h", conn, gen, args[1][23:0]));
        m_state[conn] = 1;
        m_gen[conn]   = gen;
        m_cq_refs[send_cq]++;
        m_cq_refs[recv_cq]++;
        results[0] = gen;
        return 0;
      end

      8'h02: begin
        bit [3:0] mask = args[21][3:0];
        bit to_error;
        if (index_bad) return 1;
        expected.push_back($sformatf("ctx o0 r0 c%0d", conn));
        if ((mask[0] && rates_bad(args)) || (mask[2] && rto_bad(args))) return 1;
        if (m_state[conn] == 0) return 3;
        to_error = mask[3] && m_state[conn] == 1;
        if (mask[0]) begin
          expected.push_back($sformatf("prate c%0d %h %h %h", conn, args[18], args[19], args[20]));
          expected.push_back($sformatf("cc c%0d %h g%0d", conn, args[18], m_gen[conn]));
        end
        if (mask[1]) m_cfg[conn][12] = args[0][14];
        if (mask[2]) m_cfg[conn][447:428] = args[17][19:0];
        if (to_error) begin
          m_cfg[conn][1:0] = 2'd2;
          m_cfg[conn][CAUSE_LO+:8] = 8'd5;
          m_state[conn] = 2;
        end
        if (mask[1] || mask[2] || to_error)
          expected.push_back($sformatf("ctx wb r0 c%0d d%h", conn, m_cfg[conn]));
        if (mask[2]) expected.push_back($sformatf("timer d0 m1 c%0d r%0d", conn, args[17][19:0]));
        if (to_error) begin
          expected.push_back($sformatf(
                             "wq o2 i%0d g%0d d%h",
                             conn,
                             m_gen[conn],
                             {
                               args[10][25:16],
                               args[10][9:0],
                               args[0][23:20],
                               args[0][19:16],
                               args[14],
                               args[13],
                               args[12],
                               args[11]
                             }
                             ));
          expected.push_back($sformatf("ack o2 i%0d g%0d d%h", conn, m_gen[conn], args[15][23:0]));
          m_events.push_back({1'b1, 3'd1, 8'd5, 8'd0, 12'(conn)});
          m_conn_errors++;
        end
        return 0;
      end

      8'h03: begin
        logic [511:0] record;
        if (index_bad) return 1;
        expected.push_back($sformatf("ctx o0 r0 c%0d", conn));
        if (m_state[conn] == 0) return 3;
        record = m_cfg[conn];
        expected.push_back($sformatf("hash o2 i%0d g%0d n%h", conn, m_gen[conn], record[39:16]));
        record[1:0] = 2'd3;
        expected.push_back($sformatf("ctx wb r0 c%0d d%h", conn, record));
        expected.push_back($sformatf("pclr c%0d", conn));
        expected.push_back($sformatf("timer d1 m0 c%0d r%0d", conn, args[17][19:0]));
        expected.push_back($sformatf("ack o1 i%0d g%0d d%h", conn, m_gen[conn], args[15][23:0]));
        expected.push_back($sformatf(
                           "wq o1 i%0d g%0d d%h",
                           conn,
                           m_gen[conn],
                           {
                             args[10][25:16],
                             args[10][9:0],
                             args[0][23:20],
                             args[0][19:16],
                             args[14],
                             args[13],
                             args[12],
                             args[11]
                           }
                           ));
        expected.push_back($sformatf("gap d1 c%0d p%h g%0d", conn, args[16][23:0], m_gen[conn]));
        record[1:0] = 2'd0;
        expected.push_back($sformatf("ctx wb r0 c%0d d%h", conn, record));
        m_cq_refs[int'(record[281:272])]--;
        m_cq_refs[int'(record[291:282])]--;
        m_state[conn] = 0;
        m_cfg[conn]   = record;
        return 0;
      end

      8'h04: begin
        logic [511:0] req = mem_get(1, conn);
        logic [511:0] rsp = mem_get(2, conn);
        if (index_bad) return 1;
        expected.push_back($sformatf("ctx o0 r0 c%0d", conn));
        if (m_state[conn] == 0) return 3;
        expected.push_back($sformatf("ctx o0 r1 c%0d g%0d", conn, m_gen[conn]));
        expected.push_back($sformatf("ctx o0 r2 c%0d g%0d", conn, m_gen[conn]));
        expected.push_back($sformatf("gapq c%0d", conn));
        expected.push_back($sformatf("timerq c%0d", conn));
        expected.push_back($sformatf("wqq c%0d", conn));
        results[0] = {8'd0, m_cfg[conn][CAUSE_LO+:8], 8'(m_gen[conn]), 6'd0, 2'(m_state[conn])};
        results[1] = {8'd0, req[23:0]};
        results[2] = {8'd0, req[47:24]};
        results[3] = {8'd0, gap_secret(conn)};
        results[4] = {8'd0, rsp[23:0]};
        results[5] = {28'd0, req[379:376]};
        results[6] = {12'd0, timer_secret(conn)};
        results[7] = wq_secret(conn);
        return 0;
      end

      8'h10: begin
        int region = int'(args[0][9:0]);
        bit [64:0] last = {1'b0, args[4], args[3]} + {1'b0, args[6], args[5]};
        if (args[1][9:0] != args[0][9:0] || {args[6], args[5]} == 0 ||
            last > 65'h1_0000_0000_0000_0000 || args[0][25:24] == 3 || args[7][5:0] != 0)
          return 1;
        if (m_region[region]) return 6;
        expected.push_back($sformatf(
                           "plc o0 i%0d g0 d%h",
                           region,
                           {
                             args[0][13:12],
                             args[0][25:24],
                             args[0][19:16],
                             args[2][15:0],
                             args[1],
                             args[8],
                             args[7],
                             args[6],
                             args[5],
                             args[4],
                             args[3]
                           }
                           ));
        if (plc_inject) return 6;
        m_region[region] = 1;
        return 0;
      end

      8'h11: begin
        int region = int'(args[0][9:0]);
        if (!m_region[region]) return 3;
        expected.push_back($sformatf(
                           "plc o1 i%0d g0 d%h",
                           region,
                           {
                             args[0][13:12],
                             args[0][25:24],
                             args[0][19:16],
                             args[2][15:0],
                             args[1],
                             args[8],
                             args[7],
                             args[6],
                             args[5],
                             args[4],
                             args[3]
                           }
                           ));
        m_region[region] = 0;
        return 0;
      end

      8'h20: begin
        int cq = int'(args[0][9:0]);
        int log_entries = int'(args[0][19:16]);
        if (log_entries == 0 || misaligned(
                {args[2], args[1]}, log_entries, 32
            ) || args[3][15:0] == 0)
          return 1;
        if (m_cq[cq]) return 2;
        expected.push_back($sformatf("cmp o0 i%0d d%h", cq, {args[3], args[2], args[1], args[0]}));
        if (cmp_inject) return 2;
        m_cq[cq] = 1;
        return 0;
      end

      8'h21: begin
        int cq = int'(args[0][9:0]);
        if (!m_cq[cq]) return 3;
        if (m_cq_refs[cq] != 0) return 2;
        expected.push_back($sformatf("cmp o1 i%0d d%h", cq, {args[3], args[2], args[1], args[0]}));
        if (cmp_inject) return 2;
        m_cq[cq] = 0;
        return 0;
      end

      8'h30: begin
        if (args[1][1:0] != 0) return 1;
        expected.push_back($sformatf(
                           "cmp o3 i%0d d%h", args[0][5:0], {args[3], args[2], args[1], args[0]}));
        if (cmp_inject) return 2;
        return 0;
      end

      default: return 1;
    endcase
  endfunction

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================

  function automatic bit [31:0] pick_rate();
    return 32'h0000F5C3 + rng.below(32'h25800000 - 32'h0000F5C3 + 1);
  endfunction

  function automatic args_t random_args(bit [7:0] opcode, bit faults = 1);
    args_t args;
    int sq_log = rng.range(1, 15);
    int rq_log = rng.range(1, 15);
    bit [31:0] peak = pick_rate();
    bit [31:0] average = 32'h0000F5C3 + rng.below(peak - 32'h0000F5C3 + 1);
    foreach (args[word]) args[word] = rng.next32();
    case (opcode)
      8'h01, 8'h02, 8'h03, 8'h04: begin
        args[0] = {
          8'd0,
          4'(rq_log),
          4'(sq_log),
          rng.next32() % 2 == 0,
          1'(rng.below(2)),
          2'(rng.below(3)),
          12'(rng.below(6))
        };
        // Numbers crowd a few buckets, so buckets fill up and numbers repeat
        args[1] = rng.percent(50) ? {8'd0, 24'(BUCKETS * rng.below(8))} :
            {8'd0, 24'(rng.below(3) + BUCKETS * rng.below(6))};
        args[10] = {6'd0, 10'(rng.below(4)), 6'd0, 10'(rng.below(4))};
        args[11] = args[11] & ~32'hFFF;
        args[13] = args[13] & ~32'hFFF;
        args[17] = rng.range(8, 1001001);
        args[18] = peak;
        args[19] = average;
        args[20] = 1 + rng.below(7 * average);
        args[21] = rng.below(16);
      end
      8'h10, 8'h11: begin
        args[0] = {6'd0, 2'(rng.below(3)), 4'd0, 4'(rng.below(16)), 6'd0, 10'(rng.below(6))};
        args[1] = {rng.next32() >> 10, args[0][9:0]};
        args[4] = rng.below(16);
        args[6] = rng.below(2) ? 32'hFFFF_FFFF - args[4] : rng.below(4);
        args[7] = args[7] & ~32'h3F;
      end
      8'h20, 8'h21: begin
        args[0] = {2'd0, 6'(rng.below(64)), 4'd0, 4'(rng.range(1, 15)), 6'd0, 10'(rng.below(6))};
        args[1] = args[1] & ~32'hFFF;
        args[3][15:0] = 1 + rng.below(65535);
      end
      8'h30: begin
        args[1] = args[1] & ~32'h3;
      end
      default: begin
      end
    endcase

    // One field out of range now and then
    if (faults && rng.percent(15)) begin
      case (rng.below(
          10
      ))
        0: args[0][11:0] = 12'(CONN_COUNT + rng.below(4096 - CONN_COUNT));
        1: args[0][13:12] = 3;
        2: args[0][19:16] = 0;
        3: args[11][5:0] = 6'(1 + rng.below(63));
        4: args[17] = rng.below(8);
        5: args[19] = args[18] + 1;
        6: args[20] = 8 * args[19];
        7: args[1][9:0] = args[1][9:0] + 1;
        8: args[3][15:0] = 0;
        default: args[1][1:0] = 2'd2;
      endcase
    end
    return args;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic compare_log(string what, ref string expected[$]);
    if (op_log.size() != expected.size()) begin
      fail($sformatf("%s: %0d unit operations, expected %0d", what, op_log.size(), expected.size()
           ));
      foreach (op_log[line]) $display("  got      %s", op_log[line]);
      foreach (expected[line]) $display("  expected %s", expected[line]);
    end else begin
      foreach (expected[line])
      if (op_log[line] != expected[line])
        fail($sformatf(
             "%s: operation %0d is\n  %s\nexpected\n  %s", what, line, op_log[line], expected[line]
             ));
    end
    op_log.delete();
  endtask

  // One command with its prediction and checks
  task automatic run_command(bit [7:0] opcode, args_t args, bit concurrent = 0);
    string expected[$];
    bit [31:0] predicted[8];
    bit [31:0] results[8];
    bit [7:0] status;
    int err;
    cmd_args_t driver_args;
    plc_inject = (opcode == 8'h10) && rng.percent(15);
    cmp_inject = (opcode == 8'h20 || opcode == 8'h21 || opcode == 8'h30) && rng.percent(10);
    err = predict(opcode, args, expected, predicted);
    error_counts[err]++;
    foreach (args[word]) driver_args[word] = args[word];
    if (concurrent) begin
      // A report and a doorbell arrive while the command runs. The report is
      // served after the command, so its operations follow.
      report_t report;
      bit raised = 0;
      fork
        drv.command(opcode, driver_args, 24, status, results);
        begin
          while (!dut.cmd_busy) @(posedge clk);
          if (rng.percent(60)) begin
            raise_report(report);
            raised = 1;
          end
        end
        begin
          while (!dut.cmd_busy) @(posedge clk);
          wait_cycles(rng.below(20));
          doorbell(1, opcode == 8'h01 ? int'(args[0][11:0]) : -1);
        end
      join
      if (raised) begin
        wait_cycles(150);
        expect_report(report, expected);
      end
    end else begin
      drv.command(opcode, driver_args, 24, status, results);
    end
    if (status != 8'(err))
      fail($sformatf("command %h returned %0d, expected %0d", opcode, status, err));
    compare_log($sformatf("command %h", opcode), expected);
    if (err == 0) begin
      foreach (predicted[word])
      if (results[word] != predicted[word])
        fail(
            $sformatf(
            "command %h result %0d is %h, expected %h", opcode, word, results[word], predicted[word]
            ));
    end
    plc_inject = 0;
    cmp_inject = 0;
  endtask

  // An error report from a unit, served between commands
  task automatic raise_report(output report_t report);
    int port = rng.below(ERROR_PORTS);
    report.conn = rng.below(6);
    report.gen = (rng.percent(80) ? m_gen[report.conn] : m_gen[report.conn] + 1) % 256;
    report.status = 8'(rng.range(1, 7));
    error_conn[port*CONN_W+:CONN_W] <= CONN_W'(report.conn);
    error_gen[port*8+:8] <= 8'(report.gen);
    error_status[port*8+:8] <= report.status;
    error_valid[port] <= 1'b1;
    do @(posedge clk); while (!error_ready[port]);
    error_valid[port] <= 1'b0;
    // The source is told once the report is served or dropped
    for (int waited = 0; waited < 4000; waited++) begin
      @(posedge clk);
      if (error_done[port]) return;
    end
    fail($sformatf("no done for the error report on port %0d", port));
  endtask

  function automatic void expect_report(report_t report, ref string expected[$]);
    int conn = report.conn;
    expected.push_back($sformatf("ctx o0 r0 c%0d", conn));
    if (m_state[conn] == 1 && report.gen == m_gen[conn]) begin
      m_cfg[conn][1:0] = 2'd2;
      m_cfg[conn][CAUSE_LO+:8] = report.status;
      m_state[conn] = 2;
      expected.push_back($sformatf("ctx wb r0 c%0d d%h", conn, m_cfg[conn]));
      m_events.push_back({1'b1, 3'd1, report.status, 8'd0, 12'(conn)});
      m_conn_errors++;
      if (report.status == 8'd4) m_retry_errors++;
    end
  endfunction

  task automatic report_error();
    report_t report;
    string   expected[$];
    raise_report(report);
    expect_report(report, expected);
    wait_cycles(150);
    compare_log("error report", expected);
  endtask

  // Traffic changes the requester and responder records between commands
  task automatic touch_records();
    int conn = rng.below(6);
    if (m_state[conn] == 0) return;
    req_mem[conn][23:0] = rng.next32();
    req_mem[conn][47:24] = rng.next32();
    req_mem[conn][379:376] = rng.next32();
    rsp_mem[conn][23:0] = rng.next32();
    rsp_mem[conn][231:216] = rng.next32();
    req_mem[conn][398:383] = rng.next32();
    rsp_mem[conn][247:232] = rng.next32();
  endtask

  // A doorbell for the connection of a create in flight is refused only
  // while the create runs, so a concurrent doorbell never names it.
  task automatic doorbell(bit queues_only, int avoid = -1);
    int kind = queues_only ? rng.below(2) : rng.below(3);
    bit [31:0] value = rng.next32();
    string expected[$];
    if (kind < 2) begin
      value[31:20] = rng.percent(80) ? 12'(rng.below(CONN_COUNT)) :
          12'(CONN_COUNT + rng.below(4096 - CONN_COUNT));
      if (int'(value[31:20]) == avoid) value[31:20] = 12'(avoid + 1);
      if (value[31:20] < CONN_COUNT)
        expected.push_back($sformatf("db r%0d c%0d x%h", kind, value[25:20], value[15:0]));
      drv.write_reg(kind == 0 ? A_SQ_DB : A_RQ_DB, value);
    end else begin
      value[31:22] = 10'(rng.below(5));
      if (m_cq[int'(value[31:22])])
        expected.push_back($sformatf("cqdb q%0d a%0d x%h", value[31:22], value[20], value[15:0]));
      drv.write_reg(A_CQ_DB, value);
    end
    if (expected.size() == 0) doorbell_refusals++;
    if (db_log.size() != expected.size())
      fail($sformatf("doorbell forwarded %0d times, expected %0d", db_log.size(), expected.size()));
    else if (expected.size() > 0 && db_log[0] != expected[0])
      fail($sformatf("doorbell forwarded as %s, expected %s", db_log[0], expected[0]));
    db_log.delete();
  endtask

  int doorbell_refusals = 0;
  int error_counts[8];

  task automatic check_events();
    bit [31:0] value;
    drv.read_reg(A_EVENT_STATUS, value);
    if (value[6:0] != 7'(m_events.size()))
      fail($sformatf("EVENT_STATUS counts %0d, expected %0d", value[6:0], m_events.size()));
    while (m_events.size() > 0) begin
      bit [31:0] expected = m_events.pop_front();
      drv.read_reg(A_EVENT_DATA, value);
      if (value != expected) fail($sformatf("EVENT_DATA is %h, expected %h", value, expected));
    end
    drv.read_expect(A_EVENT_DATA, 32'd0, 32'hFFFF_FFFF);
  endtask

  task automatic release_reset(int init_delay);
    rst <= 1'b1;
    units_init_done <= 1'b0;
    wait_cycles(4);
    reset_models();
    reset_reference();
    rst <= 1'b0;
    fork
      begin
        wait_cycles(init_delay);
        units_init_done <= 1'b1;
      end
    join_none
  endtask

  task automatic wait_init();
    bit [31:0] value;
    do drv.read_reg(16'h0014, value); while (!value[0]);
  endtask

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================

  // Three CQs first, so most creates get past the CQ check. The bucket fill
  // needs every one of them, so it repeats a create that the completion unit
  // refused (cmp_inject) until the CQ exists.
  task automatic create_cqs(bit every = 0);
    for (int cq = 0; cq < 3; cq++) begin
      args_t args = random_args(8'h20);
      args[0] = {2'd0, 6'(cq), 4'd0, 4'd4, 6'd0, 10'(cq)};
      args[1] = 32'h0;
      args[3] = 32'h0001_0001;
      if (!m_cq[cq]) run_command(8'h20, args);
      for (int attempt = 0; attempt < 8 && every && !m_cq[cq]; attempt++)
        run_command(8'h20, args);
    end
  endtask

  task automatic run_commands(int count);
    bit [7:0] opcodes[10] = '{8'h01, 8'h02, 8'h03, 8'h04, 8'h10, 8'h11, 8'h20, 8'h21, 8'h30, 8'h07};
    int weights[10] = '{26, 12, 12, 8, 10, 6, 12, 6, 4, 4};
    create_cqs();
    for (int step = 0; step < count; step++) begin
      int pick = rng.below(100);
      int index = 0;
      while (pick >= weights[index]) begin
        pick -= weights[index];
        index++;
      end
      run_command(opcodes[index], random_args(opcodes[index]), rng.percent(20));
      if (rng.percent(10)) report_error();
      if (rng.percent(20)) touch_records();
      if (rng.percent(25)) doorbell(0, -1);
      if (cycle % 2 == 0 && rng.percent(5)) check_events();
    end
    check_events();
    $display("commands by error code: %p", error_counts);
  endtask

  // Four numbers fill one bucket, a fifth finds it full and a repeated
  // number is in use.
  task automatic fill_bucket();
    create_cqs(1);
    for (int conn = 0; conn < 6; conn++) begin
      if (m_state[conn] != 0) begin
        args_t args = random_args(8'h03, 0);
        args[0][11:0] = 12'(conn);
        run_command(8'h03, args);
      end
    end
    for (int conn = 0; conn < 6; conn++) begin
      args_t args = random_args(8'h01, 0);
      args[0][11:0] = 12'(conn);
      args[1] = (conn == 5) ? 32'(BUCKETS) : 32'(BUCKETS * (conn + 1));
      args[10] = 32'h0001_0002;
      run_command(8'h01, args);
    end
    if (error_counts[4] == 0 || m_state[4] != 0 || m_state[5] != 0 || m_state[3] != 1)
      fail("the bucket fill did not end as planned");
  endtask

  task automatic scenario_commands();
    longint unsigned value;
    release_reset(40);
    wait_init();
    run_commands(300);
    fill_bucket();
    check_events();
    drv.read_counter(16'h21A8, value);
    if (value != longint'(doorbell_refusals))
      fail($sformatf("DOORBELL_ERRORS is %0d, expected %0d", value, doorbell_refusals));
    drv.read_counter(16'h21B0, value);
    if (value != longint'(m_conn_errors))
      fail($sformatf("CONN_ERRORS is %0d, expected %0d", value, m_conn_errors));
    drv.read_counter(16'h2148, value);
    if (value != longint'(m_retry_errors))
      fail($sformatf("RETRY_EXCEEDED is %0d, expected %0d", value, m_retry_errors));
    $display("connection errors %0d, by the retry limit %0d", m_conn_errors, m_retry_errors);
  endtask

  // Registers: reset values, access, clamping, strobes and the sweep
  typedef struct {
    bit [15:0] addr;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_t;

  function automatic bit [31:0] clamp(bit [15:0] addr, bit [31:0] value);
    bit [31:0] result = value;
    case (addr)
      16'h0044: begin
        result = value & 32'h007F007F;
        if (result[6:0] == 0) result[6:0] = 1;
        if (result[6:0] > 64) result[6:0] = 64;
        if (result[22:16] == 0) result[22:16] = 1;
        if (result[22:16] > 64) result[22:16] = 64;
      end
      16'h0048: begin
        result = value & 32'h7F;
        if (result == 0) result = 1;
        if (result > 64) result = 64;
      end
      16'h0058: begin
        result = value & 32'hFFFF;
        if (result < 16) result = 16;
      end
      16'h005C: begin
        result = value & 32'hFFFFF;
        if (result < 8) result = 8;
        if (result > 1001001) result = 1001001;
      end
      default: begin
      end
    endcase
    return result;
  endfunction

  task automatic scenario_registers();
    reg_t regs[$];
    bit [15:0] unused[7] = '{16'h000C, 16'h0074, 16'h0200, 16'h0FFC, 16'h100C, 16'h3000, 16'hFFFC};
    bit [1:0] resp;
    bit [31:0] value;
    cmd_results_t results;
    cmd_args_t args;
    bit [7:0] status;
    regs.push_back('{16'h0000, 32'h5654524E, 32'h0});
    regs.push_back('{16'h0004, 32'h00010000, 32'h0});
    regs.push_back('{16'h0008, 32'h20040040, 32'h0});
    regs.push_back('{16'h0010, 32'h0, 32'h1});
    regs.push_back('{16'h0020, 32'h0, 32'hFFFFFFFF});
    regs.push_back('{16'h0024, 32'h0, 32'h0000FFFF});
    regs.push_back('{16'h0028, 32'h0, 32'hFFFFFFFF});
    regs.push_back('{16'h0030, 32'h0, 32'hFFFFFFFF});
    regs.push_back('{16'h0034, 32'h0, 32'hFFFFFFFF});
    regs.push_back('{16'h0038, 32'h0, 32'hFFFFFFFF});
    regs.push_back('{16'h003C, 32'h0, 32'hFFFFFFFF});
    regs.push_back('{16'h0040, 32'h000012B8, 32'h0000FFFF});
    regs.push_back('{16'h0044, 32'h00080010, 32'h007F007F});
    regs.push_back('{16'h0048, 32'h8, 32'h7F});
    regs.push_back('{16'h004C, 32'hC000, 32'hFFFF});
    regs.push_back('{16'h0050, 32'd50, 32'hFFFF});
    regs.push_back('{16'h0054, 32'h0000F5C3, 32'hFFFFFFFF});
    regs.push_back('{16'h0058, 32'd64, 32'hFFFF});
    regs.push_back('{16'h005C, 32'd64, 32'hFFFFF});
    regs.push_back('{16'h0060, 32'd7, 32'hF});
    regs.push_back('{16'h0064, 32'h0, 32'h8000003F});
    regs.push_back('{16'h0068, 32'h0, 32'h0});
    regs.push_back('{16'h006C, 32'h0, 32'h0});
    regs.push_back('{16'h0070, 32'h0, 32'h0});
    regs.push_back('{16'h01C4, 32'h0, 32'h0});
    for (int word = 0; word < 24; word++) regs.push_back('{A_CMD_ARG0 + 16'(4 * word), 0, '1});
    for (int word = 0; word < 8; word++) regs.push_back('{A_CMD_RES0 + 16'(4 * word), 0, 0});

    // Held in the sweep: an access in the first cycle after reset, register
    // writes work, commands and doorbells answer SLVERR.
    rst <= 1'b1;
    units_init_done <= 1'b0;
    wait_cycles(3);
    reset_models();
    reset_reference();
    @(posedge clk);
    rst <= 1'b0;
    drv.read_expect(16'h0000, 32'h5654524E, 32'hFFFFFFFF);
    drv.read_expect(16'h0014, 32'h0, 32'hFFFFFFFF);
    foreach (regs[index]) drv.read_expect(regs[index].addr, regs[index].reset, 32'hFFFFFFFF);
    drv.write_expect(A_CMD_OPCODE, 32'h04, 2'b10);
    drv.read_expect(A_CMD_STATUS, 32'h00000405, 32'hFFFFFFFF);
    drv.write_expect(A_SQ_DB, 32'h00100001, 2'b10);
    drv.write_expect(A_RQ_DB, 32'h00100001, 2'b10);
    drv.write_expect(A_CQ_DB, 32'h00000001, 2'b10);
    drv.write_reg(16'h0020, 32'h12345678);
    drv.read_expect(16'h0020, 32'h12345678, 32'hFFFFFFFF);
    if (op_log.size() != 0) fail("a unit saw an operation during the sweep");
    units_init_done <= 1'b1;
    wait_init();
    drv.read_expect(16'h0020, 32'h12345678, 32'hFFFFFFFF);

    // Random values, read back through their masks and clamps
    repeat (4) begin
      foreach (regs[index]) begin
        if (regs[index].mask != 0 || regs[index].addr <= 16'h0008) begin
          value = rng.next32();
          if (rng.percent(20)) value = 0;
          drv.write_reg(regs[index].addr, value);
          if (regs[index].mask != 0) begin
            regs[index].reset = clamp(regs[index].addr, value & regs[index].mask);
          end
          drv.read_expect(regs[index].addr, regs[index].reset, 32'hFFFFFFFF);
        end
      end
    end

    // Partial strobes change nothing
    value = rng.next32();
    drv.write(16'h0028, value, 4'b0111, resp);
    if (resp != 2'b10) fail("a partial write answered OKAY");
    drv.read_expect(16'h0028, regs[6].reset, 32'hFFFFFFFF);

    // Unused addresses
    foreach (unused[index]) begin
      drv.write_reg(unused[index], rng.next32());
      drv.read_expect(unused[index], 32'h0, 32'hFFFFFFFF);
    end

    // An unknown opcode is a bad argument, and an argument written while a
    // command is busy is refused. The units hold ready low until busy has
    // been read, because the query needs only one context read and could
    // otherwise end first.
    args = '{default: 0};
    drv.command_expect(8'h55, args, 0, 8'd1, results);
    ready_percent = 0;
    drv.write_reg(A_CMD_ARG0, 32'd1);
    drv.write_reg(A_CMD_OPCODE, 32'h04);
    drv.write_expect(A_CMD_ARG0, 32'd2, 2'b10);
    drv.write_expect(A_CMD_OPCODE, 32'h04, 2'b10);
    drv.read_expect(A_CMD_STATUS, 32'h80000400, 32'hFFFFFF00);
    ready_percent = 2;
    do drv.read_reg(A_CMD_STATUS, value); while (value[31]);
    if (value[7:0] != 8'd3) fail($sformatf("query of a free connection returned %0d", value[7:0]));
    drv.read_expect(A_CMD_ARG0, 32'd1, 32'hFFFFFFFF);

    // Queue doorbells for a connection under create are refused and counted
    // until the create completes.
    ready_percent = 70;
    args = '{default: 0};
    args[0] = 32'h0001_0000;
    args[3] = 32'h1;
    drv.command_expect(8'h20, args, 4, 8'd0, results);
    args = '{default: 0};
    args[0] = 32'h0011_0001;
    args[1] = 32'h0000_0021;
    args[17] = 32'd100;
    args[18] = 32'h0100_0000;
    args[19] = 32'h0080_0000;
    args[20] = 32'd4096;
    ready_percent = 2;
    foreach (args[word]) drv.write_reg(A_CMD_ARG0 + 16'(4 * word), args[word]);
    drv.write_reg(A_CMD_OPCODE, 32'h01);
    db_log.delete();
    drv.write_reg(A_SQ_DB, 32'h0010_0005);
    drv.write_reg(A_RQ_DB, 32'h0020_0006);
    if (db_log.size() != 1 || db_log[0] != "db r1 c2 x0006")
      fail($sformatf("doorbells during a create forwarded as %p", db_log));
    do drv.read_reg(A_CMD_STATUS, value); while (value[31]);
    if (value[7:0] != 8'd0) fail($sformatf("create returned %0d", value[7:0]));
    drv.read_expect(16'h21A8, 32'd1, 32'hFFFFFFFF);
    db_log.delete();
    drv.write_reg(A_SQ_DB, 32'h0010_0005);
    if (db_log.size() != 1 || db_log[0] != "db r0 c1 x0005")
      fail($sformatf("doorbell after the create forwarded as %p", db_log));
    ready_percent = 70;
    op_log.delete();
  endtask

  // Counters and histograms under random increments
  longint m_counts[128];
  longint m_release_max;
  longint m_port_max;
  bit stats_running = 0;

  function automatic int release_bin(int late);
    if (late == 0) return 0;
    if (late <= 3) return 1;
    if (late <= 7) return 2;
    if (late <= 11) return 3;
    if (late <= 16) return 4;
    if (late <= 32) return 5;
    if (late <= 64) return 6;
    return 7;
  endfunction

  function automatic int port_bin(longint late);
    longint limits[7] = '{15, 63, 255, 1023, 4095, 16383, 65535};
    for (int bin = 0; bin < 7; bin++) if (late <= limits[bin]) return bin;
    return 7;
  endfunction

  always @(posedge clk) begin
    if (rst || !stats_running) begin
      drop_valid <= 2'd0;
      stat_inc <= '0;
      tx_valid <= 1'b0;
      rx_valid <= 1'b0;
      release_valid <= 1'b0;
      port_valid <= 1'b0;
      wq_db_ignored <= 1'b0;
      cq_db_ignored <= 1'b0;
    end else begin
      // Both sources often drop in one cycle, at times for the same cause
      drop_valid <= {rng.percent(40), rng.percent(40)};
      drop_cause[4:0] <= 5'(rng.below(21));
      drop_cause[9:5] <= rng.percent(20) ? drop_cause[4:0] : 5'(rng.below(21));
      stat_inc <= {rng.next32(), rng.next32()};
      tx_valid <= rng.percent(50);
      tx_bytes <= rng.next32();
      rx_valid <= rng.percent(50);
      rx_bytes <= rng.next32();
      release_valid <= rng.percent(30);
      release_late <= rng.percent(70) ? 16'(rng.below(80)) : 16'(rng.next32());
      port_valid <= rng.percent(30);
      port_late <= rng.percent(50) ? rng.below(70000) : rng.next32();
      wq_db_ignored <= rng.percent(10);
      cq_db_ignored <= rng.percent(10);
    end
    // Model, from what the block sees this cycle
    if (!rst && stats_running_seen) begin
      if (drop_valid[0]) m_counts[drop_cause[4:0]]++;
      if (drop_valid[1]) m_counts[drop_cause[9:5]]++;
      for (int counter = 0; counter < 23; counter++) begin
        if (counter == 0) m_counts[32+counter] += tx_valid;
        else if (counter == 1) m_counts[32+counter] += tx_valid ? tx_bytes : 0;
        else if (counter == 4) m_counts[32+counter] += rx_valid;
        else if (counter == 5) m_counts[32+counter] += rx_valid ? rx_bytes : 0;
        else if (counter == 21) m_counts[32+counter] += wq_db_ignored + cq_db_ignored;
        else if (counter == 9 || counter == 22) m_counts[32+counter] += 0;
        else m_counts[32+counter] += stat_inc[2*counter+:2];
      end
      if (release_valid) begin
        m_counts[64+release_bin(release_late)]++;
        if (release_late > m_release_max) m_release_max = release_late;
      end
      if (port_valid) begin
        m_counts[72+port_bin(port_late)]++;
        if (port_late > m_port_max) m_port_max = port_late;
      end
    end
    stats_running_seen <= stats_running;
  end

  bit stats_running_seen = 0;

  task automatic check_counters();
    longint unsigned value;
    bit [31:0] word;
    for (int cause = 0; cause < 32; cause++) begin
      drv.read_counter(16'h2000 + 16'(8 * cause), value);
      if (value != (cause < 21 ? m_counts[cause] % (64'd1 << 48) : 0))
        fail($sformatf("drop counter %0d is %0d, expected %0d", cause, value, m_counts[cause]));
    end
    for (int counter = 0; counter < 23; counter++) begin
      drv.read_counter(16'h2100 + 16'(8 * counter), value);
      if (value != m_counts[32+counter] % (64'd1 << 48))
        fail($sformatf(
             "counter %h is %0d, expected %0d",
             16'h2100 + 16'(8 * counter),
             value,
             m_counts[32+counter]
             ));
    end
    for (int bin = 0; bin < 16; bin++) begin
      drv.read_counter(16'h2200 + 16'(8 * bin), value);
      if (value != m_counts[64+bin])
        fail($sformatf("lateness bin %0d is %0d, expected %0d", bin, value, m_counts[64+bin]));
    end
    drv.read_reg(16'h2280, word);
    if (word != m_release_max)
      fail($sformatf("release maximum %0d, expected %0d", word, m_release_max));
    drv.read_reg(16'h2288, word);
    if (word != 32'(m_port_max))
      fail($sformatf("port maximum %0d, expected %0d", word, m_port_max));
  endtask

  task automatic scenario_stats();
    bit [31:0] low;
    bit [31:0] high;
    release_reset(20);
    wait_init();
    foreach (m_counts[index]) m_counts[index] = 0;
    m_release_max = 0;
    m_port_max = 0;
    stats_running = 1;
    wait_cycles(3000);
    stats_running = 0;
    wait_cycles(8);
    check_counters();

    // Clear
    drv.read_expect(16'h2284, 32'h0, 32'hFFFFFFFF);
    drv.read_expect(16'h2300, 32'h0, 32'hFFFFFFFF);
    drv.read_expect(16'h2FF8, 32'h0, 32'hFFFFFFFF);
    drv.write_reg(A_STATS_CONTROL, 32'd1);
    foreach (m_counts[index]) m_counts[index] = 0;
    m_release_max = 0;
    m_port_max = 0;
    check_counters();
    stats_running = 1;
    wait_cycles(500);
    stats_running = 0;
    wait_cycles(8);
    check_counters();
    check_cq_events();
  endtask

  // CQ events fill the FIFO past its depth, and each raises the interrupt
  task automatic check_cq_events();
    bit [31:0] value;
    int requests = 0;
    drv.write_reg(16'h0064, 32'h8000002A);
    fork
      begin
        for (int event_index = 0; event_index < 70; event_index++) begin
          bit [9:0] cq = 10'(rng.below(1024));
          bit [7:0] cause = 8'(rng.below(7));
          cq_event_cq <= cq;
          cq_event_cause <= cause;
          cq_event_valid <= 1'b1;
          do @(posedge clk); while (!cq_event_ready);
          if (event_index < 64) m_events.push_back({1'b1, 3'd2, cause, 8'd0, 2'd0, cq});
          // Two writes of valid in one time step are avoided, because their
          // order after a resumed wait is not the same in every simulator.
          if (event_index == 69 || rng.percent(50)) begin
            cq_event_valid <= 1'b0;
            wait_cycles(1 + rng.below(2));
          end
        end
      end
      begin
        repeat (400) begin
          @(posedge clk);
          if (irq_valid && irq_ready) begin
            requests++;
            if (irq_vector != 6'd42) fail($sformatf("event interrupt on vector %0d", irq_vector));
          end
        end
      end
    join
    if (requests == 0) fail("no event interrupt was requested");
    drv.read_expect(A_EVENT_STATUS, 32'h80000040, 32'hFFFFFFFF);
    drv.read_expect(16'h0014, 32'h5, 32'hFFFFFFFF);
    drv.write_reg(A_EVENT_STATUS, 32'h80000000);
    drv.read_expect(A_EVENT_STATUS, 32'h00000040, 32'hFFFFFFFF);
    check_events();
  endtask

  // Reset in the middle of commands, then the block works again
  task automatic scenario_reset();
    release_reset(30);
    wait_init();
    run_commands(40);
    repeat (3) begin
      ready_percent = 20;
      fork
        begin
          args_t args = random_args(8'h01);
          cmd_args_t driver_args;
          cmd_results_t results;
          bit [7:0] status;
          foreach (args[word]) driver_args[word] = args[word];
          drv.command(8'h01, driver_args, 24, status, results);
        end
        begin
          wait_cycles(60 + rng.below(200));
          rst <= 1'b1;
        end
      join
      wait_cycles(2);
      ready_percent = 70;
      release_reset(rng.below(30));
      drv.read_expect(16'h0040, 32'h000012B8, 32'hFFFFFFFF);
      drv.read_expect(A_CMD_STATUS, 32'h0, 32'hFFFFFFFF);
      wait_init();
      drv.read_expect(A_EVENT_STATUS, 32'h0, 32'hFFFFFFFF);
      run_commands(30);
    end
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================

  initial begin
    error_valid = '0;
    error_conn = '0;
    error_gen = '0;
    error_status = '0;
    cq_event_valid = 1'b0;
    cq_event_cq = '0;
    cq_event_cause = '0;
    irq_ready = 1'b1;
    drop_cause = '0;
    tx_bytes = '0;
    rx_bytes = '0;
    release_late = '0;
    port_late = '0;
    rng = new(plusarg_seed(), 64'h5C5);
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("watchdog=%d", watchdog));
    debug = $test$plusargs("debug");
    reset_models();
    reset_reference();
    case (scenario)
      "registers": scenario_registers();
      "commands": scenario_commands();
      "stats": scenario_stats();
      "reset": scenario_reset();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    wait_cycles(10);
    errors += drv.errors;
    $display("%0d register writes and %0d reads in %0d cycles", drv.writes, drv.reads, cycle);
    if (errors == 0) begin
      $display("PASS %s", scenario);
      $display("TEST PASSED");
    end else begin
      $display("FAIL %s with %0d errors", scenario, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

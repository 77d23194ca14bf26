// Connection command and error report sequencer of the register block.
`include "vtr_defs.vh"

module vtr_csr_conn_seq #(
    parameter CONN_COUNT  = `VTR_CONN_MAX,
    parameter READ_TAGS   = `VTR_TAG_MAX,
    parameter ERROR_PORTS = 4,
    parameter STEP_W      = 6,
    parameter CONN_W      = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    // DISPATCH
    input  wire                   start_command,
    input  wire                   start_report,
    input  wire [            7:0] opcode,
    input  wire                   results_clear,  // opcode accepted by the mailbox
    input  wire [ERROR_PORTS-1:0] report_ports,   // port taken, one-hot
    input  wire [     CONN_W-1:0] report_conn,
    input  wire [ `VTR_GEN_W-1:0] report_gen,
    input  wire [  `VTR_ST_W-1:0] report_status,
    output wire                   done,           // command finished
    output wire [            3:0] error,
    output wire [       8*32-1:0] results,
    output wire [ERROR_PORTS-1:0] m_error_done,
    output wire                   m_event_valid,
    output wire [           31:0] m_event_data,

    // STATE SHARED WITH THE PAYLOADS AND REFERENCE COUNTS
    output wire [    STEP_W-1:0] step,
    output wire [           2:0] phase,
    output wire [`VTR_CFG_W-1:0] cfg,
    output wire [`VTR_GEN_W-1:0] gen,
    output wire                  report,
    output wire [    CONN_W-1:0] report_conn_held,
    output wire [ `VTR_ST_W-1:0] report_status_held,

    // DECODED ARGUMENTS AND CHECKS
    input wire [`VTR_CONN_IDX_W-1:0] conn_index,
    input wire [                3:0] modify_mask,
    input wire [      `VTR_CQ_W-1:0] conn_send_cq,
    input wire [      `VTR_CQ_W-1:0] conn_recv_cq,
    input wire                       index_bad,
    input wire                       create_bad,
    input wire                       modify_bad,
    input wire [  `VTR_CQ_COUNT-1:0] cq_table,

    // CONTEXT STORE
    output wire                  m_ctx_req_valid,
    input  wire                  m_ctx_req_ready,
    input  wire                  s_ctx_rsp_valid,
    output wire                  s_ctx_rsp_ready,
    input  wire [`VTR_CFG_W-1:0] s_ctx_rsp_data,
    input  wire                  s_ctx_rsp_mismatch,

    // HASH TABLE
    output wire       m_hash_cmd_valid,
    input  wire       m_hash_cmd_ready,
    input  wire       s_hash_cmd_done_valid,
    input  wire [1:0] s_hash_cmd_done_status,

    // GAP TRACKER, TIMERS, PACER, CC
    output wire                  m_gap_cmd_valid,
    input  wire                  m_gap_cmd_ready,
    output wire                  m_timer_setup_valid,
    input  wire                  m_timer_setup_ready,
    output wire                  m_pacer_clear_valid,
    input  wire                  m_pacer_clear_ready,
    output wire                  m_pacer_rate_valid,
    input  wire                  m_pacer_rate_ready,
    output wire                  m_cc_rate_valid,
    input  wire                  m_cc_rate_ready,
    output wire                  m_gap_query_valid,
    input  wire                  m_gap_query_ready,
    input  wire                  s_gap_query_valid,
    input  wire [`VTR_PSN_W-1:0] s_gap_query_expected,
    output wire                  m_timer_query_valid,
    input  wire                  m_timer_query_ready,
    input  wire                  s_timer_query_valid,
    input  wire [`VTR_RTO_W-1:0] s_timer_query_rto,
    output wire                  m_wq_query_valid,
    input  wire                  m_wq_query_ready,
    input  wire                  s_wq_query_valid,
    output wire                  s_wq_query_ready,
    input  wire [          15:0] s_wq_query_sq_done,
    input  wire [          15:0] s_wq_query_rq_done,

    // HOST PORT
    input wire [READ_TAGS-1:0] tag_busy,

    // GENERIC UNIT PORTS
    output wire m_wq_cmd_valid,
    input  wire m_wq_cmd_ready,
    input  wire s_wq_cmd_done_valid,
    output wire m_placement_cmd_valid,
    input  wire m_placement_cmd_ready,
    input  wire s_placement_cmd_done_valid,
    output wire m_ack_cmd_valid,
    input  wire m_ack_cmd_ready,
    input  wire s_ack_cmd_done_valid
);

  `include "vtr_csr_steps.vh"

  // ==========================================================================
  // STATE
  // ==========================================================================

  reg [STEP_W-1:0] step_reg;
  reg sent_reg;  // operation of this step accepted, waiting for done
  reg [2:0] phase_reg;  // reference count sub-steps
  reg [3:0] error_reg;
  reg bad_reg;
  reg [31:0] result_reg[0:7];
  reg [`VTR_CFG_W-1:0] cfg_reg;
  reg [`VTR_REQ_W-1:0] req_reg;
  reg [`VTR_GEN_W-1:0] gen_reg;  // generation of the operations
  reg [READ_TAGS-1:0] tag_wait_reg;
  reg event_valid_reg;
  reg [31:0] event_data_reg;

  // Error report being served
  reg report_reg;
  reg [ERROR_PORTS-1:0] report_ports_reg;
  reg [ERROR_PORTS-1:0] report_done_reg;
  reg [CONN_W-1:0] report_conn_reg;
  reg [`VTR_ST_W-1:0] report_status_reg;

  wire [`VTR_CS_W-1:0] cfg_state = cfg_reg[`VTR_CFG_STATE];
  wire [`VTR_GEN_W-1:0] cfg_gen = cfg_reg[`VTR_CFG_GEN];

  // ==========================================================================
  // PORT HANDSHAKES
  // ==========================================================================

  wire step_ctx_req = (step_reg == S_CFG_SNAP) || (step_reg == S_C_CFG) ||
      (step_reg == S_C_REQ_LOCK) || (step_reg == S_C_REQ_WB) || (step_reg == S_C_RSP_LOCK) ||
      (step_reg == S_C_RSP_WB) || (step_reg == S_M_CFG) || (step_reg == S_D_CFG) ||
      (step_reg == S_D_FREE) || (step_reg == S_Q_REQ) || (step_reg == S_Q_RSP) ||
      (step_reg == S_E_SNAP) || (step_reg == S_E_WB);
  wire step_ctx_answer = (step_reg == S_CFG_SNAP) || (step_reg == S_C_REQ_LOCK) ||
      (step_reg == S_C_RSP_LOCK) || (step_reg == S_Q_REQ) || (step_reg == S_Q_RSP) ||
      (step_reg == S_E_SNAP);
  wire step_hash = (step_reg == S_HASH_QUERY) || (step_reg == S_C_HASH) || (step_reg == S_D_HASH);
  wire step_gap = (step_reg == S_C_GAP) || (step_reg == S_D_GAP);
  wire step_timer = (step_reg == S_C_TIMER) || (step_reg == S_M_TIMER) || (step_reg == S_D_TIMER);
  wire step_pclr = (step_reg == S_C_PCLR) || (step_reg == S_D_PCLR);
  wire step_prate = (step_reg == S_C_PRATE) || (step_reg == S_M_PRATE);
  wire step_cc = (step_reg == S_C_CC) || (step_reg == S_M_CC);
  wire step_wq = (step_reg == S_C_WQ) || (step_reg == S_M_WQ) || (step_reg == S_D_WQ);
  wire step_ack = (step_reg == S_C_ACK) || (step_reg == S_M_ACK) || (step_reg == S_D_ACK);

  assign m_ctx_req_valid = step_ctx_req && !sent_reg;
  assign s_ctx_rsp_ready = step_ctx_answer && sent_reg;
  assign m_hash_cmd_valid = step_hash && !sent_reg;
  assign m_gap_cmd_valid = step_gap;
  assign m_timer_setup_valid = step_timer;
  assign m_pacer_clear_valid = step_pclr;
  assign m_pacer_rate_valid = step_prate;
  assign m_cc_rate_valid = step_cc;
  assign m_wq_cmd_valid = step_wq && !sent_reg;
  assign m_placement_cmd_valid = (step_reg == S_C_PLC) && !sent_reg;
  assign m_ack_cmd_valid = step_ack && !sent_reg;
  assign m_gap_query_valid = (step_reg == S_Q_GAP) && !sent_reg;
  assign m_timer_query_valid = (step_reg == S_Q_TIMER) && !sent_reg;
  assign m_wq_query_valid = (step_reg == S_Q_WQ) && !sent_reg;
  assign s_wq_query_ready = (step_reg == S_Q_WQ) && sent_reg;

  wire ctx_fire = m_ctx_req_valid && m_ctx_req_ready;
  wire ctx_answer = s_ctx_rsp_valid && s_ctx_rsp_ready;
  wire hash_fire = m_hash_cmd_valid && m_hash_cmd_ready;
  wire wq_fire = m_wq_cmd_valid && m_wq_cmd_ready;
  wire plc_fire = m_placement_cmd_valid && m_placement_cmd_ready;
  wire ack_fire = m_ack_cmd_valid && m_ack_cmd_ready;
  wire gap_query_fire = m_gap_query_valid && m_gap_query_ready;
  wire timer_query_fire = m_timer_query_valid && m_timer_query_ready;
  wire wq_query_fire = m_wq_query_valid && m_wq_query_ready;
  wire wq_query_answer = s_wq_query_valid && s_wq_query_ready;

  // A step with a done port ends on done; a done in the cycle of the
  // handshake is taken too.
  wire hash_done = (sent_reg || hash_fire) && s_hash_cmd_done_valid;
  wire wq_done = (sent_reg || wq_fire) && s_wq_cmd_done_valid;
  wire plc_done = (sent_reg || plc_fire) && s_placement_cmd_done_valid;
  wire ack_done = (sent_reg || ack_fire) && s_ack_cmd_done_valid;

  // ==========================================================================
  // STEP SEQUENCE
  // ==========================================================================

  wire cfg_free = (cfg_state == `VTR_CS_FREE);
  wire cqs_missing = !cq_table[conn_send_cq] || !cq_table[conn_recv_cq];
  wire error_to_ready = modify_mask[3] && (cfg_state == `VTR_CS_READY);
  wire report_drop = s_ctx_rsp_mismatch || (s_ctx_rsp_data[`VTR_CFG_STATE] != `VTR_CS_READY);

  // Steps after the rate steps of a modify
  function [STEP_W-1:0] modify_after_rates;
    input [1:0] mask;  // mode and RTO bits
    input to_error;
    begin
      if (mask[0] || mask[1] || to_error) begin
        modify_after_rates = S_M_CFG;
      end else begin
        modify_after_rates = S_FINISH;
      end
    end
  endfunction

  function [STEP_W-1:0] modify_after_cfg;
    input rto;
    input to_error;
    begin
      if (rto) begin
        modify_after_cfg = S_M_TIMER;
      end else if (to_error) begin
        modify_after_cfg = S_M_WQ;
      end else begin
        modify_after_cfg = S_FINISH;
      end
    end
  endfunction

  integer result_index;

  always @(posedge clk) begin
    if (rst) begin
      step_reg         <= S_IDLE;
      sent_reg         <= 1'b0;
      phase_reg        <= 3'd0;
      error_reg        <= ERR_OK;
      bad_reg          <= 1'b0;
      report_reg       <= 1'b0;
      report_ports_reg <= {ERROR_PORTS{1'b0}};
      report_done_reg  <= {ERROR_PORTS{1'b0}};
      event_valid_reg  <= 1'b0;
      for (result_index = 0; result_index < 8; result_index = result_index + 1) begin
        result_reg[result_index] <= 32'd0;
      end
    end else begin
      event_valid_reg <= 1'b0;
      report_done_reg <= {ERROR_PORTS{1'b0}};

      if (results_clear) begin
        for (result_index = 0; result_index < 8; result_index = result_index + 1) begin
          result_reg[result_index] <= 32'd0;
        end
      end

      // Operations with a done port
      if (ctx_fire || hash_fire || wq_fire || plc_fire || ack_fire || gap_query_fire ||
          timer_query_fire || wq_query_fire) begin
        sent_reg <= 1'b1;
      end

      case (step_reg)
        S_IDLE: begin
          if (start_report) begin
            report_reg        <= 1'b1;
            report_ports_reg  <= report_ports;
            report_conn_reg   <= report_conn;
            gen_reg           <= report_gen;
            report_status_reg <= report_status;
            step_reg          <= S_E_SNAP;
          end else if (start_command) begin
            report_reg <= 1'b0;
            error_reg  <= ERR_OK;
            step_reg   <= S_CHECK;
          end
        end

        // Checks
        S_CHECK: begin
          case (opcode)
            OP_CONN_CREATE: bad_reg <= create_bad;
            OP_CONN_MODIFY: bad_reg <= modify_bad;
            default:        bad_reg <= index_bad;
          endcase
          step_reg <= S_DECIDE;
        end
        S_DECIDE: begin
          if (index_bad || (bad_reg && (opcode == OP_CONN_CREATE))) begin
            error_reg <= ERR_BAD_ARGUMENT;
            step_reg  <= S_FINISH;
          end else begin
            step_reg <= S_CFG_SNAP;
          end
        end

        // Configuration snapshot
        S_CFG_SNAP: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            cfg_reg  <= s_ctx_rsp_data;
            step_reg <= S_CFG_WAIT;
          end
        end
        S_CFG_WAIT: begin
          gen_reg <= cfg_gen;
          case (opcode)
            OP_CONN_CREATE: begin
              gen_reg <= cfg_gen + 1'b1;
              if (!cfg_free) begin
                error_reg <= ERR_IN_USE;
                step_reg  <= S_FINISH;
              end else begin
                step_reg <= S_HASH_QUERY;
              end
            end
            OP_CONN_MODIFY: begin
              if (bad_reg) begin
                error_reg <= ERR_BAD_ARGUMENT;
                step_reg  <= S_FINISH;
              end else if (cfg_free) begin
                error_reg <= ERR_NOT_FOUND;
                step_reg  <= S_FINISH;
              end else if (modify_mask[0]) begin
                step_reg <= S_M_PRATE;
              end else begin
                step_reg <= modify_after_rates(modify_mask[2:1], error_to_ready);
              end
            end
            OP_CONN_DESTROY: begin
              if (cfg_free) begin
                error_reg <= ERR_NOT_FOUND;
                step_reg  <= S_FINISH;
              end else begin
                step_reg <= S_D_HASH;
              end
            end
            default: begin
              if (cfg_free) begin
                error_reg <= ERR_NOT_FOUND;
                step_reg  <= S_FINISH;
              end else begin
                result_reg[0] <= {8'd0, cfg_reg[CAUSE_LO+:8], cfg_gen, 6'd0, cfg_state};
                step_reg      <= S_Q_REQ;
              end
            end
          endcase
        end
        S_HASH_QUERY: begin
          if (hash_done) begin
            sent_reg <= 1'b0;
            if (s_hash_cmd_done_status[0]) begin
              error_reg <= ERR_IN_USE;
              step_reg  <= S_FINISH;
            end else if (cqs_missing) begin
              error_reg <= ERR_NOT_FOUND;
              step_reg  <= S_FINISH;
            end else if (s_hash_cmd_done_status[1]) begin
              error_reg <= ERR_HASH_FULL;
              step_reg  <= S_FINISH;
            end else begin
              step_reg <= S_C_CFG;
            end
          end
        end

        // Create
        S_C_CFG: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_REQ_LOCK;
          end
        end
        S_C_REQ_LOCK: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            step_reg <= s_ctx_rsp_mismatch ? S_C_RSP_LOCK : S_C_REQ_WB;
          end
        end
        S_C_REQ_WB: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_RSP_LOCK;
          end
        end
        S_C_RSP_LOCK: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            step_reg <= s_ctx_rsp_mismatch ? S_C_GAP : S_C_RSP_WB;
          end
        end
        S_C_RSP_WB: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_GAP;
          end
        end
        S_C_GAP: begin
          if (m_gap_cmd_ready) step_reg <= S_C_TIMER;
        end
        S_C_TIMER: begin
          if (m_timer_setup_ready) step_reg <= S_C_PCLR;
        end
        S_C_PCLR: begin
          if (m_pacer_clear_ready) step_reg <= S_C_PRATE;
        end
        S_C_PRATE: begin
          if (m_pacer_rate_ready) step_reg <= S_C_CC;
        end
        S_C_CC: begin
          if (m_cc_rate_ready) step_reg <= S_C_WQ;
        end
        S_C_WQ: begin
          if (wq_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_PLC;
          end
        end
        S_C_PLC: begin
          if (plc_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_ACK;
          end
        end
        S_C_ACK: begin
          if (ack_done) begin
            sent_reg  <= 1'b0;
            phase_reg <= 3'd0;
            step_reg  <= S_C_REF;
          end
        end
        S_C_REF: begin
          phase_reg <= phase_reg + 1'b1;
          if (phase_reg == 3'd3) begin
            step_reg <= S_C_HASH;
          end
        end
        S_C_HASH: begin
          if (hash_done) begin
            sent_reg      <= 1'b0;
            result_reg[0] <= {24'd0, gen_reg};
            step_reg      <= S_FINISH;
          end
        end

        // Modify
        S_M_PRATE: begin
          if (m_pacer_rate_ready) step_reg <= S_M_CC;
        end
        S_M_CC: begin
          if (m_cc_rate_ready) step_reg <= modify_after_rates(modify_mask[2:1], error_to_ready);
        end
        S_M_CFG: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= modify_after_cfg(modify_mask[2], error_to_ready);
          end
        end
        S_M_TIMER: begin
          if (m_timer_setup_ready) step_reg <= error_to_ready ? S_M_WQ : S_FINISH;
        end
        S_M_WQ: begin
          if (wq_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_M_ACK;
          end
        end
        S_M_ACK: begin
          if (ack_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_M_EVENT;
          end
        end
        S_M_EVENT: begin
          event_valid_reg <= 1'b1;
          event_data_reg <= {1'b0, 3'd1, `VTR_ST_FLUSHED, 8'd0, conn_index};
          step_reg <= S_FINISH;
        end

        // Destroy
        S_D_HASH: begin
          if (hash_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_D_CFG;
          end
        end
        S_D_CFG: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_D_PCLR;
          end
        end
        S_D_PCLR: begin
          if (m_pacer_clear_ready) step_reg <= S_D_TIMER;
        end
        S_D_TIMER: begin
          if (m_timer_setup_ready) step_reg <= S_D_ACK;
        end

        // The read tags are taken once the pacer, timer and ACKs are stopped,
        // so the set covers every read the connection can still have.
        S_D_ACK: begin
          if (ack_done) begin
            sent_reg     <= 1'b0;
            tag_wait_reg <= tag_busy;
            step_reg     <= S_D_WAIT;
          end
        end
        S_D_WAIT: begin
          tag_wait_reg <= tag_wait_reg & tag_busy;
          if ((tag_wait_reg & tag_busy) == {READ_TAGS{1'b0}}) begin
            step_reg <= S_D_WQ;
          end
        end
        S_D_WQ: begin
          if (wq_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_D_GAP;
          end
        end
        S_D_GAP: begin
          if (m_gap_cmd_ready) begin
            phase_reg <= 3'd0;
            step_reg  <= S_D_REF;
          end
        end
        S_D_REF: begin
          phase_reg <= phase_reg + 1'b1;
          if (phase_reg == 3'd3) begin
            step_reg <= S_D_FREE;
          end
        end
        S_D_FREE: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_FINISH;
          end
        end

        // Query
        S_Q_REQ: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            req_reg  <= s_ctx_rsp_data[`VTR_REQ_W-1:0];
            step_reg <= S_Q_RSP;
          end
        end
        S_Q_RSP: begin
          if (ctx_answer) begin
            sent_reg      <= 1'b0;
            result_reg[1] <= {8'd0, req_reg[`VTR_REQ_NEXT_PSN]};
            result_reg[2] <= {8'd0, req_reg[`VTR_REQ_UNA_PSN]};
            result_reg[4] <= {8'd0, s_ctx_rsp_data[`VTR_RSP_PLACED_PSN]};
            result_reg[5] <= {28'd0, req_reg[`VTR_REQ_RETRY]};
            step_reg      <= S_Q_GAP;
          end
        end

        // The gap tracker and the timers answer with one pulse each
        S_Q_GAP: begin
          if (sent_reg && s_gap_query_valid) begin
            sent_reg      <= 1'b0;
            result_reg[3] <= {8'd0, s_gap_query_expected};
            step_reg      <= S_Q_TIMER;
          end
        end
        S_Q_TIMER: begin
          if (sent_reg && s_timer_query_valid) begin
            sent_reg      <= 1'b0;
            result_reg[6] <= {12'd0, s_timer_query_rto};
            step_reg      <= S_Q_WQ;
          end
        end

        // Consumer indices are the work-queue fetch's done indices, which
        // count flushed descriptors and no read responses.
        S_Q_WQ: begin
          if (wq_query_answer) begin
            sent_reg      <= 1'b0;
            result_reg[7] <= {s_wq_query_rq_done, s_wq_query_sq_done};
            step_reg      <= S_FINISH;
          end
        end

        // Error reports
        S_E_SNAP: begin
          if (ctx_answer) begin
            sent_reg   <= 1'b0;
            cfg_reg    <= s_ctx_rsp_data;
            report_reg <= !report_drop;
            if (report_drop) begin
              report_done_reg <= report_ports_reg;
              step_reg        <= S_IDLE;
            end else begin
              step_reg <= S_E_WB;
            end
          end
        end
        S_E_WB: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_E_EVENT;
          end
        end
        S_E_EVENT: begin
          event_valid_reg <= 1'b1;
          event_data_reg <= {
            1'b0, 3'd1, report_status_reg, 8'd0, {(12 - CONN_W) {1'b0}}, report_conn_reg
          };
          report_reg <= 1'b0;
          report_done_reg <= report_ports_reg;
          step_reg <= S_IDLE;
        end

        default: begin
          step_reg <= S_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================

  assign done = (step_reg == S_FINISH);
  assign error = error_reg;
  assign step = step_reg;
  assign phase = phase_reg;
  assign cfg = cfg_reg;
  assign gen = gen_reg;
  assign report = report_reg;
  assign report_conn_held = report_conn_reg;
  assign report_status_held = report_status_reg;
  assign m_event_valid = event_valid_reg;
  assign m_event_data = event_data_reg;
  assign m_error_done = report_done_reg;

  genvar result_word;
  generate
    for (result_word = 0; result_word < 8; result_word = result_word + 1) begin : g_result
      assign results[32*result_word+:32] = result_reg[result_word];
    end
  endgenerate

endmodule

// Region, CQ and vector command sequencer of the register block.
`include "vtr_defs.vh"

module vtr_csr_table_seq #(
    parameter REF_W = 14
) (
    input wire clk,
    input wire rst,

    // DISPATCH
    input  wire       start,
    input  wire [7:0] opcode,
    output wire       idle,
    output wire       done,    // command finished
    output wire [3:0] error,

    // DECODED ARGUMENTS AND CHECKS
    input wire [`VTR_REGION_W-1:0] region_index,
    input wire [    `VTR_CQ_W-1:0] cq_index,
    input wire                     region_shape_bad,
    input wire [             32:0] region_low_sum,
    input wire [             31:0] region_base_high,
    input wire [             31:0] region_length_high,
    input wire                     cq_bad,
    input wire                     vector_bad,

    // CQ TABLE AND REFERENCE COUNTS
    output wire [`VTR_CQ_COUNT-1:0] cq_table,
    output wire                     probe,     // CQ reference count read
    input  wire [        REF_W-1:0] ref_count,

    // PLACEMENT AND COMPLETION UNIT
    output wire       m_placement_cmd_valid,
    input  wire       m_placement_cmd_ready,
    input  wire       s_placement_cmd_done_valid,
    input  wire [3:0] s_placement_cmd_done_status,
    output wire       m_completion_cmd_valid,
    input  wire       m_completion_cmd_ready,
    input  wire       s_completion_cmd_done_valid,
    input  wire [7:0] s_completion_cmd_done_status
);

  localparam STEP_W = 6;
  `include "vtr_csr_steps.vh"

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] TABLE_IDLE = 3'd0;
  localparam [STATE_W-1:0] TABLE_CHECK = 3'd1;
  localparam [STATE_W-1:0] TABLE_DECIDE = 3'd2;
  localparam [STATE_W-1:0] TABLE_REF_CHECK = 3'd3;
  localparam [STATE_W-1:0] TABLE_PLACEMENT = 3'd4;
  localparam [STATE_W-1:0] TABLE_COMPLETION = 3'd5;
  localparam [STATE_W-1:0] TABLE_FINISH = 3'd6;

  // ==========================================================================
  // STATE
  // ==========================================================================

  reg [          STATE_W-1:0] state_reg;
  reg                         sent_reg;  // operation accepted, waiting for done
  reg [                  3:0] error_reg;
  reg                         bad_reg;
  reg                         region_carry_reg;
  reg                         region_low_zero_reg;
  reg                         region_shape_bad_reg;
  reg [`VTR_REGION_COUNT-1:0] region_table_reg;
  reg [    `VTR_CQ_COUNT-1:0] cq_table_reg;

  // ==========================================================================
  // PORT HANDSHAKES
  // ==========================================================================

  assign m_placement_cmd_valid  = (state_reg == TABLE_PLACEMENT) && !sent_reg;
  assign m_completion_cmd_valid = (state_reg == TABLE_COMPLETION) && !sent_reg;

  wire plc_fire = m_placement_cmd_valid && m_placement_cmd_ready;
  wire cmp_fire = m_completion_cmd_valid && m_completion_cmd_ready;
  wire plc_done = (sent_reg || plc_fire) && s_placement_cmd_done_valid;
  wire cmp_done = (sent_reg || cmp_fire) && s_completion_cmd_done_valid;

  // ==========================================================================
  // CHECKS
  // ==========================================================================

  // The region end is summed in two halves, the low carry registered at the check
  wire [32:0] region_high_sum = {1'b0, region_base_high} + {1'b0, region_length_high} +
      {32'd0, region_carry_reg};
  wire region_end_bad = region_high_sum[32] &&
      ((region_high_sum[31:0] != 32'd0) || !region_low_zero_reg);

  // The reference count is read in the decide cycle and answered in the next
  assign probe = (state_reg == TABLE_DECIDE) && (opcode == OP_CQ_DESTROY);

  // ==========================================================================
  // STEP SEQUENCE
  // ==========================================================================

  always @(posedge clk) begin
    if (rst) begin
      state_reg            <= TABLE_IDLE;
      sent_reg             <= 1'b0;
      error_reg            <= ERR_OK;
      bad_reg              <= 1'b0;
      region_carry_reg     <= 1'b0;
      region_low_zero_reg  <= 1'b0;
      region_shape_bad_reg <= 1'b0;
      region_table_reg     <= {`VTR_REGION_COUNT{1'b0}};
      cq_table_reg         <= {`VTR_CQ_COUNT{1'b0}};
    end else begin
      if (plc_fire || cmp_fire) begin
        sent_reg <= 1'b1;
      end

      case (state_reg)
        TABLE_IDLE: begin
          if (start) begin
            error_reg <= ERR_OK;
            state_reg <= TABLE_CHECK;
          end
        end

        TABLE_CHECK: begin
          region_carry_reg     <= region_low_sum[32];
          region_low_zero_reg  <= (region_low_sum[31:0] == 32'd0);
          region_shape_bad_reg <= region_shape_bad;
          case (opcode)
            OP_CQ_CREATE:  bad_reg <= cq_bad;
            OP_VECTOR_SET: bad_reg <= vector_bad;
            default:       bad_reg <= 1'b0;
          endcase
          state_reg <= TABLE_DECIDE;
        end

        TABLE_DECIDE: begin
          case (opcode)
            OP_REGION_REGISTER: begin
              if (region_shape_bad_reg || region_end_bad) begin
                error_reg <= ERR_BAD_ARGUMENT;
                state_reg <= TABLE_FINISH;
              end else if (region_table_reg[region_index]) begin
                error_reg <= ERR_REGION_BUSY;
                state_reg <= TABLE_FINISH;
              end else begin
                state_reg <= TABLE_PLACEMENT;
              end
            end
            OP_REGION_DEREGISTER: begin
              if (!region_table_reg[region_index]) begin
                error_reg <= ERR_NOT_FOUND;
                state_reg <= TABLE_FINISH;
              end else begin
                state_reg <= TABLE_PLACEMENT;
              end
            end
            OP_CQ_CREATE: begin
              if (bad_reg) begin
                error_reg <= ERR_BAD_ARGUMENT;
                state_reg <= TABLE_FINISH;
              end else if (cq_table_reg[cq_index]) begin
                error_reg <= ERR_IN_USE;
                state_reg <= TABLE_FINISH;
              end else begin
                state_reg <= TABLE_COMPLETION;
              end
            end
            OP_CQ_DESTROY: begin
              if (!cq_table_reg[cq_index]) begin
                error_reg <= ERR_NOT_FOUND;
                state_reg <= TABLE_FINISH;
              end else begin
                state_reg <= TABLE_REF_CHECK;
              end
            end
            OP_VECTOR_SET: begin
              if (bad_reg) begin
                error_reg <= ERR_BAD_ARGUMENT;
                state_reg <= TABLE_FINISH;
              end else begin
                state_reg <= TABLE_COMPLETION;
              end
            end
            default: begin
              error_reg <= ERR_BAD_ARGUMENT;
              state_reg <= TABLE_FINISH;
            end
          endcase
        end

        TABLE_REF_CHECK: begin
          if (ref_count != {REF_W{1'b0}}) begin
            error_reg <= ERR_IN_USE;
            state_reg <= TABLE_FINISH;
          end else begin
            state_reg <= TABLE_COMPLETION;
          end
        end

        // A refusal by the unit leaves the tables unchanged
        TABLE_PLACEMENT: begin
          if (plc_done) begin
            sent_reg <= 1'b0;
            if (s_placement_cmd_done_status != ERR_OK) begin
              error_reg <= s_placement_cmd_done_status;
            end else begin
              region_table_reg[region_index] <= (opcode == OP_REGION_REGISTER);
            end
            state_reg <= TABLE_FINISH;
          end
        end
        TABLE_COMPLETION: begin
          if (cmp_done) begin
            sent_reg <= 1'b0;
            if (s_completion_cmd_done_status != {4'd0, ERR_OK}) begin
              error_reg <= s_completion_cmd_done_status[3:0];
            end else if (opcode == OP_CQ_CREATE) begin
              cq_table_reg[cq_index] <= 1'b1;
            end else if (opcode == OP_CQ_DESTROY) begin
              cq_table_reg[cq_index] <= 1'b0;
            end
            state_reg <= TABLE_FINISH;
          end
        end

        default: begin
          state_reg <= TABLE_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================

  assign idle = (state_reg == TABLE_IDLE);
  assign done = (state_reg == TABLE_FINISH);
  assign error = error_reg;
  assign cq_table = cq_table_reg;

endmodule

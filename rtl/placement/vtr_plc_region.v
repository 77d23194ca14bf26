// Region and connection tables of placement, with region commands and the deregister drain.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_region #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter CONN_W     = $clog2(CONN_COUNT),  // derived
    parameter FENCE_W    = 7
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // COMMANDS
    input  wire                      s_cmd_valid,
    output wire                      s_cmd_ready,
    input  wire [`VTR_PLC_CMD_W-1:0] s_cmd_op,
    input  wire [        CONN_W-1:0] s_cmd_conn,
    input  wire [ `VTR_REGION_W-1:0] s_cmd_region,
    input  wire [    `VTR_ACC_W-1:0] s_cmd_rights,
    input  wire [   `VTR_PAGE_W-1:0] s_cmd_page,
    input  wire [    `VTR_KEY_W-1:0] s_cmd_key,
    input  wire [     `VTR_PD_W-1:0] s_cmd_pd,
    input  wire [   `VTR_ADDR_W-1:0] s_cmd_base,
    input  wire [   `VTR_ADDR_W-1:0] s_cmd_length,
    input  wire [   `VTR_ADDR_W-1:0] s_cmd_table,
    input  wire [    `VTR_MTU_W-1:0] s_cmd_mtu,
    output wire                      m_cmd_done_valid,
    output wire [ `VTR_PLC_ST_W-1:0] m_cmd_status,

    // REGION READ PORTS (admission, transmit check, hints)
    input  wire                      admit_region_re,
    input  wire [ `VTR_REGION_W-1:0] admit_region_addr,
    output wire [`VTR_PLC_REG_W-1:0] admit_region_data,
    input  wire                      tx_region_re,
    input  wire [ `VTR_REGION_W-1:0] tx_region_addr,
    output wire [`VTR_PLC_REG_W-1:0] tx_region_data,
    input  wire                      hint_region_re,
    input  wire [ `VTR_REGION_W-1:0] hint_region_addr,
    output wire [`VTR_PLC_REG_W-1:0] hint_region_data,

    // CONNECTION READ PORTS (admission, transmit check)
    input  wire                       admit_conn_re,
    input  wire [         CONN_W-1:0] admit_conn_addr,
    output wire [`VTR_PLC_CONN_W-1:0] admit_conn_data,
    input  wire                       tx_conn_re,
    input  wire [         CONN_W-1:0] tx_conn_addr,
    output wire [`VTR_PLC_CONN_W-1:0] tx_conn_data,

    // DEREGISTER
    output wire                     dereg_active,
    output wire [`VTR_REGION_W-1:0] dereg_region,
    output wire                     tlb_flush,
    input  wire                     walk_busy,     // a walk of dereg_region is outstanding
    input  wire                     admit_busy,    // a packet checked against it waits
    input  wire [      FENCE_W-1:0] fence_count,
    input  wire                     fence_pop
);

  // SIZES
  localparam REGIONS = `VTR_REGION_COUNT;
  localparam SWEEP_COUNT = (CONN_COUNT > REGIONS) ? CONN_COUNT : REGIONS;
  localparam SWEEP_W = $clog2(SWEEP_COUNT);
  localparam [SWEEP_W-1:0] SWEEP_LAST = SWEEP_COUNT[SWEEP_W-1:0] - 1'b1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WRITE = 3'd1;
  localparam [2:0] ST_BLOCK = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam [2:0] ST_END_LOW = 3'd5;
  localparam [2:0] ST_END_HIGH = 3'd6;

  localparam HALF_W = `VTR_ADDR_W / 2;
  localparam TABLE_W = `VTR_ADDR_W - 6;

  // INITIALIZATION
  reg               init_done_reg;
  reg [SWEEP_W-1:0] sweep_index_reg;

  assign init_done = init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg   <= 1'b0;
      sweep_index_reg <= {SWEEP_W{1'b0}};
    end else if (!init_done_reg) begin
      sweep_index_reg <= sweep_index_reg + 1'b1;
      if (sweep_index_reg == SWEEP_LAST) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // COMMAND SEQUENCER
  reg  [                2:0] state_reg;
  reg  [ `VTR_PLC_CMD_W-1:0] op_reg;
  reg  [         CONN_W-1:0] conn_reg;
  reg  [  `VTR_REGION_W-1:0] region_reg;
  reg  [ `VTR_PLC_REG_W-1:0] entry_reg;
  reg  [`VTR_PLC_CONN_W-1:0] conn_entry_reg;
  reg  [        REGIONS-1:0] valid_reg;  // registered regions, for command checks only
  reg  [  `VTR_PLC_ST_W-1:0] status_reg;
  reg                        done_reg;
  reg                        dereg_active_reg;
  reg                        flush_reg;
  reg  [        FENCE_W-1:0] left_reg;
  reg  [    `VTR_ADDR_W-1:0] base_reg;
  reg  [    `VTR_ADDR_W-1:0] length_reg;
  reg  [         HALF_W-1:0] end_low_reg;
  reg                        end_carry_reg;
  wire                       cmd_fire;

  wire dereg_start;

  assign s_cmd_ready = init_done_reg && (state_reg == ST_IDLE);
  assign cmd_fire = s_cmd_valid && s_cmd_ready;

  // The block takes effect in the cycle of the deregister handshake, not
  // three cycles later at the table write, because a packet that read the
  // region before the write could otherwise commit after the command.
  assign dereg_start = cmd_fire && (s_cmd_op == `VTR_PLC_CMD_DEREGISTER) &&
      valid_reg[s_cmd_region];

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      done_reg         <= 1'b0;
      dereg_active_reg <= 1'b0;
      flush_reg        <= 1'b0;
      valid_reg        <= {REGIONS{1'b0}};
    end else begin
      done_reg  <= 1'b0;
      flush_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (cmd_fire) begin
            state_reg <= ST_END_LOW;
          end
          if (dereg_start) begin
            dereg_active_reg <= 1'b1;
          end
        end
        ST_END_LOW: begin
          state_reg <= ST_END_HIGH;
        end
        ST_END_HIGH: begin
          state_reg <= ST_WRITE;
        end
        ST_WRITE: begin
          state_reg <= ST_DONE;
          if (op_reg == `VTR_PLC_CMD_REGISTER) begin
            if (!valid_reg[region_reg]) begin
              valid_reg[region_reg] <= 1'b1;
            end
          end else if (op_reg == `VTR_PLC_CMD_DEREGISTER) begin
            if (valid_reg[region_reg]) begin
              valid_reg[region_reg] <= 1'b0;
              dereg_active_reg      <= 1'b1;
              flush_reg             <= 1'b1;
              state_reg             <= ST_BLOCK;
            end
          end
        end
        ST_BLOCK: begin
          state_reg <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (!walk_busy && !admit_busy && (left_reg == {FENCE_W{1'b0}})) begin
            dereg_active_reg <= 1'b0;
            state_reg        <= ST_DONE;
          end
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Packets committed before the block are all in the fence when the block
  // is seen, so the drain waits for exactly that many fence pops.
  always @(posedge clk) begin
    if (state_reg == ST_BLOCK) begin
      left_reg <= fence_count - {{(FENCE_W - 1) {1'b0}}, fence_pop};
    end else if (fence_pop && (left_reg != {FENCE_W{1'b0}})) begin
      left_reg <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cmd_fire) begin
      op_reg <= s_cmd_op;
      conn_reg <= s_cmd_conn;
      region_reg <= s_cmd_region;
      entry_reg <= {
        1'b1,
        s_cmd_rights,
        s_cmd_page,
        s_cmd_key,
        s_cmd_pd,
        s_cmd_base,
        {(`VTR_ADDR_W + 1) {1'b0}},
        s_cmd_table[63:6]
      };
      conn_entry_reg <= {s_cmd_pd, s_cmd_mtu};
      base_reg <= s_cmd_base;
      length_reg <= s_cmd_length;
    end

    // The region end is summed in two halves over two cycles, because a
    // 65-bit carry chain from the command arguments missed the clock.
    if (state_reg == ST_END_LOW) begin
      {end_carry_reg, end_low_reg} <= {1'b0, base_reg[HALF_W-1:0]} + {1'b0, length_reg[HALF_W-1:0]};
    end
    if (state_reg == ST_END_HIGH) begin
      entry_reg[TABLE_W+:`VTR_ADDR_W+1] <= {
        {1'b0, base_reg[`VTR_ADDR_W-1:HALF_W]} + {1'b0, length_reg[`VTR_ADDR_W-1:HALF_W]} +
            {{HALF_W{1'b0}}, end_carry_reg},
        end_low_reg
      };
    end
    if (state_reg == ST_WRITE) begin
      status_reg <= `VTR_PLC_ST_OK;
      if ((op_reg == `VTR_PLC_CMD_REGISTER) && valid_reg[region_reg]) begin
        status_reg <= `VTR_PLC_ST_REGION_BUSY;
      end
      if ((op_reg == `VTR_PLC_CMD_DEREGISTER) && !valid_reg[region_reg]) begin
        status_reg <= `VTR_PLC_ST_NOT_FOUND;
      end
    end
  end

  assign m_cmd_done_valid = done_reg;
  assign m_cmd_status     = status_reg;
  assign dereg_active     = dereg_active_reg || dereg_start;
  assign dereg_region     = dereg_start ? s_cmd_region : region_reg;
  assign tlb_flush        = flush_reg;

  // TABLE WRITES
  wire                       region_we;
  wire [  `VTR_REGION_W-1:0] region_waddr;
  wire [ `VTR_PLC_REG_W-1:0] region_wdata;
  wire                       conn_we;
  wire [         CONN_W-1:0] conn_waddr;
  wire [`VTR_PLC_CONN_W-1:0] conn_wdata;
  wire                       write_region_cmd;

  assign write_region_cmd = (state_reg == ST_WRITE) &&
      (((op_reg == `VTR_PLC_CMD_REGISTER) && !valid_reg[region_reg]) ||
       ((op_reg == `VTR_PLC_CMD_DEREGISTER) && valid_reg[region_reg]));
  assign region_we = !init_done_reg ? ({1'b0, sweep_index_reg} < REGIONS[SWEEP_W:0]) : write_region_cmd;
  assign region_waddr = !init_done_reg ? sweep_index_reg[`VTR_REGION_W-1:0] : region_reg;
  assign region_wdata = (!init_done_reg || (op_reg == `VTR_PLC_CMD_DEREGISTER)) ?
      {`VTR_PLC_REG_W{1'b0}} : entry_reg;
  assign conn_we = !init_done_reg ? ({1'b0, sweep_index_reg} < CONN_COUNT[SWEEP_W:0]) :
      ((state_reg == ST_WRITE) && (op_reg == `VTR_PLC_CMD_CONN));
  assign conn_waddr = !init_done_reg ? sweep_index_reg[CONN_W-1:0] : conn_reg;
  assign conn_wdata = !init_done_reg ? {`VTR_PLC_CONN_W{1'b0}} : conn_entry_reg;

  // REGION COPIES
  // Each reader runs at its own rate, so the table is held once per reader
  // and every write goes to all copies.
  vtr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(`VTR_PLC_REG_W)
  ) admit_region_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (region_we),
      .waddr(region_waddr),
      .wdata(region_wdata),
      .re   (admit_region_re),
      .raddr(admit_region_addr),
      .rdata(admit_region_data)
  );

  vtr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(`VTR_PLC_REG_W)
  ) tx_region_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (region_we),
      .waddr(region_waddr),
      .wdata(region_wdata),
      .re   (tx_region_re),
      .raddr(tx_region_addr),
      .rdata(tx_region_data)
  );

  vtr_ram_1r1w #(
      .DEPTH(REGIONS),
      .WIDTH(`VTR_PLC_REG_W)
  ) hint_region_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (region_we),
      .waddr(region_waddr),
      .wdata(region_wdata),
      .re   (hint_region_re),
      .raddr(hint_region_addr),
      .rdata(hint_region_data)
  );

  // CONNECTION COPIES
  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(`VTR_PLC_CONN_W)
  ) admit_conn_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (conn_we),
      .waddr(conn_waddr),
      .wdata(conn_wdata),
      .re   (admit_conn_re),
      .raddr(admit_conn_addr),
      .rdata(admit_conn_data)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(`VTR_PLC_CONN_W)
  ) tx_conn_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (conn_we),
      .waddr(conn_waddr),
      .wdata(conn_wdata),
      .re   (tx_conn_re),
      .raddr(tx_conn_addr),
      .rdata(tx_conn_data)
  );

endmodule

// Connection hash table: 4-way buckets mapping connection numbers to local indices.
`include "vtr_defs.vh"

module vtr_rx_hash #(
    parameter CONN_COUNT = `VTR_CONN_MAX  // power of two, 64 or more
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Lookup, fixed latency of two cycles, never stalled
    input  wire                       s_lookup_valid,
    input  wire [`VTR_CONN_NUM_W-1:0] s_lookup_number,
    output wire                       m_result_valid,
    output wire                       m_result_hit,
    output wire [`VTR_CONN_IDX_W-1:0] m_result_index,
    output wire [     `VTR_GEN_W-1:0] m_result_gen,

    // Commands
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [                1:0] s_cmd_op,
    input  wire [`VTR_CONN_IDX_W-1:0] s_cmd_index,
    input  wire [     `VTR_GEN_W-1:0] s_cmd_gen,
    input  wire [`VTR_CONN_NUM_W-1:0] s_cmd_data,
    output wire                       m_cmd_done_valid,
    output wire [                1:0] m_cmd_status
);

  // SIZES AND ENCODINGS
  localparam WAYS = `VTR_HASH_WAYS;
  localparam BUCKETS = CONN_COUNT / WAYS;
  localparam BUCKET_W = $clog2(BUCKETS);
  localparam NUM_W = `VTR_CONN_NUM_W;
  localparam IDX_W = `VTR_CONN_IDX_W;
  localparam GEN_W = `VTR_GEN_W;
  localparam ENTRY_W = 1 + NUM_W + IDX_W + GEN_W;  // valid, number, index, generation
  localparam BUCKET_BITS = WAYS * ENTRY_W;
  localparam [BUCKET_W-1:0] LAST_BUCKET = {BUCKET_W{1'b1}};

  // Any other operation is a query, which changes nothing
  localparam [1:0] OP_INSERT = 2'd1;
  localparam [1:0] OP_REMOVE = 2'd2;

  localparam STATUS_FOUND = 0;
  localparam STATUS_FULL = 1;

  localparam [2:0] CMD_IDLE = 3'd0;
  localparam [2:0] CMD_READ = 3'd1;
  localparam [2:0] CMD_WAIT = 3'd2;
  localparam [2:0] CMD_DECIDE = 3'd3;
  localparam [2:0] CMD_WRITE = 3'd4;
  localparam [2:0] CMD_DONE = 3'd5;

  // INITIALIZATION SWEEP
  reg                init_done_reg;
  reg [BUCKET_W-1:0] sweep_bucket_reg;

  assign init_done = init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg    <= 1'b0;
      sweep_bucket_reg <= {BUCKET_W{1'b0}};
    end else if (!init_done_reg) begin
      sweep_bucket_reg <= sweep_bucket_reg + 1'b1;
      if (sweep_bucket_reg == LAST_BUCKET) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // COMMAND STATE
  reg  [            2:0] cmd_state_reg;
  reg  [            1:0] cmd_op_reg;
  reg  [      IDX_W-1:0] cmd_index_reg;
  reg  [      GEN_W-1:0] cmd_gen_reg;
  reg  [      NUM_W-1:0] cmd_number_reg;
  reg  [BUCKET_BITS-1:0] cmd_bucket_reg;
  reg                    cmd_found_reg;
  reg                    cmd_full_reg;
  reg  [BUCKET_BITS-1:0] cmd_new_bucket_reg;

  wire                   lookup_read;
  wire                   cmd_read;
  wire                   cmd_write;

  assign lookup_read = init_done_reg && s_lookup_valid;
  assign cmd_read    = (cmd_state_reg == CMD_READ) && !lookup_read;
  assign cmd_write   = (cmd_state_reg == CMD_WRITE) && !lookup_read;
  assign s_cmd_ready = !rst && init_done_reg && (cmd_state_reg == CMD_IDLE);

  // TABLE RAM
  reg                    ram_en;
  reg                    ram_we;
  reg  [   BUCKET_W-1:0] ram_addr;
  reg  [BUCKET_BITS-1:0] ram_wdata;
  wire [BUCKET_BITS-1:0] ram_rdata;

  always @* begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = s_lookup_number[BUCKET_W-1:0];
    ram_wdata = cmd_new_bucket_reg;
    if (!init_done_reg) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_bucket_reg;
      ram_wdata = {BUCKET_BITS{1'b0}};
    end else if (lookup_read) begin
      ram_en = 1'b1;
    end else if (cmd_read || cmd_write) begin
      ram_en   = 1'b1;
      ram_we   = cmd_write;
      ram_addr = cmd_number_reg[BUCKET_W-1:0];
    end
  end

  vtr_ram_1p #(
      .DEPTH(BUCKETS),
      .WIDTH(BUCKET_BITS)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // LOOKUP COMPARE
  reg                   look1_valid_reg;
  reg     [  NUM_W-1:0] look1_number_reg;
  reg                   result_valid_reg;
  reg                   result_hit_reg;
  reg     [  IDX_W-1:0] result_index_reg;
  reg     [  GEN_W-1:0] result_gen_reg;
  reg                   way_hit;
  reg     [  IDX_W-1:0] way_index;
  reg     [  GEN_W-1:0] way_gen;
  reg     [ENTRY_W-1:0] entry;
  integer               way;

  always @* begin
    way_hit   = 1'b0;
    way_index = {IDX_W{1'b0}};
    way_gen   = {GEN_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      entry = ram_rdata[way*ENTRY_W+:ENTRY_W];
      if (entry[ENTRY_W-1] && (entry[ENTRY_W-2-:NUM_W] == look1_number_reg)) begin
        way_hit   = 1'b1;
        way_index = entry[GEN_W+:IDX_W];
        way_gen   = entry[GEN_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      look1_valid_reg  <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      look1_valid_reg  <= s_lookup_valid;
      result_valid_reg <= look1_valid_reg;
    end
    look1_number_reg <= s_lookup_number;
    result_hit_reg   <= look1_valid_reg && init_done_reg && way_hit;
    result_index_reg <= way_index;
    result_gen_reg   <= way_gen;
  end

  assign m_result_valid = result_valid_reg;
  assign m_result_hit   = result_hit_reg;
  assign m_result_index = result_index_reg;
  assign m_result_gen   = result_gen_reg;

  // COMMAND DECISION
  // A lookup may read the table between the command's read and its write.
  // It sees the table before the command, which orders it ahead of it.
  reg                    found;
  reg                    full;
  reg  [       WAYS-1:0] found_way;
  reg  [       WAYS-1:0] free_way;
  reg  [BUCKET_BITS-1:0] new_bucket;
  reg                    placed;
  reg  [    ENTRY_W-1:0] cmd_entry;
  wire                   write_needed;

  always @* begin
    found      = 1'b0;
    full       = 1'b1;
    found_way  = {WAYS{1'b0}};
    free_way   = {WAYS{1'b0}};
    new_bucket = cmd_bucket_reg;
    placed     = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      cmd_entry = cmd_bucket_reg[way*ENTRY_W+:ENTRY_W];
      if (cmd_entry[ENTRY_W-1]) begin
        if (cmd_entry[ENTRY_W-2-:NUM_W] == cmd_number_reg) begin
          found          = 1'b1;
          found_way[way] = 1'b1;
        end
      end else begin
        full = 1'b0;
        if (!placed) begin
          free_way[way] = 1'b1;
          placed        = 1'b1;
        end
      end
    end
    for (way = 0; way < WAYS; way = way + 1) begin
      if ((cmd_op_reg == OP_INSERT) && free_way[way]) begin
        new_bucket[way*ENTRY_W+:ENTRY_W] = {1'b1, cmd_number_reg, cmd_index_reg, cmd_gen_reg};
      end
      if ((cmd_op_reg == OP_REMOVE) && found_way[way]) begin
        new_bucket[way*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end
    end
  end

  assign write_needed = ((cmd_op_reg == OP_INSERT) && !found && !full) ||
      ((cmd_op_reg == OP_REMOVE) && found);

  // COMMAND SEQUENCE
  always @(posedge clk) begin
    if (rst) begin
      cmd_state_reg <= CMD_IDLE;
    end else begin
      case (cmd_state_reg)
        CMD_IDLE: begin
          if (s_cmd_valid && s_cmd_ready) begin
            cmd_state_reg <= CMD_READ;
          end
        end
        CMD_READ: begin
          if (cmd_read) begin
            cmd_state_reg <= CMD_WAIT;
          end
        end
        CMD_WAIT: begin
          cmd_state_reg <= CMD_DECIDE;
        end
        CMD_DECIDE: begin
          cmd_state_reg <= write_needed ? CMD_WRITE : CMD_DONE;
        end
        CMD_WRITE: begin
          if (cmd_write) begin
            cmd_state_reg <= CMD_DONE;
          end
        end
        default: begin
          cmd_state_reg <= CMD_IDLE;
        end
      endcase
    end

    if (s_cmd_valid && s_cmd_ready) begin
      cmd_op_reg     <= s_cmd_op;
      cmd_index_reg  <= s_cmd_index;
      cmd_gen_reg    <= s_cmd_gen;
      cmd_number_reg <= s_cmd_data;
    end
    if (cmd_state_reg == CMD_WAIT) begin
      cmd_bucket_reg <= ram_rdata;
    end
    if (cmd_state_reg == CMD_DECIDE) begin
      cmd_found_reg      <= found;
      cmd_full_reg       <= full;
      cmd_new_bucket_reg <= new_bucket;
    end
  end

  assign m_cmd_done_valid = !rst && (cmd_state_reg == CMD_DONE);
  assign m_cmd_status[STATUS_FOUND] = cmd_found_reg;
  assign m_cmd_status[STATUS_FULL] = cmd_full_reg;

endmodule

// Per-connection stop table checked by every packet that enters staging.
`include "vtr_defs.vh"

module vtr_tx_stop #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter SLOT_COUNT = 32,
    parameter CONN_W     = $clog2(CONN_COUNT),  // derived
    parameter SLOT_W     = $clog2(SLOT_COUNT)   // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Faults of the ACK engine's sender side
    input  wire                  s_stop_valid,
    output wire                  s_stop_ready,
    input  wire [    CONN_W-1:0] s_stop_conn,
    input  wire [`VTR_GEN_W-1:0] s_stop_gen,

    // Faults of the ACK engine's receiver side
    input  wire                  s_rxstop_valid,
    output wire                  s_rxstop_ready,
    input  wire [    CONN_W-1:0] s_rxstop_conn,
    input  wire [`VTR_GEN_W-1:0] s_rxstop_gen,

    // The builder's own faults, taken when fault_room is high
    output wire                  fault_room,
    input  wire                  fault_take,
    input  wire [    CONN_W-1:0] fault_conn,
    input  wire [`VTR_GEN_W-1:0] fault_gen,

    // Configuration writes of the register block that leave READY
    input wire                  state_stop,
    input wire [    CONN_W-1:0] state_conn,
    input wire [`VTR_GEN_W-1:0] state_gen,

    // Packets entering staging, one slot each in ring order
    input wire                  pkt_accept,
    input wire [    CONN_W-1:0] pkt_conn,
    input wire [`VTR_GEN_W-1:0] pkt_gen,

    input  wire [SLOT_W-1:0] check_slot,
    output wire              check_stopped
);

  localparam OWNER_W = CONN_W + `VTR_GEN_W;
  localparam ENTRY_W = 1 + `VTR_GEN_W;
  localparam HOLDS = 3;
  localparam integer LAST_CONN_INT = CONN_COUNT - 1;
  localparam [CONN_W-1:0] LAST_CONN = LAST_CONN_INT[CONN_W-1:0];

  // INITIALIZATION SWEEP
  reg              sweep_reg;
  reg [CONN_W-1:0] sweep_conn_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= 1'b1;
      sweep_conn_reg <= {CONN_W{1'b0}};
    end else if (sweep_reg) begin
      sweep_conn_reg <= sweep_conn_reg + 1'b1;
      if (sweep_conn_reg == LAST_CONN) begin
        sweep_reg <= 1'b0;
      end
    end
  end

  assign init_done = !sweep_reg;

  // STATE WRITES
  // The register block's write is registered and never waits, so it takes
  // the table's write port ahead of the held faults.
  reg               state_valid_reg;
  reg [OWNER_W-1:0] state_owner_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_valid_reg <= 1'b0;
    end else begin
      state_valid_reg <= state_stop;
    end
    state_owner_reg <= {state_conn, state_gen};
  end

  // HELD FAULTS
  // One register per source, served in turn while the register block does
  // not write, so a fault waits at most two turns of the others.
  reg  [  HOLDS-1:0] hold_valid_reg;
  reg  [OWNER_W-1:0] hold_owner_reg [0:HOLDS-1];
  wire [  HOLDS-1:0] hold_take;
  wire [OWNER_W-1:0] hold_in        [0:HOLDS-1];
  reg  [  HOLDS-1:0] hold_pick;
  reg  [  HOLDS-1:0] turn_reg;  // one-hot, the source served first
  wire               hold_write;
  reg  [OWNER_W-1:0] hold_owner;
  integer            index;

  assign s_stop_ready = !sweep_reg && !hold_valid_reg[0];
  assign s_rxstop_ready = !sweep_reg && !hold_valid_reg[1];
  assign fault_room = !sweep_reg && !hold_valid_reg[2];
  assign hold_take = {fault_take && fault_room, s_rxstop_valid && s_rxstop_ready,
                      s_stop_valid && s_stop_ready};
  assign hold_in[0] = {s_stop_conn, s_stop_gen};
  assign hold_in[1] = {s_rxstop_conn, s_rxstop_gen};
  assign hold_in[2] = {fault_conn, fault_gen};

  always @* begin
    hold_pick = {HOLDS{1'b0}};
    if (|(hold_valid_reg & turn_reg)) begin
      hold_pick = turn_reg;
    end else if (|(hold_valid_reg & {turn_reg[HOLDS-2:0], turn_reg[HOLDS-1]})) begin
      hold_pick = {turn_reg[HOLDS-2:0], turn_reg[HOLDS-1]};
    end else if (|(hold_valid_reg & {turn_reg[0], turn_reg[HOLDS-1:1]})) begin
      hold_pick = {turn_reg[0], turn_reg[HOLDS-1:1]};
    end
    hold_owner = {OWNER_W{1'b0}};
    for (index = 0; index < HOLDS; index = index + 1) begin
      if (hold_pick[index]) begin
        hold_owner = hold_owner_reg[index];
      end
    end
  end

  assign hold_write = !sweep_reg && !state_valid_reg && (|hold_pick);

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= {HOLDS{1'b0}};
      turn_reg       <= {{(HOLDS - 1) {1'b0}}, 1'b1};
    end else begin
      hold_valid_reg <= (hold_valid_reg & ~(hold_write ? hold_pick : {HOLDS{1'b0}})) | hold_take;
      if (hold_write) begin
        turn_reg <= {hold_pick[HOLDS-2:0], hold_pick[HOLDS-1]};
      end
    end
    for (index = 0; index < HOLDS; index = index + 1) begin
      if (hold_take[index]) begin
        hold_owner_reg[index] <= hold_in[index];
      end
    end
  end

  // STOP TABLE
  // An entry names the generation last stopped. A packet of that generation
  // is stopped, and a packet of any later generation is not.
  wire               table_write;
  wire [ CONN_W-1:0] table_waddr;
  wire [ENTRY_W-1:0] table_wdata;
  wire [OWNER_W-1:0] write_owner;
  wire [ENTRY_W-1:0] table_rdata;

  assign write_owner = state_valid_reg ? state_owner_reg : hold_owner;
  assign table_write = sweep_reg || state_valid_reg || hold_write;
  assign table_waddr = sweep_reg ? sweep_conn_reg : write_owner[OWNER_W-1-:CONN_W];
  assign table_wdata = sweep_reg ? {ENTRY_W{1'b0}} : {1'b1, write_owner[`VTR_GEN_W-1:0]};

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk  (clk),
      .rst  (rst),
      .we   (table_write),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .re   (pkt_accept),
      .raddr(pkt_conn),
      .rdata(table_rdata)
  );

  wire stop_write = table_write && !sweep_reg;

  // SLOTS
  // Each slot keeps its packet's owner and a stop bit. The bit starts from
  // the table read at entry, which misses a write in the same cycle, so that
  // write is compared on its own. Every later write is compared with every
  // slot.
  reg  [    OWNER_W-1:0] slot_owner_reg     [0:SLOT_COUNT-1];
  reg  [ SLOT_COUNT-1:0] slot_stopped_reg;
  reg  [     SLOT_W-1:0] alloc_slot_reg;
  reg                    entry_valid_reg;
  reg  [     SLOT_W-1:0] entry_slot_reg;
  reg  [OWNER_W-1:0]     entry_owner_reg;
  reg                    entry_hit_reg;  // write in the read's cycle matched
  wire                   entry_stopped;
  integer                slot;

  assign entry_stopped = (table_rdata[ENTRY_W-1] &&
                          table_rdata[`VTR_GEN_W-1:0] == entry_owner_reg[`VTR_GEN_W-1:0]) ||
      entry_hit_reg || (stop_write && write_owner == entry_owner_reg);

  always @(posedge clk) begin
    if (rst) begin
      alloc_slot_reg   <= {SLOT_W{1'b0}};
      entry_valid_reg  <= 1'b0;
      slot_stopped_reg <= {SLOT_COUNT{1'b0}};
    end else begin
      entry_valid_reg <= pkt_accept;
      if (pkt_accept) begin
        alloc_slot_reg <= alloc_slot_reg + 1'b1;
      end
      for (slot = 0; slot < SLOT_COUNT; slot = slot + 1) begin
        if (entry_valid_reg && entry_slot_reg == slot[SLOT_W-1:0]) begin
          slot_stopped_reg[slot] <= entry_stopped;
        end else if (stop_write && slot_owner_reg[slot] == write_owner) begin
          slot_stopped_reg[slot] <= 1'b1;
        end
      end
    end
    entry_slot_reg  <= alloc_slot_reg;
    entry_owner_reg <= {pkt_conn, pkt_gen};
    entry_hit_reg   <= stop_write && write_owner == {pkt_conn, pkt_gen};
    if (pkt_accept) begin
      slot_owner_reg[alloc_slot_reg] <= {pkt_conn, pkt_gen};
    end
  end

  // CHECK
  assign check_stopped = slot_stopped_reg[check_slot];

endmodule

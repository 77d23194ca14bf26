// Connections stopped by the ACK engine while their packets are still queued.
module vtr_tx_stop #(
    parameter OWNER_W    = 20,  // connection and generation
    parameter STOP_COUNT = 8,
    parameter COUNT_W    = 7    // packets between hand-off and free, with room
) (
    input wire clk,
    input wire rst,

    // Connection moved to error
    input  wire               s_stop_valid,
    output wire               s_stop_ready,
    input  wire [OWNER_W-1:0] s_stop_owner,

    // Packets written back and not yet freed
    input wire [2:0] pkt_held,  // written back, not yet taken by the packet queue
    input wire pkt_handed,  // taken by the packet queue
    input wire pkt_freed,  // slot freed by the send pass

    input  wire [OWNER_W-1:0] check_owner,
    output reg                check_stopped
);

  // PACKETS IN FLIGHT
  reg  [COUNT_W-1:0] in_flight_reg;
  wire [COUNT_W-1:0] ahead;

  always @(posedge clk) begin
    if (rst) begin
      in_flight_reg <= {COUNT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_reg + {{(COUNT_W - 1) {1'b0}}, pkt_handed} -
          {{(COUNT_W - 1) {1'b0}}, pkt_freed};
    end
  end

  // Packets still held by the record update were written back before the
  // stop, so they count as ahead of it.
  assign ahead = in_flight_reg + {{(COUNT_W - 3) {1'b0}}, pkt_held};

  // STOP ENTRIES
  // Packets leave in hand-off order, so an entry is kept until every packet
  // that was ahead of its stop has been freed. Later packets of a stopped
  // connection never pass the check after the lock.
  reg     [STOP_COUNT-1:0] entry_valid_reg;
  reg     [   OWNER_W-1:0] entry_owner_reg [0:STOP_COUNT-1];
  reg     [   COUNT_W-1:0] entry_left_reg  [0:STOP_COUNT-1];
  reg     [STOP_COUNT-1:0] entry_free;
  reg     [STOP_COUNT-1:0] entry_insert;
  wire                     stop_take;
  wire    [   COUNT_W-1:0] stop_left;
  integer                  entry;

  always @* begin
    entry_free   = ~entry_valid_reg;
    entry_insert = {STOP_COUNT{1'b0}};
    for (entry = STOP_COUNT - 1; entry >= 0; entry = entry - 1) begin
      if (entry_free[entry]) begin
        entry_insert = {{(STOP_COUNT - 1) {1'b0}}, 1'b1} << entry;
      end
    end
  end

  assign s_stop_ready = |entry_free;
  assign stop_take = s_stop_valid && s_stop_ready;
  assign stop_left = ahead - {{(COUNT_W - 1) {1'b0}}, pkt_freed};

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {STOP_COUNT{1'b0}};
    end else begin
      for (entry = 0; entry < STOP_COUNT; entry = entry + 1) begin
        if (entry_valid_reg[entry] && pkt_freed) begin
          entry_left_reg[entry] <= entry_left_reg[entry] - 1'b1;
          if (entry_left_reg[entry] == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
            entry_valid_reg[entry] <= 1'b0;
          end
        end
        if (stop_take && entry_insert[entry] && stop_left != {COUNT_W{1'b0}}) begin
          entry_valid_reg[entry] <= 1'b1;
          entry_owner_reg[entry] <= s_stop_owner;
          entry_left_reg[entry]  <= stop_left;
        end
      end
    end
  end

  // CHECK
  always @* begin
    check_stopped = 1'b0;
    for (entry = 0; entry < STOP_COUNT; entry = entry + 1) begin
      if (entry_valid_reg[entry] && entry_owner_reg[entry] == check_owner) begin
        check_stopped = 1'b1;
      end
    end
  end

endmodule

// Round-robin arbiter with a hold for multi-beat transfers.
module vtr_rr_arb #(
    parameter N           = 4,
    parameter INDEX_WIDTH = (N > 1) ? $clog2(N) : 1  // derived
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [          N-1:0] request,
    input  wire                   accept,       // the granted transfer is taken this cycle
    input  wire                   lock,         // with accept: the winner keeps the grant
    output wire [          N-1:0] grant,
    output reg  [INDEX_WIDTH-1:0] grant_index,
    output wire                   grant_valid
);

  reg  [N-1:0] priority_mask_reg;  // requesters above the last winner
  reg  [N-1:0] priority_mask_next;
  reg          locked_reg;  // a multi-beat winner holds the grant
  reg          locked_next;
  reg          pending_reg;  // granted last cycle and not yet accepted
  reg          pending_next;
  reg  [N-1:0] held_grant_reg;
  reg  [N-1:0] held_grant_next;

  wire [N-1:0] held_request;
  wire [N-1:0] masked_request;
  wire [N-1:0] masked_pick;
  wire [N-1:0] unmasked_pick;
  wire [N-1:0] rotate_grant;

  // PICK
  // The lowest set bit is isolated with x & -x, first among the requesters
  // above the last winner and otherwise among all of them.
  assign masked_request = request & priority_mask_reg;
  assign masked_pick = masked_request & (~masked_request + 1'b1);
  assign unmasked_pick = request & (~request + 1'b1);
  assign rotate_grant = (|masked_request) ? masked_pick : unmasked_pick;

  // A grant stays put until it is accepted, so the arbiter can steer a
  // valid/ready mux without changing the data under a waiting valid. A
  // pending grant whose request drops is given up, but a locked one is kept
  // through gaps in its request.
  assign held_request = held_grant_reg & request;
  assign grant          = locked_reg ? held_request :
      (pending_reg && (|held_request)) ? held_request : rotate_grant;
  assign grant_valid = |grant;

  integer i;
  always @* begin
    grant_index = {INDEX_WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_index = grant_index | i[INDEX_WIDTH-1:0];
      end
    end
  end

  // ROTATE AND HOLD
  always @* begin
    priority_mask_next = priority_mask_reg;
    locked_next        = locked_reg;
    pending_next       = pending_reg;
    held_grant_next    = held_grant_reg;
    if (accept && grant_valid) begin
      locked_next     = lock;
      pending_next    = 1'b0;
      held_grant_next = grant;
      if (!lock) begin
        priority_mask_next = ~(grant | (grant - 1'b1));
      end
    end else if (!locked_reg) begin
      pending_next    = grant_valid;
      held_grant_next = grant;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      priority_mask_reg <= {N{1'b1}};
      locked_reg        <= 1'b0;
      pending_reg       <= 1'b0;
      held_grant_reg    <= {N{1'b0}};
    end else begin
      priority_mask_reg <= priority_mask_next;
      locked_reg        <= locked_next;
      pending_reg       <= pending_next;
      held_grant_reg    <= held_grant_next;
    end
  end

endmodule

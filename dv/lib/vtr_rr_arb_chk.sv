// Bound checker for vtr_rr_arb: one-hot grant, holds and starvation bound.
module vtr_rr_arb_chk #(
    parameter N           = 4,
    parameter INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic [          N-1:0] request,
    input logic                   accept,
    input logic                   lock,
    input logic [          N-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_index,
    input logic                   grant_valid
);

  logic                locked;
  logic        [N-1:0] locked_grant;
  int unsigned         wait_count    [N];
  logic                transfer_done;

  assign transfer_done = accept && grant_valid && !lock;

  // GRANT SHAPE
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("%m: grant %b is not one-hot", grant);

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (rst) (grant & ~request) == '0)
  else $error("%m: grant %b without request %b", grant, request);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) grant_valid == (|grant))
  else $error("%m: grant_valid disagrees with grant");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (rst) !locked && (|request) |-> grant_valid)
  else $error("%m: requests pending but nothing granted");

  a_grant_index :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> grant[grant_index])
  else $error("%m: grant_index %0d does not match grant %b", grant_index, grant);

  a_accept_with_grant :
  assert property (@(posedge clk) disable iff (rst) accept |-> grant_valid)
  else $error("%m: accept without a grant");

  // HOLDS
  // A waiting grant stays on its requester while it still requests, and a
  // locked winner shuts every other requester out until its last beat.
  a_grant_waits :
  assert property (@(posedge clk) disable iff (rst) !rst && grant_valid && !accept ##1 (|($past(
      grant
  ) & request)) |-> grant == $past(
      grant
  ))
  else $error("%m: grant moved before it was accepted");

  always @(posedge clk) begin
    if (rst) begin
      locked       <= 1'b0;
      locked_grant <= '0;
    end else if (accept && grant_valid) begin
      locked       <= lock;
      locked_grant <= grant;
    end
  end

  a_lock_holds :
  assert property (@(posedge clk) disable iff (rst) locked |-> (grant & ~locked_grant) == '0)
  else $error("%m: grant left a locked winner");

  // STARVATION
  // A requester that keeps asking sees at most N-1 other transfers finish
  // before its own grant.
  always @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (rst || !request[i] || grant[i]) begin
        wait_count[i] <= 0;
      end else if (transfer_done) begin
        wait_count[i] <= wait_count[i] + 1;
      end
    end
  end

  for (genvar g = 0; g < N; g++) begin : g_starve
    a_no_starvation :
    assert property (@(posedge clk) disable iff (rst) wait_count[g] <= N - 1)
    else $error("%m: requester %0d passed over %0d times", g, wait_count[g]);
  end

endmodule

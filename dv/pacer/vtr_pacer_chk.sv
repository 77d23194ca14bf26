// Pacer invariants: port rules, issue order and RAM hazards.
module vtr_pacer_chk #(
    parameter CONN_COUNT = 4096,
    parameter WAKE_PORTS = 4,
    parameter CONN_W     = 12
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  init_done,
    input logic                  s_rate_valid,
    input logic                  s_rate_ready,
    input logic                  s_clear_valid,
    input logic                  s_clear_ready,
    input logic                  s_cap_valid,
    input logic                  s_cap_ready,
    input logic [WAKE_PORTS-1:0] s_wake_valid,
    input logic [WAKE_PORTS-1:0] s_wake_ready,
    input logic                  s_report_valid,
    input logic                  s_report_ready,
    input logic                  m_release_valid,
    input logic                  m_release_ready,
    input logic [    CONN_W-1:0] m_release_conn,
    input logic                  stat_valid,
    input logic [          39:0] late7_reg,
    input logic                  sweep_done_reg,
    input logic                  issue_valid,
    input logic [           2:0] issue_op,
    input logic [    CONN_W-1:0] issue_conn,
    input logic                  sch_we,
    input logic [    CONN_W-1:0] sch_waddr,
    input logic                  cfg_we,
    input logic [    CONN_W-1:0] cfg_waddr,
    input logic                  insert_push,
    input logic                  insert_fifo_ready,
    input logic                  enable_reg,
    input logic                  offered_reg,
    input logic [          39:0] now_reg,
    input logic                  due_ready
);

  localparam [2:0] OP_NOTIFY = 3'd0;
  localparam [2:0] OP_WAKE = 3'd2;

  wire [WAKE_PORTS-1:0] wake_fire = s_wake_valid & s_wake_ready;

  // RELEASE PORT
  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_release_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_release_valid),
      .ready(m_release_ready),
      .data (m_release_conn)
  );

  // NOTHING BEFORE INITIALIZATION
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |-> !(s_rate_ready || s_clear_ready || s_cap_ready || (|s_wake_ready) ||
                       s_report_ready || m_release_valid))
  else $error("%m: a port moved before init_done");

  // ONE OPERATION PER CYCLE
  // The schedule pipeline takes one operation a cycle, which is what keeps
  // acceptance order equal to processing order.
  a_one_accept :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {
        s_rate_valid && s_rate_ready,
        s_clear_valid && s_clear_ready,
        s_cap_valid && s_cap_ready,
        wake_fire,
        s_report_valid && s_report_ready,
        m_release_valid && m_release_ready
      }
  ))
  else $error("%m: two operations accepted in one cycle");

  a_one_wake :
  assert property (@(posedge clk) disable iff (rst) $onehot0(wake_fire))
  else $error("%m: two wake-up ports accepted in one cycle");

  // RAM HAZARDS
  // A record is never read in the cycle it is written, because the hazard
  // check holds every operation on a connection that is in flight.
  a_schedule_hazard :
  assert property (@(posedge clk) disable iff (rst)
      sweep_done_reg && sch_we && issue_valid |-> sch_waddr != issue_conn)
  else $error("%m: schedule record read while it is written");

  a_config_hazard :
  assert property (@(posedge clk) disable iff (rst)
      sweep_done_reg && cfg_we && issue_valid && issue_op != OP_NOTIFY && issue_op != OP_WAKE
      |-> cfg_waddr != issue_conn)
  else $error("%m: rates read while they are written");

  // ENABLE CLEAR
  // Only an offer made before ENABLE fell stays up, and the time base and
  // the due selection stand still.
  a_no_offer_disabled :
  assert property (@(posedge clk) disable iff (rst) m_release_valid && !enable_reg |-> offered_reg)
  else $error("%m: a release offered with ENABLE clear");

  a_time_still :
  assert property (@(posedge clk) disable iff (rst) !enable_reg |=> $stable(now_reg))
  else $error("%m: the time base moved with ENABLE clear");

  a_no_due_disabled :
  assert property (@(posedge clk) disable iff (rst) !enable_reg |-> !due_ready)
  else $error("%m: a due entry taken with ENABLE clear");

  // NEVER EARLY
  a_never_early :
  assert property (@(posedge clk) disable iff (rst) stat_valid |-> !late7_reg[39])
  else $error("%m: release before its departure");

  // INSERT CREDIT
  a_insert_room :
  assert property (@(posedge clk) disable iff (rst) insert_push |-> insert_fifo_ready)
  else $error("%m: insert queue overflow");

  // COVERAGE
  c_release_waits :
  cover property (@(posedge clk) disable iff (rst) m_release_valid && !m_release_ready);
  c_wake_with_release :
  cover property (@(posedge clk) disable iff (rst) m_release_valid && (|s_wake_valid));

endmodule

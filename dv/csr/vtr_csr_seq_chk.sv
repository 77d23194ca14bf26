// Dispatch rules between the connection and the table sequencers.
module vtr_csr_seq_chk (
    input logic clk,
    input logic rst,
    input logic s_start_valid,
    input logic pending,
    input logic busy,
    input logic start_conn,
    input logic start_table,
    input logic start_report,
    input logic refuse,
    input logic conn_idle,
    input logic table_idle,
    input logic conn_done,
    input logic table_done,
    input logic conn_placement_valid,
    input logic table_placement_valid
);

  a_one_start :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {start_conn, start_table, start_report, refuse}
  ))
  else $error("%m: two starts in one cycle");

  a_start_at_rest :
  assert property (@(posedge clk) disable iff (rst)
      start_conn || start_table || start_report || refuse |-> conn_idle && table_idle)
  else $error("%m: sequencer started while one runs");

  a_one_running :
  assert property (@(posedge clk) disable iff (rst) conn_idle || table_idle)
  else $error("%m: both sequencers running");

  a_conn_taken :
  assert property (@(posedge clk) disable iff (rst) start_conn || start_report |=> !conn_idle)
  else $error("%m: connection sequencer did not take its start");

  a_table_taken :
  assert property (@(posedge clk) disable iff (rst) start_table |=> !table_idle)
  else $error("%m: table sequencer did not take its start");

  a_report_not_busy :
  assert property (@(posedge clk) disable iff (rst) start_report |-> !busy && !pending)
  else $error("%m: error report started during a command");

  a_busy_owned :
  assert property (@(posedge clk) disable iff (rst) busy |-> pending || !conn_idle || !table_idle)
  else $error("%m: mailbox busy with no command waiting or running");

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (rst) conn_done || table_done |-> busy)
  else $error("%m: command finished with the mailbox idle");

  a_finish_once :
  assert property (@(posedge clk) disable iff (rst) conn_done || table_done || refuse |=> !busy)
  else $error("%m: mailbox still busy after its command finished");

  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (rst) s_start_valid |-> !busy)
  else $error("%m: opcode accepted while busy");

  a_one_placement_owner :
  assert property (@(posedge clk) disable iff (rst)
      !(conn_placement_valid && table_placement_valid))
  else $error("%m: both sequencers drive placement");

endmodule

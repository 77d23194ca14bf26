// Two instances back to back, one build for every top-level test, chosen by +test=NAME.
module vtr_top_tb #(
    parameter int CONN_COUNT = 4096,
    parameter int GAP_RANGES = 8,
    parameter int READ_TAGS  = 128,
    parameter int TEST_SET   = 0     // 0 every test, 1 the short set
);
  import vtr_dv_pkg::*;

  vtr_top_env #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS)
  ) env ();

  // ==========================================================================
  // TESTS
  // ==========================================================================

  // Each test waits for its own name and reaches the bench as env. The short
  // set leaves the long tests out, so that a compiled build stays small.
  vtr_top_deregister_test u_deregister ();
  vtr_top_destroy_reads_test u_destroy_reads ();
  vtr_top_registers_test #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS)
  ) u_registers ();
  vtr_top_smoke_test u_smoke ();
  vtr_top_traffic_test #(
      .CONN_COUNT(CONN_COUNT)
  ) u_traffic ();
  vtr_top_wire_format_test u_wire_format ();

  if (TEST_SET == 0) begin : g_long
    vtr_top_admission_refusal_test u_admission_refusal ();
    vtr_top_commands_test u_commands ();
    vtr_top_completions_test u_completions ();
    vtr_top_ecn_cc_test u_ecn_cc ();
    vtr_top_fence_order_test u_fence_order ();
    vtr_top_gap_exhaustion_test u_gap_exhaustion ();
    vtr_top_late_duplicate_test u_late_duplicate ();
    vtr_top_pacing_test u_pacing ();
    vtr_top_psn_wrap_test u_psn_wrap ();
    vtr_top_rate_change_test u_rate_change ();
    vtr_top_read_flood_test #(
        .CONN_COUNT(CONN_COUNT)
    ) u_read_flood ();
    vtr_top_read_reorder_test u_read_reorder ();
    vtr_top_read_slots_test u_read_slots ();
    vtr_top_read_then_write_test u_read_then_write ();
    vtr_top_recovery_test u_recovery ();
    vtr_top_recovery_throughput_test u_recovery_throughput ();
    vtr_top_reincarnation_test u_reincarnation ();
    vtr_top_reset_traffic_test u_reset_traffic ();
    vtr_top_rx_small_test u_rx_small ();
    vtr_top_throughput_test u_throughput ();
    vtr_top_wait_long_message_test u_wait_long_message ();
    vtr_top_wait_lost_first_test u_wait_lost_first ();
  end

  // A run that names no test of this bench fails at once rather than idling
  // into the watchdog
  initial begin
    string name;
    string names[$];
    names = '{
      "top_deregister",
      "top_destroy_reads",
      "top_registers",
      "top_smoke",
      "top_traffic",
      "top_wire_format"
    };
    if (TEST_SET == 0) begin
      names.push_back("top_admission_refusal");
      names.push_back("top_commands");
      names.push_back("top_completions");
      names.push_back("top_ecn_cc");
      names.push_back("top_fence_order");
      names.push_back("top_gap_exhaustion");
      names.push_back("top_late_duplicate");
      names.push_back("top_pacing");
      names.push_back("top_psn_wrap");
      names.push_back("top_rate_change");
      names.push_back("top_read_flood");
      names.push_back("top_read_reorder");
      names.push_back("top_read_slots");
      names.push_back("top_read_then_write");
      names.push_back("top_recovery");
      names.push_back("top_recovery_throughput");
      names.push_back("top_reincarnation");
      names.push_back("top_reset_traffic");
      names.push_back("top_rx_small");
      names.push_back("top_throughput");
      names.push_back("top_wait_long_message");
      names.push_back("top_wait_lost_first");
    end
    @(posedge env.clk);
    if (!$value$plusargs("test=%s", name)) begin
      env.fail("no test named, give +test=NAME");
      env.finish();
    end else if (names.find(item) with (item == name).size() == 0) begin
      env.fail($sformatf("this bench has no test %s", name));
      env.finish();
    end
  end

endmodule

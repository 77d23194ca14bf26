// Two instances back to back, one build for every top-level test, chosen by +test=NAME.
module vtr_top_tb #(
    parameter int CONN_COUNT = 4096,
    parameter int GAP_RANGES = 8,
    parameter int READ_TAGS  = 128,
    parameter int READ_SLOTS = 1024,
    parameter int TEST_SET   = 0     // 0 every test, 1 the short set, 2 and up one group alone
);
  import vtr_dv_pkg::*;

  vtr_top_env #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS),
      .READ_SLOTS(READ_SLOTS)
  ) env ();

  string names[$];  // tests held by this build

  function automatic bit held(int group, bit short_set);
    return TEST_SET == 0 || TEST_SET == group || (TEST_SET == 1 && short_set);
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================

  // Each test waits for its own name and reaches the bench as env. Every test
  // module has a group number of its own, so that one module can be built
  // alone, and the short set takes the groups marked 1.

  if (held(2, 0)) begin : g_admission_refusal
    vtr_top_admission_refusal_test u_admission_refusal ();
    initial names.push_back("top_admission_refusal");
  end

  if (held(3, 0)) begin : g_commands
    vtr_top_commands_test u_commands ();
    initial names.push_back("top_commands");
  end

  if (held(4, 0)) begin : g_completions
    vtr_top_completions_test u_completions ();
    initial names.push_back("top_completions");
  end

  if (held(5, 1)) begin : g_deregister
    vtr_top_deregister_test u_deregister ();
    initial names.push_back("top_deregister");
  end

  if (held(6, 1)) begin : g_destroy_reads
    vtr_top_destroy_reads_test u_destroy_reads ();
    initial names.push_back("top_destroy_reads");
  end

  if (held(7, 0)) begin : g_ecn_cc
    vtr_top_ecn_cc_test u_ecn_cc ();
    initial names.push_back("top_ecn_cc");
  end

  if (held(8, 0)) begin : g_fence_order
    vtr_top_fence_order_test u_fence_order ();
    initial names.push_back("top_fence_order");
  end

  if (held(9, 0)) begin : g_gap_exhaustion
    vtr_top_gap_exhaustion_test u_gap_exhaustion ();
    initial names.push_back("top_gap_exhaustion");
  end

  if (held(10, 0)) begin : g_late_duplicate
    vtr_top_late_duplicate_test u_late_duplicate ();
    initial names.push_back("top_late_duplicate");
  end

  if (held(11, 0)) begin : g_pacing
    vtr_top_pacing_test u_pacing ();
    initial names.push_back("top_pacing");
  end

  if (held(12, 0)) begin : g_psn_wrap
    vtr_top_psn_wrap_test u_psn_wrap ();
    initial names.push_back("top_psn_wrap");
  end

  if (held(13, 0)) begin : g_rate_change
    vtr_top_rate_change_test u_rate_change ();
    initial names.push_back("top_rate_change");
  end

  if (held(14, 0)) begin : g_read_flood
    vtr_top_read_flood_test #(
        .CONN_COUNT(CONN_COUNT)
    ) u_read_flood ();
    initial names.push_back("top_read_flood");
  end

  if (held(15, 0)) begin : g_read_reorder
    vtr_top_read_reorder_test u_read_reorder ();
    initial names.push_back("top_read_reorder");
  end

  if (held(16, 0)) begin : g_read_slots
    vtr_top_read_slots_test u_read_slots ();
    initial names.push_back("top_read_slots");
  end

  if (held(17, 0)) begin : g_read_then_write
    vtr_top_read_then_write_test u_read_then_write ();
    initial names.push_back("top_read_then_write");
  end

  if (held(18, 0)) begin : g_recovery
    vtr_top_recovery_test u_recovery ();
    initial names.push_back("top_recovery");
  end

  if (held(19, 0)) begin : g_recovery_throughput
    vtr_top_recovery_throughput_test u_recovery_throughput ();
    initial names.push_back("top_recovery_throughput");
  end

  if (held(20, 1)) begin : g_registers
    vtr_top_registers_test #(
        .CONN_COUNT(CONN_COUNT),
        .GAP_RANGES(GAP_RANGES),
        .READ_TAGS (READ_TAGS)
    ) u_registers ();
    initial names.push_back("top_registers");
  end

  if (held(21, 0)) begin : g_reincarnation
    vtr_top_reincarnation_test u_reincarnation ();
    initial names.push_back("top_reincarnation");
  end

  if (held(22, 0)) begin : g_reset_traffic
    vtr_top_reset_traffic_test u_reset_traffic ();
    initial names.push_back("top_reset_traffic");
  end

  if (held(23, 0)) begin : g_rx_small
    vtr_top_rx_small_test u_rx_small ();
    initial names.push_back("top_rx_small");
  end

  if (held(24, 1)) begin : g_smoke
    vtr_top_smoke_test u_smoke ();
    initial names.push_back("top_smoke");
  end

  if (held(25, 0)) begin : g_throughput
    vtr_top_throughput_test u_throughput ();
    initial names.push_back("top_throughput");
  end

  if (held(26, 1)) begin : g_traffic
    vtr_top_traffic_test #(
        .CONN_COUNT(CONN_COUNT)
    ) u_traffic ();
    initial names.push_back("top_traffic");
  end

  if (held(27, 0)) begin : g_wait_long_message
    vtr_top_wait_long_message_test u_wait_long_message ();
    initial names.push_back("top_wait_long_message");
  end

  if (held(28, 0)) begin : g_wait_lost_first
    vtr_top_wait_lost_first_test u_wait_lost_first ();
    initial names.push_back("top_wait_lost_first");
  end

  if (held(29, 1)) begin : g_wire_format
    vtr_top_wire_format_test u_wire_format ();
    initial names.push_back("top_wire_format");
  end

  if (held(30, 0)) begin : g_refusal_recreate
    vtr_top_refusal_recreate_test u_refusal_recreate ();
    initial names.push_back("top_refusal_recreate");
  end

  if (held(31, 0)) begin : g_invalid_nak
    vtr_top_invalid_nak_test u_invalid_nak ();
    initial names.push_back("top_invalid_nak");
  end

  if (held(32, 0)) begin : g_ack_rate
    vtr_top_ack_rate_test u_ack_rate ();
    initial names.push_back("top_ack_rate");
  end

  if (held(33, 0)) begin : g_rx_mixed
    vtr_top_rx_mixed_test u_rx_mixed ();
    initial names.push_back("top_rx_mixed");
  end

  if (held(34, 0)) begin : g_stop
    vtr_top_stop_test u_stop ();
    initial names.push_back("top_stop");
  end

  if (held(40, 0)) begin : g_read_slot_deadlock
    vtr_top_read_slot_deadlock_test u_read_slot_deadlock ();
    initial names.push_back("top_read_slot_deadlock");
  end

  if (held(35, 0)) begin : g_reset_ports
    vtr_top_reset_ports_test u_reset_ports ();
    initial names.push_back("top_reset_ports");
  end

  if (held(61, 0)) begin : g_rx_refill
    vtr_top_rx_refill_test #(
        .CONN_COUNT(CONN_COUNT)
    ) u_rx_refill ();
    initial names.push_back("top_rx_refill");
  end

  if (held(50, 0)) begin : g_enable
    vtr_top_enable_test u_enable ();
    initial names.push_back("top_enable");
  end

  if (held(51, 0)) begin : g_desc_read_error
    vtr_top_desc_read_error_test u_desc_read_error ();
    initial names.push_back("top_desc_read_error");
    initial names.push_back("top_desc_read_error_once");
  end

  if (held(52, 0)) begin : g_probe_first
    vtr_top_probe_first_test u_probe_first ();
    initial names.push_back("top_probe_first");
  end

  if (held(53, 0)) begin : g_rnr_resend
    vtr_top_rnr_resend_test u_rnr_resend ();
    initial names.push_back("top_rnr_resend");
  end

  if (held(54, 0)) begin : g_admission_causes
    vtr_top_admission_causes_test u_admission_causes ();
    initial names.push_back("top_admission_causes");
  end

  if (held(55, 0)) begin : g_host_errors
    vtr_top_host_errors_test u_host_errors ();
    initial names.push_back("top_host_errors");
  end

  if (held(56, 0)) begin : g_release_count
    vtr_top_release_count_test u_release_count ();
    initial names.push_back("top_release_count");
  end

  if (held(57, 0)) begin : g_coalesce_duplicate
    vtr_top_coalesce_duplicate_test u_coalesce_duplicate ();
    initial names.push_back("top_coalesce_duplicate");
  end

  if (held(62, 0)) begin : g_pace_pages
    vtr_top_pace_pages_test u_pace_pages ();
    initial names.push_back("top_pace_pages");
  end

  if (held(63, 0)) begin : g_checker_cases
    vtr_top_checker_cases_test u_checker_cases ();
    initial names.push_back("top_checker_cases");
  end

  // A run that names no test of this build fails at once rather than idling
  // into the watchdog
  initial begin
    string name;
    @(posedge env.clk);
    if (!$value$plusargs("test=%s", name)) begin
      env.fail("no test named, give +test=NAME");
      env.finish();
    end else if (names.find(item) with (item == name).size() == 0) begin
      env.fail($sformatf("this build has no test %s (TEST_SET=%0d)", name, TEST_SET));
      env.finish();
    end
  end

endmodule

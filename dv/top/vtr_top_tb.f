+incdir+rtl
+incdir+dv/tests/cases
-f rtl/vtr.f
dv/bfm/vtr_dv_pkg.sv
dv/model/vtr_model_pkg.sv
dv/bfm/vtr_axi_mem.sv
dv/bfm/vtr_axil_drv.sv
dv/bfm/vtr_link_lane.sv
dv/bfm/vtr_link.sv
dv/top/vtr_top_node.sv
dv/top/vtr_top_env.sv
dv/top/vtr_top_admission_refusal_test.sv
dv/top/vtr_top_commands_test.sv
dv/top/vtr_top_completions_test.sv
dv/top/vtr_top_deregister_test.sv
dv/top/vtr_top_destroy_reads_test.sv
dv/top/vtr_top_ecn_cc_test.sv
dv/top/vtr_top_fence_order_test.sv
dv/top/vtr_top_gap_exhaustion_test.sv
dv/top/vtr_top_late_duplicate_test.sv
dv/top/vtr_top_pacing_test.sv
dv/top/vtr_top_psn_wrap_test.sv
dv/top/vtr_top_rate_change_test.sv
dv/top/vtr_top_read_flood_test.sv
dv/top/vtr_top_read_reorder_test.sv
dv/top/vtr_top_read_slots_test.sv
dv/top/vtr_top_read_then_write_test.sv
dv/top/vtr_top_recovery_test.sv
dv/top/vtr_top_recovery_throughput_test.sv
dv/top/vtr_top_registers_test.sv
dv/top/vtr_top_reincarnation_test.sv
dv/top/vtr_top_reset_traffic_test.sv
dv/top/vtr_top_rx_small_test.sv
dv/top/vtr_top_smoke_test.sv
dv/top/vtr_top_throughput_test.sv
dv/top/vtr_top_traffic_test.sv
dv/top/vtr_top_wait_long_message_test.sv
dv/top/vtr_top_wait_lost_first_test.sv
dv/top/vtr_top_wire_format_test.sv
dv/top/vtr_top_refusal_recreate_test.sv
dv/top/vtr_top_invalid_nak_test.sv
dv/top/vtr_top_ack_rate_test.sv
dv/top/vtr_top_rx_mixed_test.sv
dv/top/vtr_top_stop_test.sv
dv/top/vtr_top_read_slot_deadlock_test.sv
dv/top/vtr_top_reset_ports_test.sv
dv/top/vtr_top_rx_refill_test.sv
dv/top/vtr_top_enable_test.sv
dv/top/vtr_top_desc_read_error_test.sv
dv/top/vtr_top_probe_first_test.sv
dv/top/vtr_top_rnr_resend_test.sv
dv/top/vtr_top_admission_causes_test.sv
dv/top/vtr_top_host_errors_test.sv
dv/top/vtr_top_release_count_test.sv
dv/top/vtr_top_coalesce_duplicate_test.sv
dv/top/vtr_top_pace_pages_test.sv
dv/top/vtr_top_checker_cases_test.sv
dv/top/vtr_top_tb.sv

`include "capture/cap_common.svh"
`include "capture/full_capture.svh"
`include "capture/merge_cases.svh"
`include "capture/trigger_cases.svh"
`include "capture/host_cases.svh"
`include "capture/apb_cases.svh"
`include "capture/load_cases.svh"
`include "capture/read_terms.svh"
`include "capture/commit_timing.svh"
`include "capture/window_cases.svh"
`include "capture/update_refresh_cases.svh"
`include "capture/stream_end_cases.svh"
`include "capture/loss_cases.svh"
`include "capture/read_service_cases.svh"
`include "capture/loss_sequence_cases.svh"
`include "capture/register_timing.svh"
`include "capture/irq_timing.svh"
`include "capture/lock_cases.svh"
`include "capture/status_pair_cases.svh"
`include "capture/timing_rule_cases.svh"
`include "capture/init_table_cases.svh"
`include "capture/refresh_rule_cases.svh"
`include "capture/spacing_cases.svh"
`include "capture/update_gap_cases.svh"
`include "capture/update_interval_cases.svh"
`include "capture/row_class_cases.svh"
`include "capture/handover_cases.svh"

  `EPH_TEST(full_capture)
  `EPH_TEST(eight_way_tie)
  `EPH_TEST(silent_stream)
  `EPH_TEST(skew_512)
  `EPH_TEST(overflow_marker)
  `EPH_TEST(flags_bit_exact)
  `EPH_TEST(trigger_on_wrap)
  `EPH_TEST(trigger_last_slot)
  `EPH_TEST(rearm)
  `EPH_TEST(host_upload)
  `EPH_TEST(axi_errors)
  `EPH_TEST(apb_errors)
  `EPH_TEST(zero_loss)
  `EPH_TEST(zero_loss_short)
  `EPH_TEST(utilization)
  `EPH_TEST(r3_window)
  `EPH_TEST(trigger_wrap_refresh)
  `EPH_TEST(all_ones_ts)
  `EPH_TEST(update_on_capture_refresh)
  `EPH_TEST(refresh_meets_due_read)
  `EPH_TEST(all_streams_end)
  `EPH_TEST(stream_end_in_loss)
  `EPH_TEST(arm_in_loss)
  `EPH_TEST(marker_holding)
  `EPH_TEST(refresh_requested_read)
  `EPH_TEST(refresh_due_in_phase)
  `EPH_TEST(read_phase_near_full)
  `EPH_TEST(update_after_full_phase)
  `EPH_TEST(refsb_at_phase_start)
  `EPH_TEST(phase_cut)
  `EPH_TEST(update_in_batch)
  `EPH_TEST(apb_read_timing)
  `EPH_TEST(apb_hi_latch)
  `EPH_TEST(irq_set_timing)
  `EPH_TEST(apb_locked_writes)
  `EPH_TEST(pair_trigger_seen)
  `EPH_TEST(pair_stopping_busy)
  `EPH_TEST(pair_done_irq)
  `EPH_TEST(pair_init_done)
  `EPH_TEST(late_phase_capture_refresh)
  `EPH_TEST(cut_phase_capture_refresh)
  `EPH_TEST(late_read_index_refresh)
  `EPH_TEST(late_read_chain_limit)
  `EPH_TEST(precharge_spacing)
  `EPH_TEST(update_every_cycle_refresh)
  `EPH_TEST(update_every_two_cycles_refresh)
  `EPH_TEST(init_table_column_refused)
  `EPH_TEST(command_refusal_order)
  `EPH_TEST(update_read_phase_idle)
  `EPH_TEST(urgent_capture_writes)
  `EPH_TEST(capture_refresh_update_prepare)
  `EPH_TEST(near_late_other_refresh)
  `EPH_TEST(urgent_owner_spacing)
  `EPH_TEST(max_timing_set)
  `EPH_TEST(owner_row_first)
  `EPH_TEST(phy_update_gaps)
  `EPH_TEST(update_interval_one)
  `EPH_TEST(update_interval_two)
  `EPH_TEST(update_interval_three)
  `EPH_TEST(row_class_counts)
  `EPH_TEST(handover_random)

  final if (cap_checks != 0) $display("capture: %0d checks made", cap_checks);

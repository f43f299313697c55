`include "ecc/ecc_common.svh"
`include "ecc/host_cases.svh"
`include "ecc/rmw_cases.svh"
`include "ecc/capture_cases.svh"
`include "ecc/target_cases.svh"
`include "ecc/scrub_cases.svh"
`include "ecc/fill_cases.svh"
`include "ecc/ecc_reset_cases.svh"
`include "ecc/line_cases.svh"
`include "ecc/rmw_wait_cases.svh"
`include "ecc/review_cases.svh"
`include "ecc/status_cases.svh"
`include "ecc/scrub_restart_cases.svh"
`include "ecc/reset_alone_cases.svh"
`include "ecc/irq_timing.svh"
`include "ecc/status_pair_cases.svh"
`include "ecc/rmw_capture_hold.svh"
`include "ecc/scrub_lookup_cases.svh"
`include "ecc/prep_cases.svh"

  `EPH_TEST(ecc_registers)
  `EPH_TEST(ecc_host_corrected)
  `EPH_TEST(ecc_host_uncorrectable)
  `EPH_TEST(ecc_double_detect)
  `EPH_TEST(ecc_check_disabled)
  `EPH_TEST(ecc_inject)
  `EPH_TEST(ecc_inject_rearm)
  `EPH_TEST(ecc_rmw_outcomes)
  `EPH_TEST(ecc_poison_flip)
  `EPH_TEST(ecc_rmw_behind_write)
  `EPH_TEST(ecc_rmw_younger_waits)
  `EPH_TEST(ecc_rmw_max)
  `EPH_TEST(ecc_final_half)
  `EPH_TEST(ecc_arm_size)
  `EPH_TEST(ecc_zero_loss)
  `EPH_TEST(scrub_correct)
  `EPH_TEST(scrub_uncorrectable)
  `EPH_TEST(scrub_drop_host)
  `EPH_TEST(scrub_skip_unissued)
  `EPH_TEST(scrub_capture_wrap)
  `EPH_TEST(scrub_enable_clear)
  `EPH_TEST(scrub_load_timing)
  `EPH_TEST(scrub_before_init)
  `EPH_TEST(scrub_power)
  `EPH_TEST(scrub_read_writeback)
  `EPH_TEST(fill_zero)
  `EPH_TEST(fill_refusals)
  `EPH_TEST(fill_host_reads)
  `EPH_TEST(fill_done_host_writes)
  `EPH_TEST(fill_read_share)
  `EPH_TEST(reset_mid_scrub)
  `EPH_TEST(reset_mid_fill)
  `EPH_TEST(reset_mid_rmw)
  `EPH_TEST(ecc_final_half_upload)
  `EPH_TEST(ecc_half_write)
  `EPH_TEST(ecc_poison_scrub)
  `EPH_TEST(ecc_inject_sources)
  `EPH_TEST(ecc_rmw_younger_held)
  `EPH_TEST(scrub_drop_fill)
  `EPH_TEST(scrub_drop_capture)
  `EPH_TEST(scrub_host_together)
  `EPH_TEST(reset_mid_scrub_writeback)
  `EPH_TEST(ecc_utilization)
  `EPH_TEST(ecc_hit_conflict)
  `EPH_TEST(ecc_rmw_read_wait)
  `EPH_TEST(ecc_zero_loss_stored)
  `EPH_TEST(ecc_scrub_host_bank)
  `EPH_TEST(ecc_scrub_host_bank_dense)
  `EPH_TEST(ecc_scrub_capture_index)
  `EPH_TEST(ecc_log_order)
  `EPH_TEST(ecc_rmw_capture_scrub)
  `EPH_TEST(ecc_power_bounds)
  `EPH_TEST(ecc_ce_threshold_write)
  `EPH_TEST(ecc_forwarded_read)
  `EPH_TEST(fill_done_status)
  `EPH_TEST(scrub_enable_toggle)
  `EPH_TEST(scrub_init_rerun)
  `EPH_TEST(scrub_self_refresh)
  `EPH_TEST(scrub_capture_wrap_count)
  `EPH_TEST(ecc_reset_idle)
  `EPH_TEST(ecc_irq_timing)
  `EPH_TEST(ecc_pair_fill)
  `EPH_TEST(ecc_log_counter_edges)
  `EPH_TEST(ecc_rmw_capture_hold)
  `EPH_TEST(scrub_write_in_lookup)
  `EPH_TEST(scrub_capture_in_lookup)
  `EPH_TEST(ecc_prep_empty_batch)

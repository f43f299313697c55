`include "backend/model_selftest.svh"
`include "backend/be_common.svh"
`include "backend/register_smoke.svh"
`include "backend/worked_example.svh"
`include "backend/hit_conflict_latency.svh"
`include "backend/random_traffic.svh"
`include "backend/starvation.svh"
`include "backend/partial_write_order.svh"
`include "backend/refresh_limit_midburst.svh"
`include "backend/review_cases.svh"
`include "backend/reset_midtraffic.svh"
`include "backend/update_cases.svh"
`include "backend/model_cases.svh"
`include "backend/power_cases.svh"
`include "backend/arbitration_cases.svh"
`include "backend/counter_cases.svh"
`include "backend/writes_busy.svh"
`include "backend/power_spacing_cases.svh"
`include "backend/load_timing_cases.svh"
`include "backend/schedule_rule_cases.svh"
`include "backend/init_wait_cases.svh"
`include "backend/init_refresh_cases.svh"
`include "backend/load_timing_refusal.svh"
`include "backend/load_timing_repeat.svh"
`include "backend/load_timing_same_set.svh"
`include "backend/load_timing_churn.svh"

  `EPH_TEST(model_selftest)
  `EPH_TEST(register_smoke)
  `EPH_TEST(writes_busy_host)
  `EPH_TEST(worked_example)
  `EPH_TEST(hit_conflict_latency)
  `EPH_TEST(random_traffic)
  `EPH_TEST(starvation)
  `EPH_TEST(partial_write_order)
  `EPH_TEST(refresh_limit_midburst)
  `EPH_TEST(phyupd_capture_upload)
  `EPH_TEST(urgent_read_write_stream)
  `EPH_TEST(reset_midtraffic)
  `EPH_TEST(reset_triggered)
  `EPH_TEST(reset_stopping)
  `EPH_TEST(reset_done)
  `EPH_TEST(update_timeout)
  `EPH_TEST(ctrlupd_interval)
  `EPH_TEST(reset_state)
  `EPH_TEST(lookup_meets_issue)
  `EPH_TEST(forward_pin_count)
  `EPH_TEST(urgent_pair_one_bank)
  `EPH_TEST(power_model_selftest)
  `EPH_TEST(power_registers)
  `EPH_TEST(pd_entry_exit)
  `EPH_TEST(sr_entry_exit)
  `EPH_TEST(pd_refresh_due)
  `EPH_TEST(sr_long)
  `EPH_TEST(power_phyupd)
  `EPH_TEST(init_open_bank)
  `EPH_TEST(run_init_during_update)
  `EPH_TEST(reset_in_sr)
  `EPH_TEST(reset_in_pd)
  `EPH_TEST(urgent_read_batch)
  `EPH_TEST(read_chain_batch)
  `EPH_TEST(prepared_update)
  `EPH_TEST(counter_clear)
  `EPH_TEST(power_spacing_holds)
  `EPH_TEST(power_spacing_model_check)
  `EPH_TEST(load_timing_retime)
  `EPH_TEST(batch_read_row_wait)
  `EPH_TEST(urgent_owner_long_wait)
  `EPH_TEST(init_wait_locked)
  `EPH_TEST(run_init_refresh_close)
  `EPH_TEST(load_timing_repeat)
  `EPH_TEST(load_timing_same_set)
  `EPH_TEST(load_timing_refusal)
  `EPH_TEST(load_timing_churn)
  `EPH_TEST(load_timing_churn_varied)

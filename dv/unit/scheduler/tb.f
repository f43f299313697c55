rtl/eph_pkg.sv
rtl/eph_slot_place.sv
rtl/eph_timing_spacings.sv
rtl/eph_timing_engine.sv
rtl/eph_sched_pkg.sv
rtl/eph_bank_table.sv
rtl/eph_sched_ready.sv
rtl/eph_sched_oldest.sv
rtl/eph_sched_batch.sv
rtl/eph_sched_refresh_power.sv
rtl/eph_sched_candidates.sv
rtl/eph_sched_select.sv
rtl/eph_sched_queue_pick.sv
rtl/eph_sched_pick.sv
rtl/eph_sched_issue.sv
rtl/eph_sched_admit.sv
rtl/eph_sched_mode.sv
rtl/eph_scheduler.sv
dv/unit/scheduler/tb_eph_scheduler.sv
+incdir+dv/unit/scheduler

+incdir+rtl
rtl/eph_pkg.sv
rtl/eph_ecc_pkg.sv
rtl/common/eph_reset_sync.sv
rtl/common/eph_fifo.sv
rtl/common/eph_ram_1r1w.sv
rtl/common/eph_stage.sv
rtl/common/eph_read_mux.sv
rtl/eph_ecc_encode.sv
rtl/eph_ecc_decode.sv
rtl/eph_ingress_fifo.sv
rtl/eph_ingress_lane.sv
rtl/eph_ingress.sv
rtl/eph_merge_node.sv
rtl/eph_merger.sv
rtl/eph_commit_tracker.sv
rtl/eph_trace_buffer.sv
rtl/eph_fill.sv
rtl/eph_scrub.sv
rtl/eph_axi_decode.sv
rtl/eph_axi_read.sv
rtl/eph_axi_write.sv
rtl/eph_axi_port.sv
rtl/eph_addr_map.sv
rtl/eph_age_matrix.sv
rtl/eph_insert_row_hit.sv
rtl/eph_queue_status.sv
rtl/eph_rmw_track.sv
rtl/eph_write_entries.sv
rtl/eph_write_queue.sv
rtl/eph_read_queue.sv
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
rtl/eph_refresh.sv
rtl/eph_power.sv
rtl/eph_phy_update.sv
rtl/eph_init_seq.sv
rtl/eph_merge_buffer.sv
rtl/eph_write_data_path.sv
rtl/eph_read_ecc_event.sv
rtl/eph_read_enable.sv
rtl/eph_read_data_path.sv
rtl/eph_data_path.sv
rtl/eph_settings.sv
rtl/eph_counters.sv
rtl/eph_ecc_regs.sv
rtl/eph_regs_file.sv
rtl/eph_regs_control.sv
rtl/eph_regs.sv
rtl/eph_dmc.sv

  // firmware flow: flag trigger after pre, stop after post, buffer wrapped twice
  task automatic test_full_capture();
    eph_ref_pkg::eph_ref_capture capture;
    eph_buffer_cfg_t buffer = cap_buffer(64'h100, 128, 100, 150);
    longint armed_records;

    set_watchdog(400_000);
    cap_bring_up(buffer);
    cap_configure_streams(48);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();

    // flag one record once about 400 have been offered
    armed_records = u_streams.records_driven;
    while (u_streams.records_driven - armed_records < 400) @(u_streams.record_driven);
    u_streams.trigger_next[3] = 1;
    cap_wait_state(3'(CapDone), 100_000);
    cap_quiesce();

    capture = cap_finish();
    cap_expect(capture.trigger_index >= 0, "model found no trigger");
    cap_expect(capture.stored > 2 * longint'(buffer.size), "buffer did not wrap");
    cap_expect_no_loss();
    cap_check_capture(capture);
  endtask

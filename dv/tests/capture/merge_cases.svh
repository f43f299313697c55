  // eight streams sending equal timestamps, stored in stream order
  task automatic test_eight_way_tie();
    eph_ref_pkg::eph_ref_capture capture;
    logic [31:0] reason;
    int groups = 0;

    set_watchdog(300_000);
    cap_bring_up(cap_buffer(0, 2048, 0, 0));
    cap_configure_streams(64);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    for (int round = 0; round < 12; round++) begin
      wait_cycles(100 + $urandom_range(200));
      u_streams.tie(1 + $urandom_range(5));
    end
    wait_cycles(300);
    cap_quiesce();
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 20_000);

    capture = cap_finish();
    for (int i = 0; i < capture.merged.size();) begin
      int last = i;
      bit [7:0] streams = '0;
      while (last + 1 < capture.merged.size() &&
             capture.merged[last+1].rec.ts == capture.merged[i].rec.ts)
        last++;
      for (int k = i; k <= last; k++) streams[capture.merged[k].stream] = 1;
      if (streams == 8'hff) groups++;
      i = last + 1;
    end
    $display("capture: %0d eight-way ties in the stimulus", groups);
    cap_expect(groups >= 12, $sformatf("only %0d eight-way ties offered", groups));
    cap_expect_no_loss();
    cap_check_capture(capture);
  endtask

  // stream 5 sends nothing and its heartbeat trails by 200 cycles
  task automatic test_silent_stream();
    eph_ref_pkg::eph_ref_capture capture;
    logic [31:0] reason;

    set_watchdog(300_000);
    u_streams.silent[5] = 1;
    u_streams.heartbeat_lag[5] = 200;
    apply_reset();
    cap_bring_up(cap_buffer(0, 4096, 0, 0));
    for (int s = 0; s < CFG.num_streams; s++)
      if (s != 5) u_streams.configure(s, 512, 0, 16, 100);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    cap_run(15_000, 128);
    cap_quiesce();
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 20_000);

    capture = cap_finish();
    cap_expect(capture.items[5].size() == 0, "silent stream sent records");
    cap_expect(capture.stored > 1000, $sformatf("only %0d records stored", capture.stored));
    cap_expect_no_loss();
    cap_check_capture(capture);
  endtask

  // streams 0 to 7 lag the timebase by 0 to 512 cycles
  task automatic test_skew_512();
    eph_ref_pkg::eph_ref_capture capture;
    logic [31:0] reason;

    set_watchdog(400_000);
    cap_bring_up(cap_buffer(0, 8192, 0, 0));
    for (int s = 0; s < CFG.num_streams; s++) begin
      u_streams.configure(s, 512, (512 * s) / 7, 4, 40);
      u_streams.gap_left[s] = 1 + $urandom_range(47);
    end
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    cap_run(20_000, 128);
    cap_quiesce(2000);
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 20_000);

    capture = cap_finish();
    cap_expect_no_loss();
    cap_check_capture(capture);
  endtask

  // random flag and source values, stored bit for bit
  task automatic test_flags_bit_exact();
    eph_ref_pkg::eph_ref_capture capture;
    int flagged = 0;

    set_watchdog(300_000);
    cap_bring_up(cap_buffer(64'h40, 512, 40, 600));
    cap_configure_streams(48);
    u_streams.random_flags = 1;
    for (int s = 0; s < CFG.num_streams; s++) u_streams.trigger_per_million[s] = 30_000;
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    cap_wait_state(3'(CapDone), 100_000);
    cap_quiesce();

    capture = cap_finish();
    for (longint i = 0; i < capture.stored; i++) if (capture.merged[i].rec.flags[0]) flagged++;
    $display("capture: %0d stored records carry flag bit 0", flagged);
    cap_expect(flagged > 10, "too few flagged records stored");
    cap_expect_no_loss();
    cap_check_capture(capture);
  endtask

  // ROW_HITS, ROW_MISSES and ROW_CONFLICTS against the column commands on the bus. Capture writes run
  // through their rows at the given stream load while host reads open other rows of the same banks,
  // then the trace is read back, so the bus carries hits, misses and conflicts of writes and reads.
  // The counters are read with the bus quiet and compared with the device log since reset.
  task automatic test_row_class_counts();
    eph_ref_pkg::eph_ref_capture capture;
    eph_buffer_cfg_t buffer = cap_buffer(64'h1000, 2048, 0, 4000);
    eph_axi_txn reads[$];
    logic [31:0] reason;

    set_watchdog(300_000);
    cap_bring_up(buffer);
    cap_preset_lines(HostBurst, HostLines);
    cap_configure_streams(40);
    cap_arm_ok();
    cap_preset_snapshot();
    wait_cycles(8);
    u_streams.start();

    // host reads of other rows while capture writes, one every 8 to 40 cycles
    u_axi.rready_rate = 1024;
    for (int i = 0; i < 300; i++) begin
      eph_axi_txn t = cap_read_txn(HostBurst + $urandom_range(HostLines - 4), 1 + $urandom_range(3));
      u_axi.start_read(t);
      reads.push_back(t);
      wait_cycles(8 + $urandom_range(32));
    end
    cap_wait_all(reads);
    u_streams.stop();
    cap_run(400, 16);

    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 20_000, 16);
    capture = cap_finish();
    cap_expect_no_loss();
    cap_check_capture(capture);
    end_read_trace(capture);
    wait_quiet();
    expect_row_classes("row_class_counts");
  endtask

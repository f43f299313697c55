  // captures that stop on an odd record count write the final line full with a zero second half,
  // and the oldest pointer skips the record it covers after a wrap
  task automatic test_ecc_final_half();
    eph_buffer_cfg_t buffer = cap_buffer(64'h300, 16, 0, 0);
    int odd_wrapped = 0;
    int rounds = 0;

    set_watchdog(1_500_000);
    cap_bring_up(buffer);
    cap_configure_streams(48);
    while (rounds < 12 && (odd_wrapped == 0 || rounds < 4)) begin
      eph_ref_pkg::eph_ref_capture capture;
      longint armed_records;
      logic [31:0] reason;

      buffer.post_count = 28'(20 + $urandom_range(10));
      cap_load(buffer, reason);
      cap_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
      cap_arm_ok();
      wait_cycles(8);
      u_streams.start();
      armed_records = u_streams.records_driven;
      while (u_streams.records_driven - armed_records < 20 + $urandom_range(10)) @(u_streams.record_driven);
      u_streams.trigger_next[$urandom_range(7)] = 1;
      cap_wait_state(3'(CapDone), 100_000);
      cap_quiesce();
      capture = cap_finish();
      cap_expect(capture.stored > capture.slots(), "buffer did not wrap");
      cap_expect_no_loss();
      cap_check_capture(capture);
      if (capture.stored % 2 != 0) odd_wrapped++;
      $display("ecc_final_half: round %0d stored %0d records, oldest index %0d", rounds, capture.stored,
               capture.oldest_index());
      rounds++;
    end
    cap_expect(odd_wrapped != 0, $sformatf("no odd record count in %0d captures", rounds));
  endtask

  // ARM keeps one slot for the zero half: pre_count + 1 + post_count may be 2 * size - 1 at most
  task automatic test_ecc_arm_size();
    eph_buffer_cfg_t buffer = cap_buffer(64'h300, 16, 10, 21);
    logic [31:0] reason;

    set_watchdog(100_000);
    cap_bring_up(buffer);
    cap_expect(!cap_model.arm_fits(buffer), "model: 32 records fit 16 bursts");
    cap_arm(reason);
    cap_expect(reason == ErrArmSize, $sformatf("ARM with 32 records in 16 bursts: reason %0d", reason));
    buffer.post_count = 20;
    cap_load(buffer, reason);
    cap_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    cap_expect(cap_model.arm_fits(buffer), "model: 31 records do not fit 16 bursts");
    cap_arm(reason);
    cap_expect(reason == ErrNone, $sformatf("ARM with 31 records in 16 bursts: reason %0d", reason));
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
  endtask

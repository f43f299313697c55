  // ECC_CORRECTED in IRQ_STATUS crossed by writes of ce_threshold as well as by counting
  task automatic test_ecc_ce_threshold_write();
    eph_burst_addr_t lines[3];
    int corrected;
    int flagged;

    set_watchdog(200_000);
    ecc_bring_up();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i, 3, 1800);
      ecc_plant(lines[i], random_line());
    end
    u_apb.write_ok(RegIrqEnable, IrqEccCorrected);

    // two codewords under a threshold of 5
    ecc_set_ctrl(1, 0, 5);
    ecc_flip(lines[0], 1, 6);
    ecc_flip(lines[0], 10, 33);
    ecc_read_expect(lines[0], 1, "two correctable codewords", corrected, flagged);
    ecc_reg_expect(RegEccCorrected, 2, "ECC_CORRECTED after two codewords");
    ecc_expect_irq(IrqEccCorrected, 0, "count 2 under threshold 5");

    // threshold written down to the count
    ecc_set_ctrl(1, 0, 2);
    wait_cycles(1);
    ecc_expect(irq, "irq low after ce_threshold was written down to the count");
    ecc_expect_irq(IrqEccCorrected, IrqEccCorrected, "threshold written down to the count");

    // writes that leave the count at or above the threshold cross nothing
    ecc_set_ctrl(1, 0, 1);
    ecc_set_ctrl(0, 0, 1);
    ecc_set_ctrl(1, 0, 2);
    ecc_expect_irq(IrqEccCorrected, 0, "threshold rewritten at or under the count");

    // a zero threshold never raises it, also when written from above the count
    ecc_set_ctrl(1, 0, 4);
    ecc_set_ctrl(1, 0, 0);
    ecc_expect_irq(IrqEccCorrected, 0, "threshold written to 0 from above the count");

    // above the count again, then reached by counting
    ecc_set_ctrl(1, 0, 3);
    ecc_expect_irq(IrqEccCorrected, 0, "threshold raised above the count");
    ecc_flip(lines[1], 4, 20);
    ecc_read_expect(lines[1], 1, "third codeword", corrected, flagged);
    ecc_reg_expect(RegEccCorrected, 3, "ECC_CORRECTED after three codewords");
    ecc_expect_irq(IrqEccCorrected, IrqEccCorrected, "count reaches 3");

    // COUNTER_CLEAR drops the count under the threshold, and a write of it cannot cross
    u_apb.write_ok(RegCounterClear, 32'd1);
    ecc_set_ctrl(1, 0, 3);
    ecc_expect_irq(IrqEccCorrected, 0, "threshold written with the count cleared");
    ecc_set_ctrl(1, 0, 1);
    ecc_expect_irq(IrqEccCorrected, 0, "threshold 1 with the count at 0");
    ecc_flip(lines[2], 13, 2);
    ecc_read_expect(lines[2], 1, "first codeword after COUNTER_CLEAR", corrected, flagged);
    ecc_expect_irq(IrqEccCorrected, IrqEccCorrected, "count reaches 1 after COUNTER_CLEAR");
    u_apb.write_ok(RegIrqEnable, 0);
  endtask

  // A read served from a queued full write is neither checked nor counted, whatever DRAM holds
  task automatic test_ecc_forwarded_read();
    eph_burst_addr_t b = ecc_line(2, 1, 1850);
    logic [LineBits-1:0] line = random_line();
    ecc_counts_t start;
    eph_axi_txn w;
    eph_axi_txn r;
    longint from_clock;
    int corrected;
    int flagged;

    set_watchdog(200_000);
    cfg_policy.phyupd_limit = 12'd100;
    ecc_bring_up();
    ecc_plant(b, random_line());
    ecc_flip(b, 3, 5, 6);
    ecc_poison(b, 12);
    ecc_flip(b, 7, 30);
    ecc_counts(start);
    from_clock = 4 * cycle;

    hold_scheduler();
    ecc_write(b, line, '1, w);
    r = u_axi.new_read(ecc_id(), byte_of(b), 1);
    u_axi.start_read(r);
    for (int waited = 0; waited < 4000 && !r.done; waited++) @(posedge clk);
    $display("%s: read answered with the scheduler held: %0b", test_name, r.done);
    release_scheduler();
    wait_done(r);

    // the write was unissued at the lookup, so the line is never read from DRAM for it
    ecc_check_read(r, line, RespOkay, RespOkay, "read of a queued full write");
    ecc_expect(sc_first(from_clock, CmdRd, b) < 0,
               $sformatf("read of a queued full write went to DRAM at clock %0d", sc_first(from_clock, CmdRd, b)));
    ecc_expect_steps(start, 0, 0, 1, 0, "read of a queued full write");
    ecc_expect_log_empty(0, "read of a queued full write");
    ecc_expect_log_empty(1, "read of a queued full write");
    ecc_expect_irq(IrqEccCorrected | IrqEccUncorrectable, 0, "read of a queued full write");

    ecc_drain();
    ecc_expect_stored(b, eph_ecc_ref_pkg::ecc_ref_encode_line(line), "full write over a damaged line");
    ecc_read_expect(b, 1, "read of the line from DRAM", corrected, flagged);
    ecc_expect_steps(start, 0, 0, 2, 0, "read of the line from DRAM");
  endtask

  // FILL_DONE stays set through a refused FILL and COUNTER_CLEAR, and the next accepted FILL clears it
  task automatic test_fill_done_status();
    localparam int Size = 16;
    logic [31:0] reason;
    logic [31:0] status;
    longint done;

    set_watchdog(200_000);
    sc_bring_up(FillBase, Size);
    sc_prefill(FillBase, Size);
    u_apb.write_ok(RegIrqEnable, IrqFillDone);

    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("first FILL refused, reason %0d", reason));
    fl_wait_done(20_000, done);
    ecc_expect(fl_not_zero(FillBase, Size) == 0, "range not zero after the first fill");
    ecc_expect_irq(IrqFillDone, IrqFillDone, "end of the first fill");

    // an empty range refuses the command and leaves the status
    sc_load(FillBase, 0, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING of an empty range refused, reason %0d", reason));
    fl_refused(CmdFill, ErrBuffer, "FILL with an empty range");
    u_apb.write_ok(RegCounterClear, 32'd1);
    fl_status(status);
    ecc_expect((status & (EccStatusFillBusy | EccStatusFillDone)) == EccStatusFillDone,
               $sformatf("ECC_STATUS %08h after a refused FILL and COUNTER_CLEAR, fill_done alone expected", status));
    ecc_expect_irq(IrqFillDone, 0, "refused FILL");

    // the next accepted FILL clears fill_done at once
    sc_prefill(FillBase, Size);
    sc_load(FillBase, Size, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("second FILL refused, reason %0d", reason));
    fl_status(status);
    ecc_expect((status & (EccStatusFillBusy | EccStatusFillDone)) == EccStatusFillBusy,
               $sformatf("ECC_STATUS %08h just after the second FILL, fill_busy alone expected", status));
    fl_wait_done(20_000, done);
    ecc_expect(fl_not_zero(FillBase, Size) == 0, "range not zero after the second fill");
    ecc_expect_irq(IrqFillDone, IrqFillDone, "end of the second fill");
    u_apb.write_ok(RegIrqEnable, 0);
  endtask

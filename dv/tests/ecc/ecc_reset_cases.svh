  // ECC registers right after a reset, with the reset values of the register table
  task automatic er_expect_reset_values();
    reset_value_t expected[$] = '{
        '{RegEccCtrl, EccCtrlReset}, '{RegEccInjectData, 0}, '{RegEccInject, 0}, '{RegScrubBase, 0},
        '{RegScrubSize, 0}, '{RegScrubInterval, 1024}, '{RegScrubWait, 2048}, '{RegEccCorrected, 0},
        '{RegEccUncorrectable, 0}, '{RegEccCeAddr, 0}, '{RegEccCeInfo, 0}, '{RegEccUeAddr, 0},
        '{RegEccUeInfo, 0}, '{RegEccStatus, 0}, '{RegScrubPos, 0}, '{RegScrubPasses, 0},
        '{RegRmwCount, 0}, '{RegIrqStatus, 0}};
    foreach (expected[i])
      ecc_reg_expect(expected[i].addr, expected[i].value, $sformatf("register 0x%03x after reset", expected[i].addr));
  endtask

  // reset with traffic at the ports, then the block brought up again with a scrub range
  task automatic er_reset_and_restart(input eph_burst_addr_t base, input int size);
    logic [31:0] reason;
    reset_in_traffic(test_name);
    er_expect_reset_values();
    sc_load(base, size, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING after reset refused, reason %0d", reason));
    default_init_table(1);
    run_init(reason);
    ecc_expect(reason == ErrNone, $sformatf("RUN_INIT after reset refused, reason %0d", reason));
  endtask

  // reset with a scrub line outstanding; the next pass corrects what the first did not reach
  task automatic test_reset_mid_scrub();
    sc_regs_t regs;
    eph_burst_addr_t early = ScBase + 2;
    eph_burst_addr_t late = ScBase + 20;
    longint restarted;

    set_watchdog(400_000);
    sc_bring_up(ScBase, 32, 16, 200);
    sc_prefill(ScBase, 32);
    ecc_flip(early, 4, 12);
    ecc_flip(late, 11, 38);
    sc_control(1);
    sc_wait_position(ScBase + 6, 20_000);
    wait_cycles($urandom_range(150));

    // the reset follows a read of scrub_busy at once; a line lasts at least SCRUB_WAIT cycles here
    begin
      logic [31:0] status;
      int polls = 0;
      do begin
        sc_reg(RegEccStatus, status);
        polls++;
      end while ((status & EccStatusScrubBusy) == 0 && polls < 500);
      ecc_expect((status & EccStatusScrubBusy) != 0, "no scrub line outstanding before the reset");
    end
    $display("%s: reset at cycle %0d", test_name, cycle);
    er_reset_and_restart(ScBase, 32);

    restarted = 4 * cycle;
    sc_control(1);
    sc_wait_passes(1, 20_000);
    sc_stop();
    sc_read_regs(regs);
    foreach (sc_data[b]) ecc_expect_stored(b, sc_encoded(sc_data[b]), "after the pass that followed the reset");
    ecc_expect(regs.corrected == 1, $sformatf("ECC_CORRECTED %0d after the reset, only the late line's error expected",
                                             regs.corrected));
    ecc_expect_log(0, late, 11, sc_syndrome(38), EccSourceScrub, 0, "pass after the reset");
    void'(sc_check_walk(restarted, ScBase, "walk after the reset"));
  endtask

  // reset while fill writes stream out; a new FILL after bring-up runs to its end
  task automatic test_reset_mid_fill();
    logic [31:0] reason;
    longint start;
    longint done;
    int unsigned writes_before;
    int cut = 300 + $urandom_range(200);

    set_watchdog(400_000);
    sc_bring_up(FillBase, FillLarge);
    start = 4 * cycle;
    writes_before = u_phy.u_device.count_wr;
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
    while (int'(u_phy.u_device.count_wr - writes_before) < cut && cycle - start / 4 < 20_000) @(posedge clk);
    $display("%s: reset at cycle %0d after %0d fill writes", test_name, cycle, fl_writes(start, FillBase, FillLarge));
    ecc_expect(fl_writes(start, FillBase, FillLarge) < FillLarge, "the fill had ended before the reset");
    er_reset_and_restart(FillBase, FillLarge);

    start = 4 * cycle;
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL after reset refused, reason %0d", reason));
    fl_wait_done(40_000, done);
    ecc_expect(fl_writes(start, FillBase, FillLarge) == FillLarge,
              $sformatf("%0d fill writes after reset, expected %0d", fl_writes(start, FillBase, FillLarge), FillLarge));
    ecc_expect(fl_not_zero(FillBase, FillLarge) == 0, "range not zero after the fill that followed the reset");
  endtask

  // reset between a read-modify-write's RD and its WR; a partial write after bring-up merges correctly
  task automatic test_reset_mid_rmw();
    eph_burst_addr_t b = ScOtherBase + 3;
    logic [LineBits-1:0] old_line;
    logic [LineBits-1:0] line = random_line();
    logic [LineBytes-1:0] strobes = 64'h0000_ffff_0000_ff0f;
    logic [31:0] rmw_count;
    longint start;
    longint read_clock;
    eph_axi_txn t;

    set_watchdog(400_000);
    sc_bring_up(ScBase, 4);
    sc_prefill(b, 1);
    start = 4 * cycle;
    start_line_write(1, b, line, strobes, t);
    sc_wait_read(b, start, 5000, read_clock);
    wait_cycles($urandom_range(12));
    $display("%s: reset %0d cycles after the read-modify-write's RD, %0d WR of the line before it", test_name,
             cycle - read_clock / 4, sc_count(start, CmdWr, b));
    ecc_expect(sc_count(start, CmdWr, b) == 0, "the read-modify-write's WR issued before the reset");
    er_reset_and_restart(ScBase, 4);

    // a line whose read-modify-write was cut off may hold anything, so it is written again
    old_line = dram_read_line(b);
    $display("%s: the line holds %s after the reset", test_name,
             old_line === sc_data[b] ? "its old data" : old_line === merge_line(sc_data[b], line, strobes) ?
             "the merged data" : "other data");
    sc_prefill(b, 1);
    old_line = sc_data[b];

    line = random_line();
    strobes = 64'hff00_0000_0f00_00f0;
    start_line_write(2, b, line, strobes, t);
    wait_done(t, 5000);
    ecc_expect(t.bresp == RespOkay, $sformatf("partial write after reset answered %0d", t.bresp));
    ecc_read(b, t);
    ecc_check_read(t, merge_line(old_line, line, strobes), RespOkay, RespOkay,
                   "read after the read-modify-write that followed the reset");
    u_apb.read_ok(RegRmwCount, rmw_count);
    ecc_expect(rmw_count == 1, $sformatf("RMW_COUNT %0d after one read-modify-write", rmw_count));
  endtask

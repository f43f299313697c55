  // lines written ahead of the LOAD_TIMING cases, so the reads check data of their own
  localparam int LrLines = 16;
  eph_burst_addr_t lr_lines[LrLines];
  int unsigned lr_reads = 0;

  task automatic lr_write_lines();
    eph_axi_txn writes[$];
    logic [31:0] state;
    int polls = 0;
    for (int i = 0; i < LrLines; i++) begin
      eph_axi_txn t;
      logic [LineBits-1:0] line = random_line();
      lr_lines[i] = burst_of(i % BankGroups, (i / BankGroups) % 4, 40 + i, i, cfg_hash);
      start_line_write(i % 4, lr_lines[i], line, '1, t);
      writes.push_back(t);
      be_image[lr_lines[i]] = line;
    end
    foreach (writes[i]) wait_done(writes[i]);
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while ((state & StateWritesBusy) != 0 && polls < 2000);
  endtask

  task automatic lr_start_reads(input int count, inout eph_axi_txn reads[$]);
    for (int i = 0; i < count; i++) begin
      eph_axi_txn t = u_axi.new_read(i % 4, byte_of(lr_lines[$urandom_range(LrLines - 1)]), 1);
      u_axi.start_read(t);
      reads.push_back(t);
      lr_reads++;
    end
  endtask

  task automatic lr_check_reads(inout eph_axi_txn reads[$], input string what);
    foreach (reads[i]) begin
      wait_done(reads[i], 5000);
      check_read_line(reads[i], be_expected(reads[i].addr[AddrWidth-1:6]), what);
    end
    reads.delete();
  endtask

  // A set that changes tREFI is refused while a refresh round is owed, so it is written again until the round
  // is paid. An unchanged set is never refused.
  int unsigned lr_trefi = 0;
  int unsigned lr_refused = 0;

  task automatic lr_load(input string what);
    logic [31:0] reason;
    longint first = cycle;
    dmc_command(CmdLoadTiming, reason);
    while (reason == ErrLocked && 32'(cfg_timing.trefi) != lr_trefi && cycle - first < 6000) begin
      longint access = pw_cmd_cycle;
      while (cycle < access + LfAfter + 1) @(posedge clk);
      lf_weak_check(what, access, reason, 0, 1);
      lr_refused++;
      dmc_command(CmdLoadTiming, reason);
    end
    tb_check(reason == ErrNone, $sformatf("%s: LOAD_TIMING refused, reason %0d", what, reason));
    if (reason != ErrNone) return;
    lr_trefi = 32'(cfg_timing.trefi);
    u_phy.u_device.set_timing(cfg_timing, int'(cfg_policy.refresh_limit));
  endtask

  // tREFI only grows, because the device model counts the interval in which it changes with the old value
  task automatic lr_stage_longer_refi();
    cfg_timing.trefi += 16'd8;
    u_apb.write_ok(RegTRefi, {8'd0, cfg_timing.trefsbrd, cfg_timing.trefi});
  endtask

  // LOAD_TIMING in the cycles just after a REFab or a PDE, with reads that wait on its spacing
  task automatic lr_after_event(input bit power_down, input bit new_refi, input int reads_count);
    string what = {new_refi ? string'("tREFI-only") : string'("unchanged"), " set after ",
                   power_down ? string'("PDE") : string'("REFab")};
    int unsigned seen = power_down ? u_phy.u_device.count_pde : u_phy.u_device.count_refab;
    longint start = cycle;
    longint event_t;
    eph_axi_txn reads[$];

    if (new_refi) lr_stage_longer_refi();
    while ((power_down ? u_phy.u_device.count_pde : u_phy.u_device.count_refab) == seen && cycle - start < 4000)
      @(posedge clk);
    if ((power_down ? u_phy.u_device.count_pde : u_phy.u_device.count_refab) == seen) begin
      tb_error({what, ": no such command within 4000 cycles"});
      return;
    end
    event_t = pw_last(power_down ? CmdPde : CmdRefab);
    fork
      lr_load(what);
      lr_start_reads(reads_count, reads);
    join
    $display("%s: %s, LOAD_TIMING access phase %0d clocks after it", test_name, what, 4 * pw_cmd_cycle - event_t);
    lr_check_reads(reads, what);
  endtask

  task automatic lr_back_to_back(input int loads, input string what);
    eph_axi_txn reads[$];
    lr_stage_longer_refi();
    fork
      for (int i = 0; i < loads; i++) lr_load($sformatf("%s, load %0d", what, i));
      lr_start_reads(12, reads);
    join
    lr_check_reads(reads, what);
  endtask

  // A short tREFI brings a REFab of the idle block every 500 cycles. Power-down is turned on only for the
  // PDE cases, because a block in power-down holds its refreshes until the debt reaches refresh_limit.
  task automatic test_load_timing_repeat();
    int unsigned rd_before;

    set_watchdog(40_000);
    cfg_timing.trefi = 16'd2000;
    cfg_policy.refsb_enable = 1'b0;
    pw_bring_up(0, 0);
    lr_trefi = 32'(cfg_timing.trefi);
    lr_write_lines();
    rd_before = u_phy.u_device.count_rd;
    lr_reads = 0;

    lr_after_event(0, 0, 8);
    lr_after_event(0, 1, 8);

    // back to back with reads in flight, then just after a REFab with reads waiting on tRFC
    lr_back_to_back(8, "back to back");
    begin
      int unsigned seen = u_phy.u_device.count_refab;
      longint start = cycle;
      while (u_phy.u_device.count_refab == seen && cycle - start < 4000) @(posedge clk);
      tb_check(u_phy.u_device.count_refab != seen, "no REFab before the last back-to-back loads");
    end
    lr_back_to_back(8, "back to back after REFab");

    pw_set_idle(150, 0);
    lr_after_event(1, 0, 4);
    lr_after_event(1, 1, 4);

    // every read reached the device once, and the bus still wakes
    wait_quiet(400);
    $display("%s: %0d reads, device RD %0d, PDE %0d PDX %0d REFab %0d, %0d loads refused with a round owed",
             test_name, lr_reads, u_phy.u_device.count_rd - rd_before, u_phy.u_device.count_pde,
             u_phy.u_device.count_pdx, u_phy.u_device.count_refab, lr_refused);
    tb_check(u_phy.u_device.count_rd - rd_before == lr_reads,
             $sformatf("%0d reads issued, the device saw %0d RD", lr_reads, u_phy.u_device.count_rd - rd_before));
    tb_check(u_phy.u_device.count_pde > 0, "the block never entered power-down");
    begin
      eph_axi_txn reads[$];
      lr_start_reads(2, reads);
      lr_check_reads(reads, "read after the loads");
    end
  endtask

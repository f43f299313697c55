  // every line of the range still holds its data with fresh check bits
  function automatic void sr_expect_range(input eph_burst_addr_t base, input int size, input string what);
    for (int i = 0; i < size; i++) ecc_expect_stored(base + i, sc_encoded(sc_data[base+i]), what);
  endfunction

  // The line outstanding at a restart ends with its own write-back, and the base is read only after it
  task automatic sr_expect_restart(input eph_burst_addr_t outstanding, input longint read_clock, input string what);
    eph_burst_addr_t lines[$];
    longint clocks[$];
    longint write_back = sc_first(read_clock, CmdWr, outstanding);
    int next = -1;

    sc_range_reads(read_clock + 1, sc_base, sc_size, lines, clocks);
    foreach (lines[i])
      if (next < 0 && lines[i] != outstanding) next = i;
    ecc_expect(sc_count(read_clock, CmdWr, outstanding) == 1,
               $sformatf("%s: %0d WR of line %07h after its scrub read, its write-back alone expected", what,
                         sc_count(read_clock, CmdWr, outstanding), outstanding));
    ecc_expect(next >= 0 && lines[next] == sc_base,
               $sformatf("%s: first line read after the restart is %07h, the base is %07h", what,
                         next >= 0 ? lines[next] : '1, sc_base));
    if (next >= 0)
      ecc_expect(write_back >= 0 && clocks[next] > write_back,
                 $sformatf("%s: base read at clock %0d, the outstanding line's write-back at %0d", what, clocks[next],
                           write_back));
    sr_expect_range(sc_base, sc_size, what);
  endtask

  // E1: scrub_enable cleared and set again while a line is outstanding, once with the line's read held
  // back by the scheduler and then at swept delays after its RD, while its data is on the way
  task automatic test_scrub_enable_toggle();
    int delays[4] = '{0, 2, 5, 9};
    eph_burst_addr_t outstanding;
    logic [31:0] position;
    logic [31:0] status;
    logic [31:0] corrected;
    longint read_clock;
    longint toggled;
    int made = 0;

    set_watchdog(300_000);
    cfg_policy.phyupd_limit = 12'd100;
    sc_bring_up(ScBase, 8, 16, 600);
    sc_prefill(ScBase, 8);

    // read held back
    sc_control(1);
    sc_wait_position(ScBase + 3, 20_000);
    sc_hold_line(outstanding);
    ecc_expect(outstanding != ScBase, "the held line is the base, so a restart cannot be told apart");
    ecc_flip(outstanding, 12, 31);
    toggled = 4 * cycle;
    sc_control(0);
    sc_control(1);
    wait_cycles(100);
    sc_reg(RegScrubPos, position);
    sc_reg(RegEccStatus, status);
    ecc_expect(position == 32'(outstanding) && (status & EccStatusScrubBusy) != 0,
               $sformatf("SCRUB_POS %07h, ECC_STATUS %08h with line %07h held across the restart", position, status,
                         outstanding));
    release_scheduler();
    sc_wait_read(outstanding, toggled, 5000, read_clock);
    sc_wait_next_pass(20_000);
    sc_stop();
    sr_expect_restart(outstanding, read_clock, "held line");
    ecc_expect_log(0, outstanding, 12, sc_syndrome(31), EccSourceScrub, 0, "held line");
    u_apb.read_ok(RegEccCorrected, corrected);
    ecc_expect(corrected == 1, $sformatf("ECC_CORRECTED %0d after the held line, expected 1", corrected));

    // read data on its way
    foreach (delays[i]) begin
      eph_burst_addr_t line = ScBase + 2 + i;
      sc_prefill(ScBase, 8);
      ecc_flip(line, i + 4, 3 * i + 1);
      sc_control(1);
      sc_wait_read(line, 4 * cycle, 20_000, read_clock);
      wait_cycles(delays[i]);
      toggled = cycle;
      sc_control(0);
      sc_control(1);
      sc_reg(RegScrubPos, position);
      sc_wait_next_pass(20_000);
      sc_stop();
      $display("%s: restart %0d cycles after the RD of line %07h, SCRUB_POS %07h after it", test_name,
               toggled - read_clock / 4, line, position);
      if (position != 32'(line)) continue;
      made++;
      sr_expect_restart(line, read_clock, $sformatf("restart %0d cycles after the RD", delays[i]));
    end
    ecc_expect(made >= 2, $sformatf("only %0d restarts came while the line was outstanding", made));
  endtask

  // E2: no scrub line starts while a second RUN_INIT plays, and the walk goes on after it
  task automatic test_scrub_init_rerun();
    localparam int Interval = 100;
    logic [31:0] position;
    logic [31:0] status;
    logic [31:0] state;
    logic [31:0] reason;
    logic [31:0] moved_to = '0;
    eph_burst_addr_t lines[$];
    longint clocks[$];
    longint init_start = -1;
    longint last_busy = -1;
    eph_burst_addr_t next;
    int moves = 0;
    bit made = 0;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 16, Interval, 32);
    sc_prefill(ScBase, 16);
    default_init_table(1);
    pw_write_table();
    sc_control(1);
    sc_wait_position(ScBase + 4, 20_000);

    // RUN_INIT just after a line ends, so that the next start falls due while the table plays; a
    // line that starts in the command's own cycles spoils the attempt
    for (int attempt = 0; attempt < 4 && !made; attempt++) begin
      int polls = 0;
      do begin
        sc_reg(RegEccStatus, status);
        polls++;
      end while ((status & EccStatusScrubBusy) != 0 && polls < 1000);
      init_start = cycle;
      pw_start_table(reason);
      ecc_expect(reason == ErrNone, $sformatf("second RUN_INIT refused, reason %0d", reason));
      sc_reg(RegEccStatus, status);
      sc_reg(RegScrubPos, position);
      made = (status & EccStatusScrubBusy) == 0;
      do begin
        logic [31:0] now;
        u_apb.read_ok(RegState, state);
        if ((state & StateInitBusy) != 0) last_busy = cycle;
        sc_reg(RegScrubPos, now);
        if (made && now != position && (state & StateInitBusy) != 0) begin
          moves++;
          moved_to = now;
        end
      end while ((state & StateInitBusy) != 0 && cycle - init_start < 20_000);
      if (made) $display("%s: attempt %0d, init busy from cycle %0d to at least %0d, SCRUB_POS %07h, no line outstanding",
                         test_name, attempt, init_start, last_busy, position);
      else $display("%s: attempt %0d met an outstanding line", test_name, attempt);
    end
    ecc_expect(made, "every RUN_INIT met an outstanding scrub line");
    ecc_expect((state & StateInitBusy) == 0, "second init still running");
    ecc_expect(last_busy - init_start > 2 * Interval,
               $sformatf("init took %0d cycles, too short for a scrub line to fall due inside it", last_busy - init_start));
    ecc_expect(moves == 0, $sformatf("SCRUB_POS moved to %07h while init ran", moved_to));

    // the walk resumes after the line it had reached
    sc_wait_next_pass(20_000);
    sc_stop();
    next = eph_burst_addr_t'(position) + 1 >= ScBase + 16 ? ScBase : eph_burst_addr_t'(position) + 1;
    sc_range_reads(4 * init_start, ScBase, 16, lines, clocks);
    foreach (clocks[i])
      ecc_expect(clocks[i] > 4 * (last_busy - 2),
                 $sformatf("scrub RD of line %07h at clock %0d, while init ran", lines[i], clocks[i]));
    ecc_expect(lines.size() != 0 && lines[0] == next,
               $sformatf("first line after init %07h, the walk was at %07h", lines.size() != 0 ? lines[0] : '1,
                         position));
    void'(sc_check_walk(4 * init_start, next, "walk after the second init"));
  endtask

  // E6 for self-refresh: the scrub neither keeps an idle block out of it nor runs in it
  task automatic test_scrub_self_refresh();
    localparam int IdleSr = 1500;
    eph_burst_addr_t lines[$];
    longint clocks[$];
    longint start;
    longint sre;
    longint srx;
    longint second_sre;
    logic [31:0] position[2];
    eph_axi_txn t;
    int before_entry = 0;
    int after_wake = 0;
    int unsigned exits;

    set_watchdog(300_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'(IdleSr);
    sc_write_range(ScBase, 64, 16, 32);
    ecc_bring_up();
    sc_prefill(ScBase, 64);
    for (int i = 0; i < 64; i += 7) ecc_flip(ScBase + i, i % 16, (3 * i) % 40);
    sc_prefill(ScOtherBase, 1);

    start = 4 * cycle;
    sc_control(1);
    pw_wait_entry(1, 20_000, sre);
    sc_range_reads(start, ScBase, 64, lines, clocks);
    foreach (clocks[i]) if (clocks[i] < sre) before_entry++;
    $display("%s: SRE at clock %0d, %0d cycles after the enable, %0d lines read before it", test_name, sre,
             sre / 4 - start / 4, before_entry);
    ecc_expect(before_entry > 0, "no scrub line ran before self-refresh entry");
    ecc_expect(sre / 4 - start / 4 <= IdleSr + 3 * sc_wait + 400,
               $sformatf("SRE %0d cycles after the enable with idle_sr %0d", sre / 4 - start / 4, IdleSr));

    // nothing moves in self-refresh
    exits = u_phy.u_device.count_srx;
    sc_reg(RegScrubPos, position[0]);
    wait_cycles(1000);
    sc_reg(RegScrubPos, position[1]);
    ecc_expect(u_phy.u_device.count_srx == exits && u_phy.u_device.self_refresh,
               "left self-refresh with only the scrub enabled");
    ecc_expect(position[0] == position[1], $sformatf("SCRUB_POS moved in self-refresh, %07h to %07h", position[0],
                                                    position[1]));
    sc_range_reads(sre, ScBase, 64, lines, clocks);
    ecc_expect(lines.size() == 0, $sformatf("%0d scrub RDs after SRE", lines.size()));

    // a host read wakes the bus within the ECC build's bound, and the walk goes on until the next entry
    pw_read(ScOtherBase, "read that leaves self-refresh", t);
    srx = pw_last(CmdSrx);
    $display("%s: wake read latency %0d cycles", test_name, pw_latency(t));
    ecc_expect(pw_latency(t) <= pw_sr_bound() + 1,
               $sformatf("read accepted in self-refresh took %0d cycles, bound %0d on the ECC build", pw_latency(t),
                         pw_sr_bound() + 1));
    pw_wait_entry(1, 20_000, second_sre);
    sc_range_reads(start, ScBase, 64, lines, clocks);
    foreach (clocks[i]) if (clocks[i] > srx && clocks[i] < second_sre) after_wake++;
    ecc_expect(after_wake > 0, "no scrub line after the wake");
    void'(sc_check_walk(start, ScBase, "walk across self-refresh"));
    sc_stop();
    pw_check_counters("after the scrub");
  endtask

  // The walk in order, where a line passed over must have had a write waiting: its WR comes after
  // the RD of the line read before it, and within 2,000 cycles of the next RD. Returns the lines
  // passed over.
  localparam longint SrSkipClocks = 8000;

  function automatic int sr_check_walk_skips(input longint from_clock, input eph_burst_addr_t first,
                                             input string what);
    eph_burst_addr_t lines[$];
    longint clocks[$];
    eph_burst_addr_t expected = first;
    longint previous = from_clock;
    int skipped = 0;
    int wrong = 0;
    sc_range_reads(from_clock, sc_base, sc_size, lines, clocks);
    foreach (lines[i]) begin
      int gap = 0;
      while (lines[i] != expected && gap < sc_size) begin
        longint written = sc_first(previous, CmdWr, expected);
        if (written < 0 || written > clocks[i] + SrSkipClocks) begin
          wrong++;
          if (wrong <= 3)
            tb_error($sformatf("%s: line %07h passed over before the RD of %07h at clock %0d, its next WR at %0d",
                               what, expected, lines[i], clocks[i], written));
        end
        skipped++;
        gap++;
        expected = longint'(expected) + 1 >= longint'(sc_base) + longint'(sc_size) ? sc_base : expected + 1;
      end
      previous = clocks[i];
      expected = longint'(expected) + 1 >= longint'(sc_base) + longint'(sc_size) ? sc_base : expected + 1;
    end
    ecc_checks++;
    return skipped;
  endfunction

  // Scrub over the trace buffer while capture wraps it, with ECC_CORRECTED counted exactly. A scrub
  // RD finds a line's flip when the flip came before it and no WR of the line came in between. A
  // flip within SrMargin clocks of a command to its line may land either side of it, so such reads
  // only widen the range allowed.
  localparam longint SrMargin = 64;

  task automatic test_scrub_capture_wrap_count();
    eph_ref_pkg::eph_ref_capture capture;
    eph_buffer_cfg_t buffer = cap_buffer(64'h180, 256, 0, 300);
    eph_burst_addr_t base = eph_burst_addr_t'(buffer.base);
    longint flip_clock[eph_burst_addr_t];
    bit rewritten[eph_burst_addr_t];
    bit unsure[eph_burst_addr_t];
    sc_regs_t regs;
    logic [31:0] passes;
    longint start;
    int expected = 0;
    int ambiguous = 0;

    set_watchdog(1_500_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(base, int'(buffer.size), 16, 32);
    cap_bring_up(buffer);
    sc_prefill(base, int'(buffer.size));
    cap_configure_streams(48);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    start = 4 * cycle;
    sc_control(1);

    // one flip a line, planted through the first pass
    sc_reg(RegScrubPasses, passes);
    while (passes < 1 && cycle * 4 - start < 4 * 400_000) begin
      eph_burst_addr_t b;
      do b = base + eph_burst_addr_t'($urandom_range(int'(buffer.size) - 1));
      while (flip_clock.exists(b) && flip_clock.num() < int'(buffer.size));
      if (!flip_clock.exists(b)) begin
        flip_clock[b] = 4 * cycle;
        ecc_flip(b, $urandom_range(15), $urandom_range(39));
      end
      wait_cycles(150);
      sc_reg(RegScrubPasses, passes);
    end
    sc_wait_passes(2, 400_000);
    u_streams.trigger_next[2] = 1;
    cap_wait_state(3'(CapDone), 100_000);
    cap_quiesce();
    sc_stop();
    sc_read_regs(regs);

    // the capture image holds, so no write-back went over a newer capture write
    capture = cap_finish();
    cap_expect(capture.stored > 2 * longint'(buffer.size), "buffer did not wrap");
    cap_expect_no_loss();
    cap_expect_no_markers(capture);
    cap_check_capture(capture);

    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      eph_burst_addr_t b;
      bit near;
      if (entry.t < start || (entry.cmd != CmdRd && entry.cmd != CmdWr)) continue;
      b = sc_log_line(i);
      if (!flip_clock.exists(b)) continue;
      near = entry.t > flip_clock[b] - SrMargin && entry.t < flip_clock[b] + SrMargin;
      if (entry.cmd == CmdWr) begin
        if (near) unsure[b] = 1;
        if (entry.t > flip_clock[b]) rewritten[b] = 1;
      end else if (entry.t > flip_clock[b] - SrMargin && !rewritten.exists(b)) begin
        if (near || unsure.exists(b)) ambiguous++;
        else expected++;
      end
    end
    $display("%s: %0d flips planted, %0d scrub reads found one, %0d more may have, ECC_CORRECTED %0d, %0d passes, %0d records",
             test_name, flip_clock.num(), expected, ambiguous, regs.corrected, regs.passes, capture.stored);
    ecc_expect(expected > 0, "no scrub read found a planted flip");
    ecc_expect(regs.corrected >= 32'(expected) && regs.corrected <= 32'(expected + ambiguous),
               $sformatf("ECC_CORRECTED %0d, the device log gives %0d to %0d", regs.corrected, expected,
                         expected + ambiguous));
    ecc_expect(regs.uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d with single flips only", regs.uncorrectable));
    for (int i = 0; i < int'(buffer.size); i++)
      ecc_expect(sc_dirty(base + i) == 0, $sformatf("line %07h not clean at the end", base + i));
    $display("%s: %0d lines passed over with a write waiting", test_name,
             sr_check_walk_skips(start, base, "scrub walk over the wrapping buffer"));
  endtask

  // scrub range as LOAD_TIMING applies it, and the data written into it
  eph_burst_addr_t sc_base = 27'h10200;
  int sc_size = 16;
  int sc_wait = 32;
  logic [LineBits-1:0] sc_data[eph_burst_addr_t];

  // scrub and fill lines sit in bank index 1, away from the capture buffer's first index
  localparam eph_burst_addr_t ScBase = 27'h10200;
  localparam eph_burst_addr_t ScOtherBase = 27'h10a00;

  task automatic sc_write_range(input eph_burst_addr_t base, input int size, input int interval,
                                input int wait_limit);
    sc_base = base;
    sc_size = size;
    sc_wait = wait_limit;
    u_apb.write_ok(RegScrubBase, 32'(base));
    u_apb.write_ok(RegScrubSize, 32'(size));
    u_apb.write_ok(RegScrubInterval, 32'(interval));
    u_apb.write_ok(RegScrubWait, 32'(wait_limit));
  endtask

  // the whole staging set with a new scrub range, applied
  task automatic sc_load(input eph_burst_addr_t base, input int size, input int interval, input int wait_limit,
                         output logic [31:0] reason);
    sc_write_range(base, size, interval, wait_limit);
    load_timing(reason);
  endtask

  // no power-down unless a test asks for it, so that an idle block keeps scrubbing
  task automatic sc_bring_up(input eph_burst_addr_t base, input int size, input int interval = 16,
                             input int wait_limit = 32, input int idle_pd = 0);
    cfg_policy.idle_pd = 16'(idle_pd);
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(base, size, interval, wait_limit);
    ecc_bring_up();
  endtask

  task automatic sc_control(input bit scrub, input int threshold = 0);
    ecc_set_ctrl(1, scrub, threshold);
  endtask

  task automatic sc_reg(input logic [11:0] addr, output logic [31:0] value);
    u_apb.read_ok(addr, value);
  endtask

  // lines with random data and fresh check bits, written behind the block's back
  function automatic void sc_prefill(input eph_burst_addr_t base, input int size);
    for (int i = 0; i < size; i++) begin
      eph_burst_addr_t b = base + eph_burst_addr_t'(i);
      sc_data[b] = random_line();
      ecc_plant(b, sc_data[b]);
    end
  endfunction

  function automatic ecc_line_t sc_encoded(input logic [LineBits-1:0] data);
    return eph_ecc_ref_pkg::ecc_ref_encode_line(data);
  endfunction

  // syndrome of a flipped data bit (0 to 31) or check bit (32 to 39)
  function automatic logic [7:0] sc_syndrome(input int position);
    return position < 32 ? eph_ecc_ref_pkg::RefEccColumns[position] : 8'(1) << (position - 32);
  endfunction

  function automatic logic [39:0] sc_beat(input ecc_line_t line, input int beat);
    return line[40*beat+:40];
  endfunction

  // codewords of a line whose syndrome is not zero
  function automatic int sc_dirty(input eph_burst_addr_t b);
    ecc_line_t line = ecc_stored(b);
    int dirty = 0;
    for (int beat = 0; beat < 16; beat++) if (eph_ecc_ref_pkg::ecc_ref_syndrome(sc_beat(line, beat)) != 0) dirty++;
    return dirty;
  endfunction

  // burst address of a device log entry
  function automatic eph_burst_addr_t sc_log_line(input int index);
    cmd_log_t entry = u_phy.u_device.log[index];
    return burst_of(entry.bg, entry.bank, entry.row, entry.col, cfg_hash);
  endfunction

  function automatic bit sc_in_range(input eph_burst_addr_t b, input eph_burst_addr_t base, input int size);
    return b >= base && longint'(b) < longint'(base) + longint'(size);
  endfunction

  function automatic int sc_count(input longint from_clock, input eph_cmd_e cmd, input eph_burst_addr_t b);
    int n = 0;
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t >= from_clock && entry.cmd == cmd && sc_log_line(i) == b) n++;
    end
    return n;
  endfunction

  // DRAM clock of the first command of a kind to a line from a clock on, or -1
  function automatic longint sc_first(input longint from_clock, input eph_cmd_e cmd, input eph_burst_addr_t b);
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t >= from_clock && entry.cmd == cmd && sc_log_line(i) == b) return entry.t;
    end
    return -1;
  endfunction

  // lines read in a range, in RD order, with their DRAM clocks
  function automatic void sc_range_reads(input longint from_clock, input eph_burst_addr_t base, input int size,
                                         output eph_burst_addr_t lines[$], output longint clocks[$]);
    lines.delete();
    clocks.delete();
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t < from_clock || entry.cmd != CmdRd) continue;
      if (!sc_in_range(sc_log_line(i), base, size)) continue;
      lines.push_back(sc_log_line(i));
      clocks.push_back(entry.t);
    end
  endfunction

  // the walk visits line after line and wraps to the base; returns the reads checked
  function automatic int sc_check_walk(input longint from_clock, input eph_burst_addr_t first, input string what);
    eph_burst_addr_t lines[$];
    longint clocks[$];
    eph_burst_addr_t expected = first;
    int wrong = 0;
    sc_range_reads(from_clock, sc_base, sc_size, lines, clocks);
    foreach (lines[i]) begin
      if (lines[i] != expected) begin
        wrong++;
        if (wrong <= 3)
          tb_error($sformatf("%s: scrub read %0d at clock %0d is line %07h, the walk expects %07h", what, i,
                             clocks[i], lines[i], expected));
        expected = lines[i];
      end
      expected = (longint'(expected) + 1 >= longint'(sc_base) + longint'(sc_size)) ? sc_base : expected + 1;
    end
    ecc_checks++;
    return lines.size();
  endfunction

  // waits for a RD of the line from a clock on; returns its clock, or -1
  task automatic sc_wait_read(input eph_burst_addr_t b, input longint from_clock, input int timeout,
                              output longint clock);
    int scanned = 0;
    longint start = cycle;
    clock = -1;
    while (cycle - start <= timeout) begin
      while (scanned < u_phy.u_device.log.size()) begin
        cmd_log_t entry = u_phy.u_device.log[scanned];
        if (entry.t >= from_clock && entry.cmd == CmdRd && sc_log_line(scanned) == b) begin
          clock = entry.t;
          return;
        end
        scanned++;
      end
      @(posedge clk);
    end
    tb_error($sformatf("%s: no RD of line %07h within %0d cycles", test_name, b, timeout));
  endtask

  task automatic sc_wait_passes(input int passes, input int timeout);
    logic [31:0] value;
    longint start = cycle;
    do begin
      sc_reg(RegScrubPasses, value);
      if (value >= passes) return;
      wait_cycles(32);
    end while (cycle - start <= timeout);
    tb_error($sformatf("%s: SCRUB_PASSES %0d, still below %0d after %0d cycles", test_name, value, passes,
                       timeout));
  endtask

  // SCRUB_PASSES counts on across LOAD_TIMING and the enable, so a new walk waits for a pass more
  task automatic sc_wait_next_pass(input int timeout);
    logic [31:0] value;
    sc_reg(RegScrubPasses, value);
    sc_wait_passes(int'(value) + 1, timeout);
  endtask

  task automatic sc_wait_position(input eph_burst_addr_t b, input int timeout);
    logic [31:0] value;
    longint start = cycle;
    do begin
      sc_reg(RegScrubPos, value);
      if (value == 32'(b)) return;
    end while (cycle - start <= timeout);
    tb_error($sformatf("%s: SCRUB_POS never read %07h within %0d cycles", test_name, b, timeout));
  endtask

  // enable cleared, then the outstanding line and any write-back are allowed to end
  task automatic sc_stop(input int threshold = 0);
    logic [31:0] status;
    logic [31:0] state;
    longint start = cycle;
    sc_control(0, threshold);
    do begin
      sc_reg(RegEccStatus, status);
      u_apb.read_ok(RegState, state);
    end while (((status & EccStatusScrubBusy) != 0 || (state & StateWritesBusy) != 0) && cycle - start < 20000);
    ecc_expect((status & EccStatusScrubBusy) == 0, "ECC_STATUS.scrub_busy still set 20000 cycles after the enable was cleared");
    wait_cycles(sc_wait + 200);
  endtask

  typedef struct {
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] status;
    logic [31:0] position;
    logic [31:0] passes;
  } sc_regs_t;

  task automatic sc_read_regs(output sc_regs_t regs);
    sc_reg(RegEccCorrected, regs.corrected);
    sc_reg(RegEccUncorrectable, regs.uncorrectable);
    sc_reg(RegEccStatus, regs.status);
    sc_reg(RegScrubPos, regs.position);
    sc_reg(RegScrubPasses, regs.passes);
    $display("%s: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d ECC_STATUS %08h SCRUB_POS %07h SCRUB_PASSES %0d", test_name,
             regs.corrected, regs.uncorrectable, regs.status, regs.position, regs.passes);
  endtask

  // every SCRUB_POS sample lies in the range
  task automatic sc_sample_positions(input int samples, input int spacing, output int outside);
    logic [31:0] value;
    outside = 0;
    repeat (samples) begin
      sc_reg(RegScrubPos, value);
      if (!sc_in_range(eph_burst_addr_t'(value), sc_base, sc_size)) outside++;
      wait_cycles(spacing);
    end
  endtask

  // a single-bit error in a data bit and one in a check bit are written back corrected
  task automatic test_scrub_correct();
    sc_regs_t regs;
    eph_burst_addr_t data_line;
    eph_burst_addr_t check_line;
    longint start;
    int reads;
    int outside;

    set_watchdog(200_000);
    sc_bring_up(ScBase, 16);
    sc_prefill(ScBase, 16);
    data_line = ScBase + 5;
    check_line = ScBase + 11;
    ecc_flip(data_line, 6, 13);
    ecc_flip(check_line, 15, 34);
    u_apb.write_ok(RegIrqEnable, IrqEccCorrected);

    // no line has started since reset, then the walk's first line is the base
    sc_reg(RegScrubPos, regs.position);
    ecc_expect(regs.position == 0, $sformatf("SCRUB_POS %07h before the first line, expected 0", regs.position));
    start = 4 * cycle;
    sc_control(1, 2);
    sc_wait_position(ScBase, 1000);
    sc_sample_positions(40, 50, outside);
    ecc_expect(outside == 0, $sformatf("%0d SCRUB_POS samples outside the range", outside));
    sc_wait_passes(2, 40_000);
    sc_stop(2);
    sc_read_regs(regs);

    foreach (sc_data[b]) ecc_expect_stored(b, sc_encoded(sc_data[b]), "after the pass");
    ecc_expect(sc_count(start, CmdWr, data_line) == 1,
              $sformatf("%0d write-backs of the line with the data bit error", sc_count(start, CmdWr, data_line)));
    ecc_expect(sc_count(start, CmdWr, check_line) == 1,
              $sformatf("%0d write-backs of the line with the check bit error", sc_count(start, CmdWr, check_line)));
    foreach (sc_data[b])
      if (b != data_line && b != check_line)
        ecc_expect(sc_count(start, CmdWr, b) == 0, $sformatf("clean line %07h written", b));

    reads = sc_check_walk(start, ScBase, "scrub pass");
    ecc_expect(regs.corrected == 2, $sformatf("ECC_CORRECTED %0d, expected 2", regs.corrected));
    ecc_expect(regs.uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d, expected 0", regs.uncorrectable));
    ecc_expect_log(0, data_line, 6, sc_syndrome(13), EccSourceScrub, 0, "scrub pass");
    ecc_expect_log_empty(1, "scrub pass");
    ecc_expect(regs.passes == 32'(reads / sc_size),
              $sformatf("SCRUB_PASSES %0d after %0d line reads of a %0d-line range", regs.passes, reads, sc_size));
    ecc_expect(sc_in_range(eph_burst_addr_t'(regs.position), sc_base, sc_size),
              $sformatf("SCRUB_POS %07h outside the range", regs.position));

    ecc_expect(irq, "irq low with ECC_CORRECTED enabled after the threshold was reached");
    ecc_expect_irq(IrqEccCorrected, IrqEccCorrected, "ECC_CORRECTED at the threshold of 2");
    wait_cycles(2);
    ecc_expect(!irq, "irq still high after the ECC_CORRECTED bit was cleared");

    // the counters clear together
    u_apb.write_ok(RegCounterClear, 32'd1);
    sc_read_regs(regs);
    ecc_expect(regs.corrected == 0 && regs.passes == 0, "ECC_CORRECTED or SCRUB_PASSES not cleared by COUNTER_CLEAR");
  endtask

  // uncorrectable and poisoned codewords are counted and logged and never written back
  task automatic test_scrub_uncorrectable();
    sc_regs_t regs;
    eph_burst_addr_t poison_line = ScBase + 2;
    eph_burst_addr_t double_line = ScBase + 7;
    eph_burst_addr_t mixed_line = ScBase + 12;
    ecc_line_t poison_stored;
    ecc_line_t double_stored;
    ecc_line_t mixed_expected;
    logic [31:0] mixed_data;
    longint start;
    int reads;
    int flagged;
    logic [31:0] reason;

    set_watchdog(200_000);
    sc_bring_up(ScBase, 16);
    sc_prefill(ScBase, 16);
    u_apb.write_ok(RegIrqEnable, IrqEccUncorrectable);

    ecc_poison(poison_line, 9);
    poison_stored = ecc_stored(poison_line);
    ecc_flip(double_line, 4, 3, 17);
    double_stored = ecc_stored(double_line);

    // beat 1 corrected, beat 10 written back poisoned with its data as read
    ecc_flip(mixed_line, 1, 30);
    ecc_flip(mixed_line, 10, 0, 1);
    mixed_expected = sc_encoded(sc_data[mixed_line]);
    mixed_data = sc_data[mixed_line][32*10+:32] ^ 32'h3;
    mixed_expected[40*10+:40] = ecc_line_t'(eph_ecc_ref_pkg::ecc_ref_poison(mixed_data));

    start = 4 * cycle;
    sc_control(1);
    sc_wait_passes(2, 40_000);
    sc_stop();
    sc_read_regs(regs);

    ecc_expect_stored(poison_line, poison_stored, "poisoned line");
    ecc_expect_stored(double_line, double_stored, "double-error line");
    ecc_expect_stored(mixed_line, mixed_expected, "line with a correctable and an uncorrectable codeword");
    ecc_expect(sc_count(start, CmdWr, poison_line) == 0, "poisoned line written back");
    ecc_expect(sc_count(start, CmdWr, double_line) == 0, "double-error line written back");
    ecc_expect(sc_count(start, CmdWr, mixed_line) == 1,
              $sformatf("%0d write-backs of the mixed line, expected 1", sc_count(start, CmdWr, mixed_line)));
    foreach (sc_data[b])
      if (b != poison_line && b != double_line && b != mixed_line)
        ecc_expect_stored(b, sc_encoded(sc_data[b]), "clean line");

    // every read of the three lines finds one flagged codeword
    reads = sc_check_walk(start, ScBase, "scrub pass");
    flagged = sc_count(start, CmdRd, poison_line) + sc_count(start, CmdRd, double_line) +
              sc_count(start, CmdRd, mixed_line);
    ecc_expect(regs.uncorrectable == 32'(flagged),
              $sformatf("ECC_UNCORRECTABLE %0d, %0d reads of the three lines each found one", regs.uncorrectable,
                        flagged));
    ecc_expect(regs.corrected == 1, $sformatf("ECC_CORRECTED %0d, expected 1", regs.corrected));
    ecc_expect_log(1, poison_line, 9, eph_ecc_ref_pkg::RefEccPoison, EccSourceScrub, 1, "scrub pass");
    ecc_expect_log(0, mixed_line, 1, sc_syndrome(30), EccSourceScrub, 0, "scrub pass");
    ecc_expect(regs.passes == 32'(reads / sc_size), $sformatf("SCRUB_PASSES %0d after %0d line reads", regs.passes,
                                                            reads));
    ecc_expect(irq, "irq low with ECC_UNCORRECTABLE enabled after the log took a codeword");
    ecc_expect_irq(IrqEccUncorrectable, IrqEccUncorrectable, "uncorrectable log taken");

    // a cleared log takes the next one found, here the double error
    u_apb.write_ok(RegEccLogClear, EccLogClearUncorrectable);
    ecc_expect_log_empty(1, "after ECC_LOG_CLEAR");
    ecc_expect_log(0, mixed_line, 1, sc_syndrome(30), EccSourceScrub, 0, "after clearing the uncorrectable log");
    start = 4 * cycle;
    sc_load(ScBase + 5, 4, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    sc_control(1);
    sc_wait_next_pass(20_000);
    sc_stop();
    sc_read_regs(regs);
    ecc_expect_log(1, double_line, 4, sc_syndrome(3) ^ sc_syndrome(17), EccSourceScrub, 0,
                   "pass of a smaller range");
  endtask

  // Starts the host's full-line write a few cycles after the scrub's RD of the line is seen, so that it
  // is inserted while the read data is on its way back. Returns the RD clock.
  task automatic sc_write_after_read(input eph_burst_addr_t b, input logic [LineBits-1:0] line, input int delay,
                                     output longint read_clock, output eph_axi_txn t);
    sc_wait_read(b, 4 * cycle, 20_000, read_clock);
    wait_cycles(delay);
    start_line_write(2, b, line, '1, t);
    wait_done(t, 5000);
  endtask

  // a host write inserted after the scrub read drops the write-back, and DRAM holds the host's line
  task automatic test_scrub_drop_host();
    sc_regs_t regs;
    eph_burst_addr_t lines[3] = '{ScBase + 1, ScBase + 4, ScBase + 6};
    int delays[3] = '{0, 1, 3};
    logic [LineBits-1:0] host_line[3];

    set_watchdog(200_000);
    sc_bring_up(ScBase, 8);
    sc_prefill(ScBase, 8);

    // one line a run, each walk starting at the base
    foreach (lines[i]) begin
      longint read_clock;
      eph_axi_txn t;
      ecc_flip(lines[i], 5 * i, 7 * i + 3);
      host_line[i] = random_line();
      sc_control(1);
      sc_write_after_read(lines[i], host_line[i], delays[i], read_clock, t);
      ecc_expect(t.bresp == RespOkay, $sformatf("host write to line %07h answered %0d", lines[i], t.bresp));
      sc_stop();

      // a write-back that went ahead of the host write would show as a second WR after the RD
      $display("%s: line %07h read at clock %0d, AW accepted at cycle %0d, %0d WR after the read", test_name,
               lines[i], read_clock, t.accept_cycle, sc_count(read_clock, CmdWr, lines[i]));
      ecc_expect(sc_count(read_clock, CmdWr, lines[i]) == 1,
                $sformatf("line %07h has %0d WR after the scrub read, the host write alone expected", lines[i],
                          sc_count(read_clock, CmdWr, lines[i])));
      ecc_expect_stored(lines[i], sc_encoded(host_line[i]), "line written by the host after the scrub read");
    end

    sc_read_regs(regs);
    ecc_expect(regs.corrected == 3, $sformatf("ECC_CORRECTED %0d, each of the 3 scrub reads found one correctable codeword",
                                             regs.corrected));
    ecc_expect_log(0, lines[0], 0, sc_syndrome(3), EccSourceScrub, 0, "dropped write-backs");
    foreach (sc_data[b])
      if (b != lines[0] && b != lines[1] && b != lines[2]) ecc_expect_stored(b, sc_encoded(sc_data[b]), "clean line");
  endtask

  // a line with an unissued write is skipped, and the walk moves on
  task automatic test_scrub_skip_unissued();
    eph_burst_addr_t held = ScBase;
    logic [LineBits-1:0] host_line = random_line();
    logic [31:0] position;
    eph_axi_txn t;
    longint start;
    longint host_wr;
    longint first_read;

    set_watchdog(200_000);
    // a PHY update limit below the preparation stops the scheduler at the request
    cfg_policy.phyupd_limit = 12'd100;
    sc_bring_up(ScBase, 4);
    sc_prefill(ScBase, 4);
    ecc_flip(held, 2, 9);

    hold_scheduler();
    start_line_write(1, held, host_line, '1, t);
    wait_done(t, 2000);
    start = 4 * cycle;
    sc_control(1);
    wait_cycles(60);
    sc_reg(RegScrubPos, position);
    ecc_expect(position == 32'(held + 1), $sformatf("SCRUB_POS %07h with the first line's write unissued, expected %07h",
                                                  position, held + 1));
    release_scheduler();

    sc_wait_passes(2, 40_000);
    sc_stop();
    host_wr = sc_first(start, CmdWr, held);
    first_read = sc_first(start, CmdRd, held);
    ecc_expect(host_wr >= 0, "host write never issued");
    ecc_expect(first_read > host_wr, $sformatf("line read by the scrub at clock %0d, its write issued at %0d", first_read,
                                              host_wr));
    ecc_expect(sc_count(start, CmdWr, held) == 1, "line with the unissued write written twice");
    void'(sc_check_walk(start, held + 1, "walk after the skipped line"));
    ecc_expect_stored(held, sc_encoded(host_line), "skipped line");
    for (int i = 1; i < 4; i++) ecc_expect_stored(ScBase + i, sc_encoded(sc_data[ScBase+i]), "scrubbed line");
  endtask

  // Scrub over the trace buffer while capture wraps it. Flips are planted only while a full pass still
  // follows, so each is gone by the end: written back, or overwritten by capture.
  task automatic test_scrub_capture_wrap();
    eph_ref_pkg::eph_ref_capture capture;
    // the buffer spans two bank indexes, so the scrub is not always in capture's next index
    eph_buffer_cfg_t buffer = cap_buffer(64'h180, 256, 0, 300);
    bit planted[eph_burst_addr_t];
    sc_regs_t regs;
    logic [31:0] passes;
    longint start;
    int dirty = 0;

    set_watchdog(1_500_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(eph_burst_addr_t'(buffer.base), int'(buffer.size), 16, 32);
    cap_bring_up(buffer);
    sc_prefill(eph_burst_addr_t'(buffer.base), int'(buffer.size));
    cap_configure_streams(48);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    start = 4 * cycle;
    sc_control(1);

    // flips in distinct lines for the first pass
    sc_reg(RegScrubPasses, passes);
    while (passes < 1 && cycle * 4 - start < 4 * 400_000) begin
      eph_burst_addr_t b;
      do b = eph_burst_addr_t'(buffer.base) + eph_burst_addr_t'($urandom_range(int'(buffer.size) - 1));
      while (planted.exists(b) && planted.num() < int'(buffer.size));
      planted[b] = 1;
      ecc_flip(b, $urandom_range(15), $urandom_range(39));
      wait_cycles(150);
      sc_reg(RegScrubPasses, passes);
    end
    sc_wait_passes(3, 400_000);

    u_streams.trigger_next[2] = 1;
    cap_wait_state(3'(CapDone), 100_000);
    cap_quiesce();
    sc_stop();
    sc_read_regs(regs);

    capture = cap_finish();
    cap_expect(capture.stored > 2 * longint'(buffer.size), "buffer did not wrap");
    cap_expect_no_loss();
    cap_expect_no_markers(capture);
    cap_check_capture(capture);

    for (int i = 0; i < int'(buffer.size); i++) begin
      ecc_line_t line = ecc_stored(eph_burst_addr_t'(buffer.base) + i);
      for (int beat = 0; beat < 16; beat++)
        if (eph_ecc_ref_pkg::ecc_ref_syndrome(sc_beat(line, beat)) != 0) dirty++;
    end
    ecc_expect(dirty == 0, $sformatf("%0d stored codewords of the buffer not clean at the end", dirty));
    ecc_expect(regs.uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d with single flips only", regs.uncorrectable));
    ecc_expect(regs.corrected <= 32'(planted.num()),
              $sformatf("ECC_CORRECTED %0d above the %0d flips planted", regs.corrected, planted.num()));
    $display("%s: %0d flips planted, %0d corrected, %0d scrub passes, %0d records stored", test_name, planted.num(),
             regs.corrected, regs.passes, capture.stored);
  endtask

  // a line outstanding when the enable is cleared runs to its end, and the next starts at the base
  task automatic test_scrub_enable_clear();
    eph_burst_addr_t outstanding = ScBase + 3;
    longint cleared;
    longint enabled;
    longint read_clock;
    eph_burst_addr_t lines[$];
    longint clocks[$];
    logic [31:0] control;

    set_watchdog(200_000);
    sc_bring_up(ScBase, 8, 16, 600);
    sc_prefill(ScBase, 8);
    ecc_flip(outstanding, 7, 36);
    sc_control(1);
    sc_wait_position(outstanding, 20_000);
    cleared = 4 * cycle;
    sc_control(0);
    sc_reg(RegEccCtrl, control);
    ecc_expect(control == 32'h1, $sformatf("ECC_CTRL %08h after clearing scrub_enable", control));

    wait_cycles(3 * sc_wait + 1000);
    read_clock = sc_first(cleared, CmdRd, outstanding);
    ecc_expect(read_clock >= 0, "outstanding line not read after the enable was cleared");
    ecc_expect(sc_count(cleared, CmdWr, outstanding) == 1, "outstanding line's write-back missing");
    ecc_expect_stored(outstanding, sc_encoded(sc_data[outstanding]), "outstanding line");
    sc_range_reads(cleared, ScBase, 8, lines, clocks);
    ecc_expect(lines.size() == 1, $sformatf("%0d lines read after the enable was cleared, only the outstanding one expected",
                                           lines.size()));

    enabled = 4 * cycle;
    sc_control(1);
    sc_wait_passes(1, 40_000);
    sc_stop();
    sc_range_reads(enabled, ScBase, 8, lines, clocks);
    ecc_expect(lines.size() > 0 && lines[0] == ScBase,
              $sformatf("first line after the enable was set again is %07h, the base is %07h",
                        lines.size() > 0 ? lines[0] : '1, ScBase));
    void'(sc_check_walk(enabled, ScBase, "walk after the enable was set again"));
  endtask

  // Holds the scheduler in mid-walk and returns the line left outstanding, whose read cannot issue
  // until release_scheduler. Lines take a few tens of cycles on an idle block, far less than the
  // APB writes of a LOAD_TIMING, so only a hold keeps one outstanding across the command.
  task automatic sc_hold_line(output eph_burst_addr_t line);
    logic [31:0] status;
    logic [31:0] position;
    longint held;
    hold_scheduler();
    held = 4 * cycle;
    wait_cycles(60);
    sc_reg(RegEccStatus, status);
    sc_reg(RegScrubPos, position);
    line = eph_burst_addr_t'(position);
    ecc_expect((status & EccStatusScrubBusy) != 0, "no scrub line outstanding with the scheduler held");
    ecc_expect(sc_first(held, CmdRd, line) < 0, $sformatf("line %07h read with the scheduler held", line));
  endtask

  // LOAD_TIMING with a line outstanding: the line ends with its write-back, and the next is the new base
  task automatic test_scrub_load_timing();
    eph_burst_addr_t outstanding;
    logic [31:0] reason;
    longint loaded;
    eph_burst_addr_t lines[$];
    longint clocks[$];

    set_watchdog(300_000);
    // a PHY update limit below the preparation stops the scheduler at the request
    cfg_policy.phyupd_limit = 12'd100;
    sc_bring_up(ScBase, 8, 16, 600);
    sc_prefill(ScBase, 8);
    sc_prefill(ScOtherBase, 8);

    // a new range, with a correctable codeword in the outstanding line
    sc_control(1);
    sc_wait_position(ScBase + 3, 20_000);
    sc_hold_line(outstanding);
    ecc_flip(outstanding, 12, 31);
    loaded = 4 * cycle;
    sc_load(ScOtherBase, 8, 16, 600, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING with a scrub line outstanding refused, reason %0d", reason));
    release_scheduler();
    wait_cycles(3 * sc_wait + 1000);
    ecc_expect(sc_first(loaded, CmdRd, outstanding) >= 0, "outstanding line not read after LOAD_TIMING");
    ecc_expect(sc_count(loaded, CmdWr, outstanding) == 1, "outstanding line's write-back missing after LOAD_TIMING");
    ecc_expect_stored(outstanding, sc_encoded(sc_data[outstanding]), "outstanding line");
    sc_range_reads(loaded, ScBase, 8, lines, clocks);
    ecc_expect(lines.size() == 1, $sformatf("%0d lines of the old range read after LOAD_TIMING", lines.size()));
    void'(sc_check_walk(loaded, ScOtherBase, "walk of the new range"));

    // the same range again restarts at its base
    sc_wait_position(ScOtherBase + 4, 20_000);
    sc_hold_line(outstanding);
    loaded = 4 * cycle;
    sc_load(ScOtherBase, 8, 16, 600, reason);
    ecc_expect(reason == ErrNone, $sformatf("second LOAD_TIMING refused, reason %0d", reason));
    release_scheduler();
    sc_wait_next_pass(40_000);
    sc_stop();
    sc_range_reads(loaded, ScOtherBase, 8, lines, clocks);
    ecc_expect(lines.size() >= 2 && lines[0] == outstanding && lines[1] == ScOtherBase,
              $sformatf("after LOAD_TIMING of the same range the reads are %p, expected %07h then the base",
                        lines, outstanding));
  endtask

  // an enable written before init is kept, and the first line starts once INIT_DONE is set
  task automatic test_scrub_before_init();
    logic [31:0] reason;
    logic [31:0] state = '0;
    logic [31:0] control;
    int commands;
    longint init_start;
    longint read_clock;

    set_watchdog(200_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_prefill(ScBase, 8);
    for (int polls = 0; polls < 1000 && (state & StatePhyReady) == 0; polls++) u_apb.read_ok(RegState, state);
    sc_load(ScBase, 8, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    sc_control(1);
    commands = u_phy.u_device.log.size();
    wait_cycles(3000);
    sc_reg(RegEccCtrl, control);
    ecc_expect(control == 32'h3, $sformatf("ECC_CTRL %08h before init, enable written", control));
    ecc_expect(u_phy.u_device.log.size() == commands,
              $sformatf("%0d commands before RUN_INIT with scrubbing enabled", u_phy.u_device.log.size() - commands));

    init_start = 4 * cycle;
    run_init(reason);
    ecc_expect(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
    sc_wait_read(ScBase, init_start, 5000, read_clock);
    sc_reg(RegEccCtrl, control);
    ecc_expect(control == 32'h3, $sformatf("ECC_CTRL %08h after init", control));
    sc_wait_passes(1, 20_000);
    sc_stop();
    void'(sc_check_walk(init_start, ScBase, "first pass after init"));
  endtask

  // lines run on an idle block until power-down entry, none in power-down, and resume on wake
  task automatic test_scrub_power();
    eph_burst_addr_t lines[$];
    longint clocks[$];
    longint start;
    longint pde;
    longint pdx;
    longint second_pde;
    logic [31:0] position[2];
    eph_axi_txn t;
    int before_entry = 0;
    int after_wake = 0;
    int unsigned exits;
    bit asleep;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 64, 16, 32, 1500);
    sc_prefill(ScBase, 64);
    for (int i = 0; i < 64; i += 9) ecc_flip(ScBase + i, i % 16, (5 * i) % 40);
    sc_prefill(ScOtherBase, 1);

    start = 4 * cycle;
    sc_control(1);
    pw_wait_entry(0, 20_000, pde);
    sc_range_reads(start, ScBase, 64, lines, clocks);
    foreach (clocks[i]) if (clocks[i] < pde) before_entry++;
    $display("%s: PDE at clock %0d, %0d cycles after the enable, %0d lines read before it", test_name, pde,
             pde / 4 - start / 4, before_entry);
    ecc_expect(before_entry > 0, "no scrub line ran before power-down entry");
    ecc_expect(pde / 4 - start / 4 <= 1500 + 3 * sc_wait + 400,
              $sformatf("PDE %0d cycles after the enable with idle_pd 1500, the scrub kept the block awake",
                        pde / 4 - start / 4));

    // stopped in power-down, unless a refresh wake came between the samples
    exits = u_phy.u_device.count_pdx;
    sc_reg(RegScrubPos, position[0]);
    wait_cycles(800);
    sc_reg(RegScrubPos, position[1]);
    if (u_phy.u_device.count_pdx == exits) begin
      ecc_expect(u_phy.u_device.power_down, "left power-down with only the scrub enabled");
      ecc_expect(position[0] == position[1], $sformatf("SCRUB_POS moved in power-down, %07h to %07h", position[0],
                                                      position[1]));
    end else $display("%s: a refresh wake came between the SCRUB_POS samples", test_name);

    // a host read wakes the bus, and the walk goes on where it stopped
    asleep = u_phy.u_device.power_down;
    pw_read(ScOtherBase, "read that wakes the bus", t);
    pdx = pw_last(CmdPdx);
    $display("%s: wake read latency %0d cycles", test_name, pw_latency(t));
    if (asleep)
      ecc_expect(pw_latency(t) <= pw_pd_bound() + 1,
                $sformatf("read accepted in power-down took %0d cycles, bound %0d on the ECC build", pw_latency(t),
                          pw_pd_bound() + 1));
    pw_wait_entry(0, 20_000, second_pde);
    sc_range_reads(start, ScBase, 64, lines, clocks);
    foreach (clocks[i]) if (clocks[i] > pdx && clocks[i] < second_pde) after_wake++;
    ecc_expect(after_wake > 0, "no scrub line after the wake");
    void'(sc_check_walk(start, ScBase, "walk across power-down"));
    sc_stop();
    pw_check_counters("after the scrub");
  endtask

  // Holds the scheduler from the scrub RD of the line, so that its write-back waits in the queue
  task automatic sc_hold_after_read(input eph_burst_addr_t b, output longint read_clock);
    logic [31:0] state;
    int waited;
    int polls = 0;
    sc_wait_read(b, 4 * cycle, 20_000, read_clock);
    u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while ((state & StateWritesBusy) == 0 && polls < 100);
    ecc_expect((state & StateWritesBusy) != 0, $sformatf("no write-back queued for line %07h after its scrub read", b));
  endtask

  // a host read looked up behind the queued write-back, checked against the codewords found
  task automatic sc_read_behind_writeback(input eph_burst_addr_t b, input logic [1:0] expected_resp[2],
                                          input logic [LineBits-1:0] expected_data);
    longint read_clock;
    eph_axi_txn t;

    sc_hold_after_read(b, read_clock);
    t = u_axi.new_read(5, byte_of(b), 1);
    u_axi.start_read(t);
    wait_accepted(t);
    wait_cycles(40);
    ecc_expect(sc_count(read_clock, CmdWr, b) == 0, $sformatf("line %07h written before the host read was looked up", b));
    release_scheduler();
    wait_done(t, 5000);
    wait_cycles(200);

    ecc_expect(sc_count(read_clock, CmdWr, b) == 1, $sformatf("%0d write-backs of line %07h", sc_count(read_clock, CmdWr, b),
                                                             b));
    ecc_expect(t.resp.size() == 2 && t.resp[0] == expected_resp[0] && t.resp[1] == expected_resp[1],
              $sformatf("host read of line %07h behind the write-back answered %p, expected %p", b, t.resp,
                        expected_resp));
    ecc_expect(read_line_of(t) === expected_data,
              $sformatf("host read of line %07h behind the write-back returned\n  %0128x\n  expected\n  %0128x", b,
                        read_line_of(t), expected_data));
  endtask

  // a host read while the scrub write-back of its line is queued reads DRAM and gets the same answer
  task automatic test_scrub_read_writeback();
    eph_burst_addr_t single_line = ScBase + 1;
    eph_burst_addr_t mixed_line = ScBase + 2;
    eph_burst_addr_t write_line = ScBase + 3;
    logic [LineBits-1:0] host_line = random_line();
    longint read_clock;
    eph_axi_txn t;
    logic [LineBits-1:0] mixed_data;
    ecc_line_t mixed_expected;
    logic [31:0] host_reads;

    set_watchdog(200_000);
    cfg_policy.phyupd_limit = 12'd100;
    sc_bring_up(ScBase, 4);
    sc_prefill(ScBase, 4);

    ecc_flip(single_line, 3, 7);
    sc_control(1);
    sc_read_behind_writeback(single_line, '{RespOkay, RespOkay}, sc_data[single_line]);
    sc_stop();
    ecc_expect_stored(single_line, sc_encoded(sc_data[single_line]), "line with a single error");

    // beat 3 correctable in the first R beat, beat 12 uncorrectable in the second
    ecc_flip(mixed_line, 3, 7);
    ecc_flip(mixed_line, 12, 2, 9);
    mixed_data = sc_data[mixed_line];
    mixed_data[32*12+:32] ^= 32'h204;
    mixed_expected = sc_encoded(sc_data[mixed_line]);
    mixed_expected[40*12+:40] = ecc_line_t'(eph_ecc_ref_pkg::ecc_ref_poison(mixed_data[32*12+:32]));
    sc_control(1);
    sc_read_behind_writeback(mixed_line, '{RespOkay, RespSlverr},
                             {mixed_data[511:256], sc_data[mixed_line][255:0]});
    sc_stop();
    ecc_expect_stored(mixed_line, mixed_expected, "line with a single and a double error");
    u_apb.read_ok(RegHostReads, host_reads);
    ecc_expect(host_reads == 1, $sformatf("HOST_READS %0d, the read with a SLVERR beat is not counted", host_reads));

    // a host write behind the queued write-back issues after it
    ecc_flip(write_line, 9, 33);
    sc_control(1);
    sc_hold_after_read(write_line, read_clock);
    start_line_write(6, write_line, host_line, '1, t);
    wait_done(t, 2000);
    release_scheduler();
    sc_stop();
    ecc_expect(sc_count(read_clock, CmdWr, write_line) == 2,
              $sformatf("%0d WR of the line after its scrub read, the write-back and the host write expected",
                        sc_count(read_clock, CmdWr, write_line)));
    ecc_expect_stored(write_line, sc_encoded(host_line), "line written by the host behind the write-back");
  endtask

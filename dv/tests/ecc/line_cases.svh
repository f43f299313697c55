  // lines of a capture that hold a record, oldest first
  function automatic void lc_record_lines(input eph_ref_pkg::eph_ref_capture capture, output eph_burst_addr_t lines[$]);
    bit seen[eph_burst_addr_t];
    lines.delete();
    for (longint i = capture.oldest_index(); i < capture.stored; i++) begin
      eph_burst_addr_t b = eph_burst_addr_t'(longint'(capture.addr(i)) >> 6);
      if (seen.exists(b)) continue;
      seen[b] = 1;
      lines.push_back(b);
    end
  endfunction

  // Captures that stop on an odd count over lines never written, one before and one after a wrap.
  // The final line is written whole with valid check bits, no read-modify-write runs, and the upload
  // of every stored record comes back OKAY with nothing counted.
  task automatic test_ecc_final_half_upload();
    int odd_seen[2] = '{0, 0};
    int rounds = 0;
    eph_buffer_cfg_t buffer = cap_buffer(64'h500, 64, 0, 0);

    set_watchdog(2_500_000);
    u_phy.u_device.untouched_codewords = 0;
    cap_bring_up(buffer);
    ecc_set_ctrl(1);
    ecc_clear_logs();
    cap_configure_streams(48);

    while (rounds < 16 && (odd_seen[0] == 0 || odd_seen[1] == 0)) begin
      eph_ref_pkg::eph_ref_capture capture;
      eph_burst_addr_t lines[$];
      ecc_counts_t start;
      longint armed_records;
      logic [31:0] reason;
      bit wrap = odd_seen[0] != 0 ? 1'b1 : odd_seen[1] != 0 ? 1'b0 : rounds[0];
      int dirty = 0;

      // a fresh stretch of never-written lines each round
      buffer = cap_buffer(64'h500 + 64'h80 * rounds, wrap ? 16 : 64, 0,
                          wrap ? 20 + $urandom_range(10) : 40 + $urandom_range(20));
      cap_load(buffer, reason);
      cap_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
      ecc_counts(start);
      cap_arm_ok();
      wait_cycles(8);
      u_streams.start();
      armed_records = u_streams.records_driven;
      while (u_streams.records_driven - armed_records < 20 + $urandom_range(10)) @(u_streams.record_driven);
      u_streams.trigger_next[$urandom_range(7)] = 1;
      cap_wait_state(3'(CapDone), 100_000);
      cap_quiesce();
      capture = cap_finish();
      cap_expect_no_loss();
      cap_check_capture(capture);
      $display("%s: round %0d, %0d records stored in %0d bursts, oldest index %0d", test_name, rounds,
               capture.stored, capture.slots() / 2, capture.oldest_index());

      // the stored codewords of every line that holds a record
      lc_record_lines(capture, lines);
      foreach (lines[i]) dirty += sc_dirty(lines[i]);
      ecc_expect(dirty == 0, $sformatf("round %0d: %0d codewords of the captured lines not valid", rounds, dirty));
      if (capture.stored % 2 != 0) begin
        eph_burst_addr_t final_line = eph_burst_addr_t'(longint'(capture.addr(capture.stored - 1)) >> 6);
        ecc_expect(dram_read_line(final_line)[511:256] == '0,
                   $sformatf("round %0d: second half of the final line %07h not zero", rounds, final_line));
      end
      ecc_expect_steps(start, 0, 0, 0, 0, $sformatf("capture of round %0d", rounds));

      // the upload
      foreach (lines[i]) begin
        eph_axi_txn t;
        ecc_read(lines[i], t);
        ecc_check_read(t, dram_read_line(lines[i]), RespOkay, RespOkay,
                       $sformatf("round %0d upload of line %07h", rounds, lines[i]));
      end
      ecc_expect_steps(start, 0, 0, lines.size(), 0, $sformatf("upload of round %0d", rounds));

      if (capture.stored % 2 != 0) odd_seen[capture.stored > capture.slots()]++;
      rounds++;
    end
    ecc_expect_log_empty(0, "captures and uploads");
    ecc_expect_log_empty(1, "captures and uploads");
    ecc_expect(odd_seen[0] != 0, $sformatf("no odd record count before a wrap in %0d captures", rounds));
    ecc_expect(odd_seen[1] != 0, $sformatf("no odd record count after a wrap in %0d captures", rounds));
  endtask

  // one 32-byte write, the half line at offset 0 or 32 of a line
  task automatic lc_half_write(input eph_burst_addr_t b, input bit upper, input logic [255:0] data,
                               output eph_axi_txn t);
    t = u_axi.new_read(ecc_id(), byte_of(b) + (upper ? 32 : 0), 0);
    t.data.push_back(data);
    t.strb.push_back('1);
    u_axi.start_write(t);
    wait_done(t);
    if (t.done) ecc_expect(t.bresp == RespOkay, $sformatf("32-byte write at 0x%09x answered %0d", t.addr, t.bresp));
  endtask

  // a 32-byte write over a line and what it stores, reads and counts, by the model
  task automatic lc_half_write_expect(input eph_burst_addr_t b, input bit upper, input string what);
    ecc_line_t read_line = ecc_stored(b);
    ecc_line_t want;
    eph_ecc_ref_pkg::ref_ecc_find_t found;
    logic [LineBits-1:0] fresh = random_line();
    logic [LineBits-1:0] data = '0;
    logic [LineBytes-1:0] strobes = '0;
    ecc_counts_t start;
    eph_axi_txn t;
    int corrected;
    int flagged;

    data[256*upper+:256] = fresh[255:0];
    strobes[32*upper+:32] = '1;
    want = eph_ecc_ref_pkg::ecc_ref_rmw_line(read_line, data, strobes);
    found = eph_ecc_ref_pkg::ecc_ref_find(read_line, 1, eph_ecc_ref_pkg::ecc_ref_covered(strobes));
    ecc_counts(start);
    lc_half_write(b, upper, fresh[255:0], t);
    ecc_drain();
    ecc_expect_stored(b, want, what);
    ecc_expect_steps(start, -1, found.count, 0, 1, what);
    ecc_read_expect(b, 1, $sformatf("%s, read of both halves", what), corrected, flagged);
  endtask

  // A 32-byte write over a line with double errors in both halves poisons only the other half, and a
  // read of both halves gets OKAY on the written one. Errors under the written half are neither
  // counted nor logged, so a later real error found by the scrub takes the log.
  task automatic test_ecc_half_write();
    eph_burst_addr_t doubled = ScBase + 1;
    eph_burst_addr_t doubled_upper = ScBase + 2;
    eph_burst_addr_t covered = ScBase + 3;
    eph_burst_addr_t real_error = ScBase + 5;
    ecc_counts_t start;
    ecc_line_t line;
    logic [31:0] value;
    logic [31:0] reason;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 8);
    sc_prefill(ScBase, 8);
    u_phy.u_device.untouched_codewords = 0;
    u_apb.write_ok(RegIrqEnable, IrqEccUncorrectable);

    // doubles in codewords 2 and 11, the lower half written
    ecc_flip(doubled, 2, 4, 21);
    ecc_flip(doubled, 11, 8, 33);
    lc_half_write_expect(doubled, 0, "lower half over doubles in both halves");
    ecc_expect_log(1, doubled, 11, sc_syndrome(8) ^ sc_syndrome(33), EccSourceRmw, 0, "lower half over doubles");
    ecc_clear_logs();
    ecc_clear_irq();

    // the same with the upper half written
    ecc_flip(doubled_upper, 3, 0, 31);
    ecc_flip(doubled_upper, 9, 12, 13);
    lc_half_write_expect(doubled_upper, 1, "upper half over doubles in both halves");
    ecc_expect_log(1, doubled_upper, 3, sc_syndrome(0) ^ sc_syndrome(31), EccSourceRmw, 0, "upper half over doubles");
    ecc_clear_logs();
    ecc_clear_irq();

    // a line never written, as the final half burst once met
    lc_half_write_expect(ecc_line(3, 2, 1250), 0, "lower half over a line never written");
    ecc_clear_logs();
    ecc_clear_irq();

    // garbage under the written half only: nothing counted, logged or raised
    line = ecc_stored(covered);
    for (int beat = 0; beat < 8; beat++) line[40*beat+:40] = beat[0] ? '0 : '1;
    ecc_plant_stored(covered, line);
    ecc_counts(start);
    lc_half_write_expect(covered, 0, "lower half over garbage in the lower half");
    ecc_expect_steps(start, 0, 0, 1, 1, "garbage under the written half");
    ecc_expect_log_empty(1, "garbage under the written half");
    ecc_expect_log_empty(0, "garbage under the written half");
    ecc_expect_irq(IrqEccUncorrectable, 0, "garbage under the written half");

    // the scrub's real error takes the log; the range holds that line alone, because the lines
    // above now hold poison
    ecc_flip(real_error, 6, 2, 36);
    sc_load(real_error, 1, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    sc_control(1);
    sc_wait_passes(1, 40_000);
    sc_stop();
    ecc_expect_log(1, real_error, 6, sc_syndrome(2) ^ sc_syndrome(36), EccSourceScrub, 0,
                   "scrubbed error after the 32-byte writes");
    ecc_expect_irq(IrqEccUncorrectable, IrqEccUncorrectable, "scrubbed error after the 32-byte writes");
    u_apb.read_ok(RegRmwCount, value);
    ecc_expect(value == 4, $sformatf("RMW_COUNT %0d after four 32-byte writes", value));
    u_apb.write_ok(RegIrqEnable, 0);
  endtask

  // A codeword poisoned by a read-modify-write and then hit by one more flip, in data or in a check
  // bit, stays uncorrectable for the scrub: counted, logged, and never given good check bits.
  task automatic test_ecc_poison_scrub();
    eph_burst_addr_t alone = ScBase + 1;
    eph_burst_addr_t beside = ScBase + 2;
    logic [LineBytes-1:0] strobes = 64'h0000_0000_0300_0000;
    logic [LineBits-1:0] chunk = random_line();
    int data_flip = $urandom_range(31);
    int check_flip = 32 + $urandom_range(7);
    ecc_line_t want_alone;
    ecc_line_t want_beside;
    sc_regs_t regs;
    longint start;
    int reads;
    int corrected;
    int flagged;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 4);
    sc_prefill(ScBase, 4);

    // codeword 6 poisoned by a real read-modify-write, then one data bit flipped
    ecc_flip(alone, 6, 10, 11);
    ecc_rmw_expect(alone, chunk, strobes, "partial write that poisons codeword 6");
    ecc_expect(eph_ecc_ref_pkg::ecc_ref_syndrome(sc_beat(ecc_stored(alone), 6)) == eph_ecc_ref_pkg::RefEccPoison,
               "codeword 6 not stored with the poison syndrome");
    ecc_flip(alone, 6, data_flip);
    want_alone = ecc_stored(alone);

    // poison with a flipped check bit beside a correctable codeword: the write-back poisons the
    // first over its data as read and corrects the second
    ecc_poison(beside, 3);
    ecc_flip(beside, 3, check_flip);
    ecc_flip(beside, 9, 17);
    want_beside = sc_encoded(sc_data[beside]);
    want_beside[40*3+:40] = ecc_line_t'(eph_ecc_ref_pkg::ecc_ref_poison(sc_data[beside][32*3+:32]));
    ecc_clear_logs();
    u_apb.write_ok(RegCounterClear, 32'd1);

    start = 4 * cycle;
    sc_control(1);
    sc_wait_passes(2, 40_000);
    sc_stop();
    sc_read_regs(regs);
    reads = sc_count(start, CmdRd, alone) + sc_count(start, CmdRd, beside);

    ecc_expect_stored(alone, want_alone, "poisoned codeword with a data flip after the scrub");
    ecc_expect_stored(beside, want_beside, "poisoned codeword with a check flip after the write-back");
    ecc_expect(sc_count(start, CmdWr, alone) == 0,
               $sformatf("%0d write-backs of the line whose only error is poison and a flip",
                         sc_count(start, CmdWr, alone)));
    ecc_expect(sc_count(start, CmdWr, beside) == 1,
               $sformatf("%0d write-backs of the line with a correctable codeword", sc_count(start, CmdWr, beside)));
    ecc_expect(regs.uncorrectable == 32'(reads),
               $sformatf("ECC_UNCORRECTABLE %0d, %0d scrub reads of the two lines each found one", regs.uncorrectable,
                         reads));
    ecc_expect(regs.corrected == 1, $sformatf("ECC_CORRECTED %0d, expected 1", regs.corrected));
    ecc_expect_log(1, alone, 6, eph_ecc_ref_pkg::RefEccPoison ^ sc_syndrome(data_flip), EccSourceScrub, 0,
                   "poison and a data flip");
    ecc_expect_log(0, beside, 9, sc_syndrome(17), EccSourceScrub, 0, "correctable beside the poison");

    // and for the host
    ecc_read_expect(alone, 1, "host read of poison and a data flip", corrected, flagged);
    ecc_expect(flagged == 1 && corrected == 0, "model: poison and a data flip flagged once");
    ecc_read_expect(beside, 1, "host read of the written-back line", corrected, flagged);
    ecc_expect(flagged == 1 && corrected == 0, "model: the written-back line holds one poisoned codeword");
  endtask

  // The injection lands on the first write fetched whatever its source: a read-modify-write (on top
  // of the poison), a scrub write-back and a fill write.
  task automatic test_ecc_inject_sources();
    eph_burst_addr_t rmw_line = ScOtherBase + 1;
    eph_burst_addr_t scrub_line = ScBase + 2;
    logic [LineBytes-1:0] strobes = 64'h0000_0000_0000_00f0;
    logic [LineBits-1:0] chunk = random_line();
    ecc_line_t want;
    logic [31:0] reason;
    logic [31:0] status;
    longint done;
    int injected = 0;
    int other = 0;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 4);
    sc_prefill(ScBase, 4);
    sc_prefill(ScOtherBase, 4);

    // read-modify-write over a double error that the chunk leaves
    ecc_flip(rmw_line, 6, 1, 2);
    want = eph_ecc_ref_pkg::ecc_ref_inject(eph_ecc_ref_pkg::ecc_ref_rmw_line(ecc_stored(rmw_line), chunk, strobes), 6,
                                           32'h0001_0000, 8'h00);
    ecc_inject(32'h0001_0000, 8'h00, 6);
    begin
      eph_axi_txn t;
      ecc_write(rmw_line, chunk, strobes, t);
    end
    ecc_drain();
    ecc_expect_stored(rmw_line, want, "injection into a read-modify-write over poison");
    u_apb.read_ok(RegEccStatus, status);
    ecc_expect((status & EccStatusInjectArmed) == 0, "inject_armed after the read-modify-write");

    // scrub write-back, with a double injected so that later passes leave it
    ecc_flip(scrub_line, 12, 20);
    ecc_inject(32'h0000_0300, 8'h00, 9);
    sc_control(1);
    sc_wait_passes(1, 40_000);
    sc_stop();
    ecc_expect_stored(scrub_line,
                      eph_ecc_ref_pkg::ecc_ref_inject(sc_encoded(sc_data[scrub_line]), 9, 32'h0000_0300, 8'h00),
                      "injection into a scrub write-back");
    u_apb.read_ok(RegEccStatus, status);
    ecc_expect((status & EccStatusInjectArmed) == 0, "inject_armed after the scrub write-back");

    // fill: the specification does not order the fill writes, so exactly one line carries it
    ecc_inject(32'h8000_0001, 8'h00, 2);
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
    fl_wait_done(20_000, done);
    for (int i = 0; i < 4; i++) begin
      ecc_line_t seen = ecc_stored(ScBase + i);
      if (seen === eph_ecc_ref_pkg::ecc_ref_inject(sc_encoded('0), 2, 32'h8000_0001, 8'h00)) injected++;
      else if (seen !== sc_encoded('0)) other++;
    end
    ecc_expect(injected == 1 && other == 0,
               $sformatf("fill: %0d lines carry the injection and %0d other contents", injected, other));
    u_apb.read_ok(RegEccStatus, status);
    ecc_expect((status & EccStatusInjectArmed) == 0, "inject_armed after the fill");
  endtask

  // The scheduler is held so that a full write to the line arrives while the read-modify-write
  // still waits for its read. It is held at insert with the write behind it, and a host read of the
  // line reads DRAM after the read-modify-write's WR.
  task automatic test_ecc_rmw_younger_held();
    eph_burst_addr_t b = ecc_line(2, 0, 1020);
    eph_burst_addr_t other = ecc_line(6, 3, 1030);
    logic [LineBits-1:0] old_line = random_line();
    logic [LineBits-1:0] chunk = random_line();
    logic [LineBits-1:0] younger = random_line();
    logic [LineBits-1:0] behind = random_line();
    logic [LineBytes-1:0] strobes = ecc_partial_strobes();
    logic [LineBits-1:0] merged = merge_line(old_line, chunk, strobes);
    eph_axi_txn partial;
    eph_axi_txn full;
    eph_axi_txn next;
    eph_axi_txn r;
    ecc_counts_t start;
    longint from_clock;
    longint rmw_read;
    longint rmw_write;
    longint host_read;
    longint younger_write;

    set_watchdog(200_000);
    cfg_policy.phyupd_limit = 12'd100;
    ecc_bring_up();
    ecc_plant(b, old_line);
    ecc_plant(other, random_line());
    ecc_counts(start);
    from_clock = 4 * cycle;

    hold_scheduler();
    ecc_write(b, chunk, strobes, partial);
    r = u_axi.new_read(ecc_id(), byte_of(b), 1);
    u_axi.start_read(r);
    start_line_write(ecc_id(), b, younger, '1, full);
    wait_cycles(4);
    start_line_write(ecc_id(), other, behind, '1, next);
    wait_cycles(200);
    ecc_expect(sc_first(from_clock, CmdRd, b) < 0, "the read-modify-write's RD issued while the scheduler was held");
    ecc_expect(!full.done, "the younger write was answered while the read-modify-write waited for its read");
    ecc_expect(!next.done, "the write behind the held chunk was answered");
    release_scheduler();
    wait_done(full);
    wait_done(next);
    wait_done(r);
    ecc_drain();

    rmw_read = sc_first(from_clock, CmdRd, b);
    rmw_write = sc_first(from_clock, CmdWr, b);
    ecc_expect(rmw_read >= 0 && rmw_write > rmw_read, $sformatf("read-modify-write RD at %0d, WR at %0d", rmw_read,
                                                                rmw_write));
    younger_write = sc_first(rmw_write + 1, CmdWr, b);
    ecc_expect(younger_write > rmw_write, $sformatf("younger WR at %0d, read-modify-write WR at %0d", younger_write,
                                                    rmw_write));
    host_read = sc_first(rmw_read + 1, CmdRd, b);
    ecc_expect(host_read > rmw_write, $sformatf("host read's RD at %0d, read-modify-write WR at %0d", host_read,
                                                rmw_write));
    ecc_expect(full.done_cycle > rmw_write / 4,
               $sformatf("younger write answered in cycle %0d, the read-modify-write's WR in %0d", full.done_cycle,
                         rmw_write / 4));
    ecc_expect(next.done_cycle > rmw_write / 4,
               $sformatf("write behind it answered in cycle %0d, the WR in %0d", next.done_cycle, rmw_write / 4));

    // the read waits for the partial write only, so the younger bytes may already be in DRAM
    ecc_expect(r.resp.size() == 2 && r.resp[0] == RespOkay && r.resp[1] == RespOkay, "host read not OKAY");
    ecc_expect(read_line_of(r) === merged || (read_line_of(r) === younger && host_read > younger_write),
               "host read returned neither the merged line nor the younger write after its WR");
    ecc_expect_stored(b, eph_ecc_ref_pkg::ecc_ref_encode_line(younger), "younger write last");
    ecc_expect_stored(other, eph_ecc_ref_pkg::ecc_ref_encode_line(behind), "write behind it");
    ecc_expect_steps(start, 0, 0, 1, 1, "younger write held");
  endtask

  // FILL accepted between the scrub read of its first line and the write-back: the write-back is
  // dropped and the line holds zero. A FILL refused because the write-back was already queued does
  // not make the case, and at least one round must make it.
  task automatic test_scrub_drop_fill();
    eph_burst_addr_t line = ScBase;
    int delays[3] = '{0, 1, 3};
    int made = 0;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 1, 16, 32);
    foreach (delays[i]) begin
      longint read_clock;
      longint done;
      logic [31:0] reason;
      sc_prefill(ScBase, 1);
      ecc_flip(line, 3 + i, 5 * i + 2);
      sc_control(1);
      sc_wait_read(line, 4 * cycle, 20_000, read_clock);
      wait_cycles(delays[i]);
      fl_fill(reason);
      if (reason != ErrNone) begin
        ecc_expect(reason == ErrLocked, $sformatf("FILL after the scrub read refused with %0d", reason));
        $display("%s: round %0d, FILL %0d cycles after the RD refused, the write-back was queued", test_name, i,
                 cycle - read_clock / 4);
        sc_stop();
        continue;
      end
      fl_wait_done(20_000, done);
      sc_stop();
      $display("%s: round %0d, FILL %0d cycles after the RD, %0d WR of the line after it", test_name, i,
               delays[i], sc_count(read_clock, CmdWr, line));
      ecc_expect(sc_count(read_clock, CmdWr, line) == 1,
                 $sformatf("round %0d: %0d WR of the line after the scrub read, the fill write alone expected", i,
                           sc_count(read_clock, CmdWr, line)));
      ecc_expect_stored(line, sc_encoded('0), "line filled after the scrub read");
      made++;
    end
    ecc_expect(made != 0, "no FILL accepted between a scrub read and its write-back");
  endtask

  // the host reader's stop flag, at file scope so that the forked reader sees it change
  bit lc_reading;

  // Capture completes a line just after the scrub has read it with a correctable error. Host reads
  // elsewhere give the scrub its read phases while capture runs. When the capture write is inserted
  // before the write-back, the write-back is dropped; either way DRAM holds the records.
  task automatic test_scrub_drop_capture();
    localparam int Lines = 6;
    eph_buffer_cfg_t buffer = cap_buffer(64'h640, 16, 0, 1);
    eph_burst_addr_t base = eph_burst_addr_t'(buffer.base);
    eph_ref_pkg::eph_ref_capture capture;
    eph_dram_addr_t d;
    eph_burst_addr_t host_line;
    int made = 0;
    int late = 0;

    set_watchdog(600_000);
    lc_reading = 1;
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(base + 1, Lines, 16, 32);
    cap_bring_up(buffer);
    ecc_set_ctrl(1);
    sc_prefill(base, Lines + 2);
    cap_configure_streams(0);
    d = map_burst(base, cfg_hash);
    host_line = burst_of(0, (int'(d.bank) + 2) % 4, 1400, 3, cfg_hash);
    cap_arm_ok();
    wait_cycles(8);

    // the first line full
    u_streams.single_next[0] = 1;
    u_streams.single_next[1] = 1;
    wait_cycles(60);

    fork
      while (lc_reading) begin
        eph_axi_txn t;
        ecc_read(host_line, t, 5000);
        wait_cycles(24);
      end
    join_none
    sc_control(1);

    for (int k = 1; k <= Lines; k++) begin
      eph_burst_addr_t line = base + k;
      longint read_clock;
      int writes;

      // the line's first record waits for its partner while the scrub reads the old line
      u_streams.single_next[0] = 1;
      wait_cycles(40);
      ecc_flip(line, k, 3 * k);
      sc_wait_read(line, 4 * cycle, 20_000, read_clock);
      u_streams.single_next[0] = 1;
      wait_cycles(300);
      writes = sc_count(read_clock, CmdWr, line);
      $display("%s: line %07h read at clock %0d, %0d WR after it", test_name, line, read_clock, writes);
      if (writes == 1) made++;
      else if (writes == 2) late++;
      else ecc_expect(0, $sformatf("line %07h: %0d WR after the scrub read", line, writes));
    end

    // the trigger and one record after it stop the capture
    u_streams.trigger_next[0] = 1;
    u_streams.single_next[0] = 1;
    wait_cycles(2);
    u_streams.single_next[0] = 1;
    cap_wait_state(3'(CapDone), 20_000);
    lc_reading = 0;
    wait fork;
    cap_quiesce(400);
    sc_stop();
    capture = cap_finish();
    cap_check_capture(capture);
    for (int k = 1; k <= Lines; k++) ecc_expect(sc_dirty(base + k) == 0, $sformatf("line %07h not clean", base + k));
    $display("%s: %0d lines with the capture write before the write-back, %0d after it", test_name, made, late);
    ecc_expect(made != 0, "no capture write came between a scrub read and its write-back");
  endtask

  // A scrub read and a host read of one line outstanding together both read DRAM. The host gets the
  // corrected line, each read ahead of the write-back counts the error, and the line ends clean.
  task automatic test_scrub_host_together();
    eph_burst_addr_t line = ScBase + 1;
    logic [31:0] status;
    logic [31:0] corrected;
    ecc_log_t entry;
    eph_axi_txn t;
    longint start;
    longint write_back;
    int reads_before = 0;
    int polls = 0;

    set_watchdog(200_000);
    cfg_policy.phyupd_limit = 12'd100;
    sc_bring_up(line, 1, 16, 32);
    sc_prefill(line, 1);
    ecc_flip(line, 4, 23);

    start = 4 * cycle;
    hold_scheduler();
    sc_control(1);
    do begin
      sc_reg(RegEccStatus, status);
      polls++;
    end while ((status & EccStatusScrubBusy) == 0 && polls < 200);
    ecc_expect((status & EccStatusScrubBusy) != 0, "no scrub line started while the scheduler was held");
    t = u_axi.new_read(ecc_id(), byte_of(line), 1);
    u_axi.start_read(t);
    wait_accepted(t);
    wait_cycles(30);
    ecc_expect(sc_first(start, CmdRd, line) < 0, "the line was read while the scheduler was held");

    // no further line, so the line's RDs are the two reads
    sc_control(0);
    release_scheduler();
    wait_done(t, 5000);
    sc_stop();

    ecc_check_read(t, sc_data[line], RespOkay, RespOkay, "host read beside the scrub read");
    ecc_expect_stored(line, sc_encoded(sc_data[line]), "line after the scrub");
    ecc_expect(sc_count(start, CmdWr, line) == 1,
               $sformatf("%0d write-backs of the line", sc_count(start, CmdWr, line)));
    write_back = sc_first(start, CmdWr, line);
    foreach (u_phy.u_device.log[i])
      if (u_phy.u_device.log[i].t >= start && u_phy.u_device.log[i].t < write_back &&
          u_phy.u_device.log[i].cmd == CmdRd && sc_log_line(i) == line)
        reads_before++;
    $display("%s: %0d RD of the line before its write-back", test_name, reads_before);
    ecc_expect(sc_count(start, CmdRd, line) == 2,
               $sformatf("%0d RD of the line, one for each read expected", sc_count(start, CmdRd, line)));
    ecc_expect(reads_before >= 1, "write-back before the scrub read");
    u_apb.read_ok(RegEccCorrected, corrected);
    ecc_expect(corrected == 32'(reads_before), $sformatf("ECC_CORRECTED %0d for %0d reads of the error", corrected,
                                                         reads_before));
    ecc_read_log(0, entry);
    ecc_expect(entry.addr == 32'(line) && entry.info[3:0] == 4'd4 && entry.info[31] &&
               entry.info[15:8] == sc_syndrome(23) && entry.info[17:16] inside {EccSourceHost, EccSourceScrub},
               $sformatf("CE log 0x%07x info 0x%08x", entry.addr, entry.info));
  endtask

  // Reset between the scrub read of a line with a correctable error and its write-back. A scrub line
  // is not among the cut-off writes that may leave any contents, so the line still reads as its data.
  task automatic test_reset_mid_scrub_writeback();
    eph_burst_addr_t line = ScBase + 1;
    longint read_clock;
    logic [LineBits-1:0] data;
    logic [1:0][1:0] resp;
    int corrected;
    int flagged;
    int writes;
    eph_axi_txn t;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 4, 16, 32);
    sc_prefill(ScBase, 4);
    ecc_flip(line, 5, 9);
    sc_control(1);
    sc_wait_read(line, 4 * cycle, 20_000, read_clock);
    wait_cycles($urandom_range(12));
    writes = sc_count(read_clock, CmdWr, line);
    $display("%s: reset %0d cycles after the scrub RD, %0d WR of the line before it", test_name,
             cycle - read_clock / 4, writes);
    ecc_expect(writes == 0, "the write-back issued before the reset");
    er_reset_and_restart(ScBase, 4);

    eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(line), 1, data, resp, corrected, flagged);
    ecc_expect(data === sc_data[line] && flagged == 0, "line cut off in its scrub does not read as its data");
    ecc_read(line, t);
    ecc_check_read(t, sc_data[line], RespOkay, RespOkay, "read of the line after the reset");
  endtask

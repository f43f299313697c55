  function automatic logic [LineBytes-1:0] ecc_partial_strobes();
    logic [LineBytes-1:0] strobes;
    do strobes = {$urandom, $urandom} & {$urandom, $urandom} | 64'h0000_0000_f000_0000;
    while (strobes == '1);
    return strobes;
  endfunction

  // a partial write over a line that nothing else touches, and its stored result
  task automatic ecc_rmw_expect(input eph_burst_addr_t b, input logic [LineBits-1:0] data,
                                input logic [LineBytes-1:0] strobes, input string what);
    ecc_line_t want = eph_ecc_ref_pkg::ecc_ref_rmw_line(ecc_stored(b), data, strobes);
    eph_axi_txn t;
    ecc_write(b, data, strobes, t);
    ecc_drain();
    ecc_expect_stored(b, want, what);
  endtask

  // the first WR to a line from a DRAM clock on, as a cycle, or -1
  function automatic longint ecc_write_cycle(input eph_burst_addr_t b, input longint from_cycle);
    eph_dram_addr_t d = map_burst(b, cfg_hash);
    int index = find_command(4 * from_cycle, CmdWr, int'(d.bg), int'(d.bank), int'(d.row), int'(d.col));
    return index < 0 ? -1 : command_time(index) / 4;
  endfunction

  // partial writes over clean, correctable, uncorrectable and fully covered codewords
  task automatic test_ecc_rmw_outcomes();
    eph_burst_addr_t lines[4];
    logic [LineBits-1:0] data;
    logic [LineBytes-1:0] strobes;
    ecc_counts_t start;
    eph_axi_txn t;
    int corrected;
    int flagged;

    set_watchdog(400_000);
    ecc_bring_up();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i, 2, 900);
      ecc_plant(lines[i], random_line());
    end

    // clean: the same bytes as a masked write, and the read after it sees them
    ecc_counts(start);
    data = random_line();
    strobes = ecc_partial_strobes();
    begin
      logic [LineBits-1:0] merged = merge_line(dram_read_line(lines[0]), data, strobes);
      ecc_rmw_expect(lines[0], data, strobes, "clean");
      ecc_expect(dram_read_line(lines[0]) === merged, "clean: DRAM differs from a masked write");
      ecc_read(lines[0], t);
      ecc_check_read(t, merged, RespOkay, RespOkay, "clean read back");
    end
    ecc_expect_steps(start, 0, 0, 1, 1, "clean");

    // correctable in a codeword the chunk leaves partly, and in one it covers: the first is written
    // back corrected and counted with source 1, the second only overwritten
    ecc_counts(start);
    strobes = 64'h0000_000f_0000_f0f0;
    ecc_flip(lines[1], 2, 13);
    ecc_flip(lines[1], 8, 32 + 5);
    ecc_flip(lines[1], 9, 7);
    ecc_rmw_expect(lines[1], random_line(), strobes, "correctable");
    ecc_expect_steps(start, 2, 0, 0, 1, "correctable");
    ecc_expect_log(0, lines[1], 2, eph_ecc_ref_pkg::RefEccColumns[13], EccSourceRmw, 0, "correctable");
    ecc_read_expect(lines[1], 1, "correctable read back", corrected, flagged);
    ecc_expect(corrected == 0 && flagged == 0, "correctable: the line was not written back clean");

    // uncorrectable where the chunk leaves bytes: written poisoned, later reads get SLVERR
    ecc_clear_logs();
    ecc_counts(start);
    strobes = 64'h0000_0000_0000_0300;
    ecc_flip(lines[2], 2, 3, 30);
    ecc_flip(lines[2], 12, 32, 39);
    ecc_rmw_expect(lines[2], random_line(), strobes, "uncorrectable");
    ecc_expect_steps(start, 0, 2, 0, 1, "uncorrectable");
    ecc_expect_log(1, lines[2], 2, eph_ecc_ref_pkg::RefEccColumns[3] ^ eph_ecc_ref_pkg::RefEccColumns[30],
                   EccSourceRmw, 0, "uncorrectable");
    ecc_expect_irq(IrqEccUncorrectable, IrqEccUncorrectable, "uncorrectable under a read-modify-write");
    ecc_clear_logs();
    ecc_read_expect(lines[2], 1, "poisoned read back", corrected, flagged);
    ecc_expect(flagged == 2, "model: two poisoned codewords");
    ecc_expect_steps(start, 0, 4, 0, 1, "poisoned read back");
    ecc_expect_log(1, lines[2], 2, eph_ecc_ref_pkg::RefEccPoison, EccSourceHost, 1, "poisoned read back");

    // a poisoned codeword read by a later read-modify-write stays poisoned and logs poisoned
    ecc_clear_logs();
    ecc_counts(start);
    ecc_rmw_expect(lines[2], random_line(), 64'hff00_0000_0000_0000, "poisoned under a second chunk");
    ecc_expect_steps(start, 0, 2, 0, 1, "poisoned under a second chunk");
    ecc_expect_log(1, lines[2], 2, eph_ecc_ref_pkg::RefEccPoison, EccSourceRmw, 1,
                   "poisoned under a second chunk");

    // uncorrectable where the chunk writes all four bytes: fresh check bits, neither counted nor logged
    ecc_clear_logs();
    ecc_clear_irq();
    ecc_counts(start);
    strobes = 64'h0000_0000_000f_0000;
    ecc_flip(lines[3], 4, 1, 2);
    ecc_poison(lines[3], 5);
    ecc_rmw_expect(lines[3], random_line(), strobes | 64'h0000_0000_00f0_0000, "covered");
    ecc_expect_steps(start, 0, 0, 0, 1, "covered");
    ecc_expect_log_empty(1, "covered");
    ecc_expect_irq(IrqEccUncorrectable, 0, "covered");
    ecc_read_expect(lines[3], 1, "covered read back", corrected, flagged);
    ecc_expect(flagged == 0, "covered: codewords still flagged");
  endtask

  // a poisoned codeword with one more flip, in data or in check bits, stays uncorrectable
  task automatic test_ecc_poison_flip();
    ecc_counts_t start;
    int corrected;
    int flagged;

    set_watchdog(200_000);
    ecc_bring_up();
    for (int i = 0; i < 4; i++) begin
      eph_burst_addr_t b = ecc_line(i, 3, 950);
      int beat = $urandom_range(15);
      int flip = i < 2 ? $urandom_range(31) : 32 + $urandom_range(7);
      logic [7:0] column = flip < 32 ? eph_ecc_ref_pkg::RefEccColumns[flip] : 8'(1 << (flip - 32));
      ecc_plant(b, random_line());
      ecc_poison(b, beat);
      ecc_flip(b, beat, flip);
      ecc_clear_logs();
      ecc_counts(start);
      ecc_read_expect(b, 1, $sformatf("poison and bit %0d", flip), corrected, flagged);
      ecc_expect(flagged == 1 && corrected == 0, "model: poison and a flip flagged");
      ecc_expect_steps(start, 0, 1, 0, 0, $sformatf("poison and bit %0d", flip));
      ecc_expect_log(1, b, beat, eph_ecc_ref_pkg::RefEccPoison ^ column, EccSourceHost, 0,
                     $sformatf("poison and bit %0d", flip));
    end
  endtask

  // a partial write behind an older full write to the line merges over that write
  task automatic test_ecc_rmw_behind_write();
    eph_burst_addr_t b = ecc_line(3, 1, 980);
    logic [LineBits-1:0] first = random_line();
    logic [LineBits-1:0] second = random_line();
    logic [LineBytes-1:0] strobes = ecc_partial_strobes();
    logic [LineBits-1:0] merged = merge_line(first, second, strobes);
    ecc_counts_t start;
    eph_axi_txn full;
    eph_axi_txn partial;
    eph_axi_txn r;

    set_watchdog(200_000);
    ecc_bring_up();

    // the old line holds an uncorrectable codeword everywhere, which the full write replaces
    ecc_plant(b, random_line());
    for (int beat = 0; beat < 16; beat++) ecc_flip(b, beat, 0, 1);
    ecc_counts(start);
    hold_scheduler();
    ecc_write(b, first, '1, full);
    ecc_write(b, second, strobes, partial);
    r = u_axi.new_read(ecc_id(), byte_of(b), 1);
    u_axi.start_read(r);
    wait_cycles(50);
    release_scheduler();
    wait_done(r);
    ecc_check_read(r, merged, RespOkay, RespOkay, "read behind the partial write");
    ecc_drain();
    ecc_expect_stored(b, eph_ecc_ref_pkg::ecc_ref_encode_line(merged), "partial behind a full write");
    ecc_expect_steps(start, 0, 0, 1, 1, "partial behind a full write");
  endtask

  // a write to a line whose read-modify-write waits for its read is held at insert with the AXI
  // writes behind it, and issues after the read-modify-write's WR
  task automatic test_ecc_rmw_younger_waits();
    eph_burst_addr_t b = ecc_line(1, 0, 1000);
    eph_burst_addr_t other = ecc_line(5, 3, 1010);
    logic [LineBits-1:0] old_line = random_line();
    logic [LineBits-1:0] chunk = random_line();
    logic [LineBits-1:0] younger = random_line();
    logic [LineBits-1:0] behind = random_line();
    logic [LineBytes-1:0] strobes = ecc_partial_strobes();
    logic [LineBits-1:0] merged;
    longint start_cycle;
    longint rmw_write;
    eph_axi_txn partial;
    eph_axi_txn full;
    eph_axi_txn next;
    eph_axi_txn r;
    ecc_counts_t start;

    set_watchdog(200_000);
    ecc_bring_up();
    ecc_plant(b, old_line);
    ecc_plant(other, random_line());
    merged = merge_line(old_line, chunk, strobes);
    ecc_counts(start);
    start_cycle = cycle;
    ecc_write(b, chunk, strobes, partial);
    r = u_axi.new_read(ecc_id(), byte_of(b), 1);
    u_axi.start_read(r);
    start_line_write(ecc_id(), b, younger, '1, full);
    wait_cycles(4);
    start_line_write(ecc_id(), other, behind, '1, next);
    wait_done(full);
    wait_done(next);
    wait_done(r);
    rmw_write = ecc_write_cycle(b, start_cycle);
    ecc_expect(rmw_write >= 0, "no WR to the line");
    ecc_expect(full.done_cycle > rmw_write,
               $sformatf("younger write answered in cycle %0d, before the read-modify-write's WR in %0d",
                         full.done_cycle, rmw_write));
    ecc_expect(next.done_cycle > rmw_write,
               $sformatf("write behind it answered in cycle %0d, before the WR in %0d", next.done_cycle,
                         rmw_write));
    ecc_expect(read_line_of(r) === merged || read_line_of(r) === younger,
               "read after the partial write returned neither the merged line nor the younger write");
    ecc_expect(r.resp[0] == RespOkay && r.resp[1] == RespOkay, "read after the partial write not OKAY");
    ecc_drain();
    ecc_expect_stored(b, eph_ecc_ref_pkg::ecc_ref_encode_line(younger), "younger write last");
    ecc_expect_stored(other, eph_ecc_ref_pkg::ecc_ref_encode_line(behind), "write behind it");
    ecc_expect_steps(start, 0, 0, 1, 1, "younger write");
  endtask

  // more partial chunks than rmw_max: the fifth waits at insert, and the writes behind it too
  task automatic test_ecc_rmw_max();
    localparam int Chunks = 7;
    eph_burst_addr_t lines[Chunks + 1];
    logic [LineBits-1:0] want[Chunks + 1];
    eph_axi_txn writes[Chunks + 1];
    longint start_cycle;
    longint first_write = -1;
    ecc_counts_t start;

    set_watchdog(300_000);
    ecc_bring_up();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i, i % 4, 1100);
      ecc_plant(lines[i], random_line());
    end
    ecc_counts(start);
    start_cycle = cycle;
    for (int i = 0; i <= Chunks; i++) begin
      logic [LineBits-1:0] data = random_line();
      logic [LineBytes-1:0] strobes = i < Chunks ? ecc_partial_strobes() : '1;
      want[i] = merge_line(dram_read_line(lines[i]), data, strobes);
      start_line_write(ecc_id(), lines[i], data, strobes, writes[i]);
    end
    foreach (writes[i]) wait_done(writes[i]);
    for (int i = 0; i < CFG.rmw_max; i++) begin
      longint issued = ecc_write_cycle(lines[i], start_cycle);
      if (issued >= 0 && (first_write < 0 || issued < first_write)) first_write = issued;
    end
    ecc_expect(first_write >= 0, "no WR of the first read-modify-writes");
    for (int i = CFG.rmw_max; i <= Chunks; i++)
      ecc_expect(writes[i].done_cycle > first_write,
                 $sformatf("write %0d answered in cycle %0d, before the first read-modify-write's WR in %0d", i,
                           writes[i].done_cycle, first_write));
    ecc_drain();
    foreach (lines[i])
      ecc_expect_stored(lines[i], eph_ecc_ref_pkg::ecc_ref_encode_line(want[i]), $sformatf("line %0d", i));
    ecc_expect_steps(start, 0, 0, 0, Chunks, "rmw_max");
  endtask

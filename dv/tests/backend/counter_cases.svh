  // counters after known host reads, and every counter at zero after COUNTER_CLEAR
  task automatic test_counter_clear();
    eph_burst_addr_t bursts[8] = '{burst_of(0, 0, 10, 1, cfg_hash), burst_of(0, 0, 10, 2, cfg_hash),
                                   burst_of(0, 0, 11, 1, cfg_hash), burst_of(1, 2, 20, 0, cfg_hash),
                                   burst_of(1, 2, 20, 3, cfg_hash), burst_of(2, 1, 30, 4, cfg_hash),
                                   burst_of(2, 1, 31, 4, cfg_hash), burst_of(3, 3, 40, 7, cfg_hash)};
    logic [11:0] cleared[$] = '{RegLossTotal, RegOrderErrors, RegOrderStreams, RegRowHits, RegRowMisses,
                                RegRowConflicts, RegHostReads, RegLatSumLo, RegLatSumHi, RegLatMax, RegPdEntries,
                                RegSrEntries};
    longint start_t;
    longint sum = 0;
    longint longest = 0;
    int columns;
    logic [31:0] word;
    logic [31:0] hits;
    logic [31:0] misses;
    logic [31:0] conflicts;
    logic [63:0] total;
    eph_axi_txn t;

    set_watchdog(100_000);
    pw_bring_up(0, 0);
    start_t = 4 * cycle;
    foreach (bursts[i]) begin
      pw_read(bursts[i], $sformatf("read %0d", i), t);
      sum += t.first_data_cycle - t.accept_cycle;
      if (t.first_data_cycle - t.accept_cycle > longest) longest = t.first_data_cycle - t.accept_cycle;
    end
    wait_cycles(32);

    // the bench samples both handshakes on one edge, so a latency may be off by one cycle
    u_apb.read_ok(RegHostReads, word);
    tb_check(word == 8, $sformatf("HOST_READS %0d after 8 reads", word));
    u_apb.read_ok(RegLatMax, word);
    tb_check(longint'(word) >= longest - 1 && longint'(word) <= longest + 1,
             $sformatf("LAT_MAX %0d, longest read %0d cycles", word, longest));
    read_status64(RegLatSumLo, total);
    tb_check(longint'(total) >= sum - 8 && longint'(total) <= sum + 8,
             $sformatf("LAT_SUM %0d, reads took %0d cycles in all", total, sum));
    u_apb.read_ok(RegRowHits, hits);
    u_apb.read_ok(RegRowMisses, misses);
    u_apb.read_ok(RegRowConflicts, conflicts);
    columns = count_commands(start_t, 4 * cycle, CmdRd, -1, -1) + count_commands(start_t, 4 * cycle, CmdWr, -1, -1);
    tb_check(hits + misses + conflicts == columns,
             $sformatf("ROW_HITS %0d, ROW_MISSES %0d, ROW_CONFLICTS %0d against %0d column commands", hits, misses,
                       conflicts, columns));
    tb_check(hits > 0 && conflicts > 0, "reads gave no row hit or no row conflict");
    expect_row_classes("counter_clear");

    // nothing runs after the clear, so every counter must stay at zero
    u_apb.write_ok(RegCounterClear, 32'h1);
    wait_cycles(32);
    foreach (cleared[i]) begin
      u_apb.read_ok(cleared[i], word);
      tb_check(word == 0, $sformatf("register 0x%03x reads %0d after COUNTER_CLEAR", cleared[i], word));
    end
    for (int s = 0; s < CFG.num_streams; s++) begin
      u_apb.read_ok(reg_loss_stream(s), word);
      tb_check(word == 0, $sformatf("LOSS_STREAM(%0d) reads %0d after COUNTER_CLEAR", s, word));
    end
  endtask

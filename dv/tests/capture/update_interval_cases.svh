  // host lines that the reads and writes share
  localparam longint UpdateHostLines = 32;

  // Time from DISARM to Done. An update holds the bus for the 4 cycles in which picked commands still
  // reach the DFI, until the last data phase has passed (tCL or tCWL, 8 clocks and 3 slots), and for the
  // PHY's ack and the drop of the request (4 cycles). A command is legal at most tRC or WR to PRE after
  // the one before it on its bank and is placed in the first cycle between two updates once legal, so
  // each PRE, ACT and WR of a burst costs at most that spacing plus one update and the interval. The
  // refresh rounds that fall due meanwhile, one per tREFI and up to refresh_limit rounds owed or pulled
  // in on each side, cost tRFC plus one update and the interval per command.
  function automatic longint update_done_bound(input int interval, input longint bursts);
    int latency = (int'(cfg_timing.tcl) > int'(cfg_timing.tcwl)) ? int'(cfg_timing.tcl) : int'(cfg_timing.tcwl);
    int spacing = int'(cfg_timing.tcwl) + 8 + int'(cfg_timing.twr);
    longint period;
    longint write_step;
    longint refresh_step;
    longint owed;
    real share;
    if (int'(cfg_timing.trc) > spacing) spacing = int'(cfg_timing.trc);
    period = longint'(interval + 4 + (latency + 8 + 3 + 3) / 4 + 4);
    write_step = longint'((spacing + 3) / 4) + period;
    refresh_step = longint'((int'(cfg_timing.trfc) + 3) / 4) + period;
    owed = 2 * BanksPerGroup * longint'(cfg_policy.refresh_limit);
    share = real'(BanksPerGroup * refresh_step) / (real'(cfg_timing.trefi) / 4.0);
    if (share >= 0.9) begin
      cap_fail($sformatf("refresh takes %0.2f of the time at interval %0d, no bound", share, interval));
      return 0;
    end
    return longint'(real'(3 * bursts * write_step + owed * refresh_step) / (1.0 - share));
  endfunction

  // Below the zero-loss settings records may be lost. The records in the buffer must then be the
  // records sent, in merge order, with loss markers between them, and the committed pointer must have
  // reached the record count.
  task automatic update_check_lossy(input eph_ref_pkg::eph_ref_capture capture, input logic [31:0] lost);
    logic [63:0] count;
    logic [63:0] commit;
    longint next = 0;
    longint found;
    int markers = 0;
    int strays = 0;

    read_status64(RegRecordsLo, count);
    read_status64(RegCommitLo, commit);
    cap_expect(longint'(count) <= longint'(capture.merged.size()),
               $sformatf("record count %0d beyond the %0d records sent", count, capture.merged.size()));
    cap_expect(commit[AddrWidth-1:0] == capture.addr(longint'(count)),
               $sformatf("commit %09h in Done, record count %0d at %09h", commit, count, capture.addr(longint'(count))));
    for (longint i = 0; i < longint'(count); i++) begin
      longint slot = longint'(capture.addr(i)) >> 5;
      eph_record_t rec = eph_record_t'(cap_slot_data(dram_read_line(eph_burst_addr_t'(slot >> 1)), slot));
      cap_checks++;
      if (rec.source == LossMarkerSource) begin
        markers++;
        continue;
      end
      found = next;
      while (found < longint'(capture.merged.size()) && capture.merged[found].rec != rec) found++;
      if (found < longint'(capture.merged.size())) begin
        next = found + 1;
        continue;
      end
      strays++;
      if (strays <= 5)
        cap_fail($sformatf("record %0d not among the records sent after the one before it: %s", i,
                           eph_ref_pkg::eph_ref_format(rec)));
    end
    $display("%s: %0d records stored with %0d loss markers, %0d out of merge order", test_name, count, markers, strays);
    cap_expect(markers <= int'(lost), $sformatf("%0d loss markers for %0d records lost", markers, lost));
  endtask

  // Capture from eight streams at about 4% of cycles each, with a host read every 30 cycles and a full
  // line write in a third of those slots, at refresh_limit 2 and a controller update every interval
  // cycles. Once every host request is answered and the streams have stopped, DISARM must reach Done.
  task automatic update_interval_capture(input int interval);
    localparam longint HostCycles = 9000;
    localparam int HostInterval = 30;
    localparam longint QuietCycles = 1500;
    eph_buffer_cfg_t buffer = cap_buffer(64'h300_0000, 16384, 0, 3000);
    eph_ref_pkg::eph_ref_capture capture;
    eph_axi_txn reads[$];
    eph_axi_txn writes[$];
    logic [31:0] reason;
    logic [31:0] word;
    logic [31:0] lost;
    longint start;
    longint disarm;
    longint committed;
    longint bursts;
    longint bound;
    int updates;

    // bring-up, the host load and its answers, then the bound below from DISARM
    set_watchdog(HostCycles + QuietCycles + 60_000);
    cfg_policy.refresh_limit = 4'd2;
    cfg_policy.ctrlupd_interval = 16'(interval);
    debt_watch = 1;
    cap_bring_up(buffer);
    cap_preset_lines(HostBurst, UpdateHostLines);
    u_streams.keep_log = 0;
    cap_configure_streams(41);
    u_streams.random_flags = 0;
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();

    start = cycle;
    fork
      while (cycle - start < HostCycles) begin
        longint burst = HostBurst + $urandom_range(UpdateHostLines - 1);
        eph_axi_txn read = cap_read_txn(burst, 2);
        eph_axi_txn write;
        u_axi.start_read(read);
        reads.push_back(read);
        if ($urandom_range(2) == 0) begin
          start_line_write($urandom_range(15), eph_burst_addr_t'(HostBurst + $urandom_range(UpdateHostLines - 1)),
                           random_line(), '1, write);
          writes.push_back(write);
        end
        wait_cycles(HostInterval);
      end
      cap_run(HostCycles, 128);
    join
    cap_wait_all(reads);
    cap_wait_all(writes);
    $display("%s: every host request answered by cycle %0d", test_name, cycle);

    // Bursts left at DISARM, from the records sent and committed and the host writes that may still be
    // queued. A loss marker takes the place of one or more dropped records, so it needs no slot of its own.
    cap_quiesce(int'(QuietCycles));
    cap_sample();
    committed = (cap_samples[$].index > 0) ? cap_samples[$].index : 0;
    bursts = (u_streams.records_driven - committed + 1) / 2 + 1;
    bursts += (writes.size() < int'(CFG.wq_depth)) ? longint'(writes.size()) : longint'(CFG.wq_depth);
    bound = update_done_bound(interval, bursts);
    set_watchdog(bound + 20_000);
    dmc_command(CmdDisarm, reason);
    disarm = cycle;
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), bound);
    $display("%s: ctrlupd_interval %0d, DISARM in cycle %0d with at most %0d bursts left, state read %0d cycles later, bound %0d",
             test_name, interval, disarm, bursts, cycle - disarm, bound);

    capture = cap_finish();
    cap_expect_no_loss();
    u_apb.read_ok(RegLossTotal, lost);
    $display("%s: LOSS_TOTAL %0d records", test_name, lost);
    if (lost == 0) begin
      cap_check_capture(capture);
      cap_expect_no_markers(capture);
    end else update_check_lossy(capture, lost);
    cap_record_writes(writes);
    cap_check_reads(reads);
    foreach (writes[i])
      cap_expect(writes[i].bresp == RespOkay, $sformatf("write at %09h response %0d", writes[i].addr, writes[i].bresp));

    updates = u_phy.ctrlupd_count;
    u_apb.read_ok(RegRefMaxPostpone, word);
    $display("%s: %0d records stored, %0d host reads, %0d host writes, %0d controller updates, largest debt %0d at the DFI, REF_MAX_POSTPONE %0d",
             test_name, capture.stored, reads.size(), writes.size(), updates, debt_largest, word);
    cap_expect(longint'(updates) >= (cycle - start) / (longint'(cfg_timing.trefi) / 2),
               $sformatf("only %0d controller updates in %0d cycles", updates, cycle - start));
    cap_expect(word <= 32'(cfg_policy.refresh_limit),
               $sformatf("REF_MAX_POSTPONE %0d above refresh_limit %0d", word, cfg_policy.refresh_limit));
    tb_check(debt_next_tick >= 0, "the end of the init table was not seen at the DFI");
  endtask

  task automatic test_update_interval_one();
    update_interval_capture(1);
  endtask

  task automatic test_update_interval_two();
    update_interval_capture(2);
  endtask

  task automatic test_update_interval_three();
    update_interval_capture(3);
  endtask

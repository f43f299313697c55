  // cases of the sideband ECC review: scrub phases, log order, inserts under capture and power bounds
  localparam int RvScrubRow = 3000;
  localparam int RvScrubCols = 8;
  localparam int RvScrubLines = RvScrubCols * BankGroups;
  localparam int RvPowerDownBound = 56;
  localparam int RvSelfRefreshBound = 239;
  localparam int RvPassCyclesMax = 3584;

  // port events of the log clear cases
  bit rv_watch = 0;
  bit rv_irq_prev = 0;
  longint rv_clear_edge = -1;
  longint rv_status_edge = -1;
  longint rv_info_edge = -1;
  longint rv_irq_rise = -1;
  longint rv_irq_fall = -1;
  longint rv_valid_cycles[$];

  always @(posedge clk) begin
    if (rv_watch) begin
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == RegEccLogClear) rv_clear_edge = cycle;
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == RegIrqStatus) rv_status_edge = cycle;
      if (apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr == RegEccUeInfo) rv_info_edge = cycle;
      if (irq && !rv_irq_prev) rv_irq_rise = cycle;
      if (!irq && rv_irq_prev) rv_irq_fall = cycle;
      for (int p = 0; p < DfiPhases; p++) if (dut_rddata_valid[p]) rv_valid_cycles.push_back(cycle);
    end
    rv_irq_prev = irq;
  end

  // Scrub lines sit in one bank index and a row that no host read uses, so a RD to that row is the
  // scrub's. Rows are followed from the ACTs on the DFI.
  bit rv_scrub_watch = 0;
  int rv_open_row[BankGroups][4];
  int rv_scrub_index = 0;
  int rv_scrub_next = 0;
  int rv_scrub_rds = 0;
  int rv_scrub_held = 0;
  int rv_shared_batches = 0;
  bit rv_form_prev = 0;

  function automatic bit rv_is_scrub_rd(input int p);
    return dut_cmd[p] == CmdRd && int'(dut_bank[p]) == rv_scrub_index &&
           rv_open_row[dut_bg[p]][dut_bank[p]] == RvScrubRow;
  endfunction

  // a host batch read on another row of a bank
  function automatic int rv_host_batch_reads(input int bg, input int bank);
    int found = 0;
    for (int i = 0; i < CFG.rq_depth; i++)
      if (probe_batch[i] && int'(probe_rq_addr[i].bg) == bg && int'(probe_rq_addr[i].bank) == bank &&
          int'(probe_rq_addr[i].row) != RvScrubRow)
        found++;
    return found;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rv_scrub_watch) begin
      for (int p = 0; p < DfiPhases; p++) if (dut_cmd[p] == CmdAct) rv_open_row[dut_bg[p]][dut_bank[p]] = int'(dut_addr[p][15:0]);
      for (int p = 0; p < DfiPhases; p++)
        if (rv_is_scrub_rd(p)) begin
          int held;
          held = rv_host_batch_reads(int'(dut_bg[p]), int'(dut_bank[p]));
          rv_scrub_rds++;
          rv_scrub_next = (int'(dut_addr[p][9:4]) * BankGroups + int'(dut_bg[p]) + 1) % RvScrubLines;
          if (held != 0) begin
            rv_scrub_held++;
            if (rv_scrub_held <= 3)
              tb_error($sformatf("scrub RD to bg %0d bank %0d with %0d host batch reads on other rows of the bank",
                                 dut_bg[p], dut_bank[p], held));
          end
        end

      // the batch bits are set on the edge after the formation
      if (rv_form_prev && rv_host_batch_reads(rv_scrub_next % BankGroups, rv_scrub_index) != 0) rv_shared_batches++;
    end
    rv_form_prev = probe_batch_form;
  end

  // read phases of capture alone, each of which must carry a RD
  bit rv_mode_watch = 0;
  bit rv_in_phase = 0;
  int rv_phase_rds = 0;
  int rv_read_phases = 0;
  int rv_prep_phases = 0;
  int rv_empty_phases = 0;
  longint rv_read_cycles = 0;
  eph_sched_pkg::eph_mode_e rv_mode_prev = eph_sched_pkg::ModeWrite;

  always @(posedge clk) begin
    if (rst_n && rv_mode_watch) begin
      for (int p = 0; p < DfiPhases; p++) if (dut_cmd[p] == CmdRd) rv_phase_rds++;
      if (probe_mode == eph_sched_pkg::ModeRead) rv_read_cycles++;
      if (probe_mode == eph_sched_pkg::ModePrep && rv_mode_prev != eph_sched_pkg::ModePrep) rv_prep_phases++;
      if (probe_mode == eph_sched_pkg::ModeRead && rv_mode_prev != eph_sched_pkg::ModeRead) begin
        if (rv_in_phase && rv_phase_rds == 0) rv_empty_phases++;
        rv_in_phase = 1;
        rv_phase_rds = 0;
        rv_read_phases++;
      end
    end
    rv_mode_prev = probe_mode;
  end

  function automatic void rv_close_phases();
    if (rv_in_phase && rv_phase_rds == 0 && probe_mode == eph_sched_pkg::ModeWrite) rv_empty_phases++;
    rv_in_phase = 0;
    rv_mode_watch = 0;
  endfunction

  // the first RD of a line from a device log index on, or -1
  function automatic int rv_first_rd(input int from_index, input eph_burst_addr_t b);
    for (int i = from_index; i < u_phy.u_device.log.size(); i++)
      if (u_phy.u_device.log[i].cmd == CmdRd && sc_log_line(i) == b) return i;
    return -1;
  endfunction

  task automatic rv_wait_rd(input int from_index, input eph_burst_addr_t b, input int timeout, output int index);
    int scanned;
    int waited = 0;
    index = rv_first_rd(from_index, b);
    while (index < 0 && waited < timeout) begin
      scanned = u_phy.u_device.log.size();
      @(posedge clk);
      waited++;
      index = rv_first_rd(scanned, b);
    end
    if (index < 0) tb_error($sformatf("%s: no RD of line %07h within %0d cycles", test_name, b, timeout));
  endtask

  // the zero-loss streams of the load model, with their skews
  task automatic rv_zero_loss_streams();
    u_streams.keep_log = 0;
    for (int s = 0; s < CFG.num_streams; s++) begin
      u_streams.configure(s, ZeroLossRate, $urandom_range(ZeroLossSkew), ZeroLossBurst, ZeroLossGap);
      u_streams.gap_left[s] = 1 + $urandom_range(ZeroLossGap + ZeroLossBurst - 1);
      u_streams.silent[s] = 0;
      u_streams.heartbeat_lag[s] = 0;
      u_streams.trigger_per_million[s] = 0;
    end
    u_streams.random_flags = 1;
  endtask

  // PHY updates of the load model until the deadline
  task automatic rv_updates(input longint until_cycle, output int updates);
    longint next = cycle + 5000;
    updates = 0;
    while (next < until_cycle) begin
      while (cycle < next) @(posedge clk);
      phy_update(128, int'(cfg_policy.phyupd_limit));
      updates++;
      next += 5000;
    end
  endtask

  task automatic rv_scrub_off();
    logic [31:0] status;
    longint start = cycle;
    sc_control(0);
    do sc_reg(RegEccStatus, status);
    while ((status & EccStatusScrubBusy) != 0 && cycle - start < 20_000);
    ecc_expect((status & EccStatusScrubBusy) == 0, "scrub line still outstanding 20000 cycles after the enable was cleared");
    wait_cycles(200);
  endtask

  task automatic rv_capture_checks();
    eph_ref_pkg::eph_ref_capture capture = cap_finish();
    cap_expect_no_loss();
    cap_check_capture(capture);
    cap_expect_no_markers(capture);
  endtask

  task automatic rv_expect_no_loss();
    logic [31:0] lost;
    u_apb.read_ok(RegLossTotal, lost);
    cap_expect(lost == 0, $sformatf("LOSS_TOTAL %0d", lost));
  endtask

  // E3: the scrub line's bank is addressed by host batch reads on other rows. With dense set, half of
  // the reads go to the scrub's bank index, which is not the load of the latency target.
  task automatic rv_scrub_host_bank(input bit dense, input longint cycles);
    eph_burst_addr_t base = burst_of(0, 2, RvScrubRow, 0, cfg_hash);
    eph_axi_txn reads[$];
    eph_axi_txn bank_reads[$];
    eph_burst_addr_t lines[$];
    longint clocks[$];
    bit read_once[eph_burst_addr_t];
    logic [31:0] reason;
    logic [31:0] corrected;
    longint start;
    longint worst;
    longint bank_worst;
    int updates;

    set_watchdog(cycles + 400_000);
    sc_write_range(base, RvScrubLines, int'(ScrubIntervalReset), int'(ScrubWaitReset));
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    ecc_set_ctrl(1);
    ecc_clear_logs();
    sc_prefill(base, RvScrubLines);
    for (int i = 0; i < RvScrubLines; i++) ecc_flip(base + i, i % 16, (7 * i) % 40);
    rv_zero_loss_streams();
    cap_arm_ok();
    wait_cycles(8);
    rv_scrub_index = 2;
    rv_scrub_next = 0;
    rv_scrub_watch = 1;
    start = cycle;
    u_streams.start();
    sc_control(1);

    // host reads of the zero-loss load, none of them in the scrub's row
    fork
      begin
        while (cycle - start < cycles) begin
          longint burst;
          eph_axi_txn t;
          bit in_bank = dense && $urandom_range(1);
          if (in_bank)
            burst = longint'(burst_of($urandom_range(BankGroups - 1), 2, 64 + $urandom_range(2047),
                                      $urandom_range(63), cfg_hash));
          else burst = 64'h2_0000 + $urandom_range(64'h3f_ffff);
          t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst), 1);
          cap_preset_lines(burst, 1);
          u_axi.start_read(t);
          reads.push_back(t);
          if (map_burst(eph_burst_addr_t'(burst), cfg_hash).bank == 2) bank_reads.push_back(t);
          wait_cycles(HostReadInterval);
        end
      end
      rv_updates(start + cycles, updates);
      cap_run(cycles, 256);
    join
    cap_wait_all(reads);
    cap_quiesce(2000);
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 50_000);
    rv_scrub_off();
    rv_scrub_watch = 0;

    rv_expect_no_loss();
    rv_capture_checks();
    cap_check_reads(reads);
    worst = 0;
    foreach (reads[i])
      if (reads[i].first_data_cycle - reads[i].accept_cycle > worst) worst = reads[i].first_data_cycle - reads[i].accept_cycle;
    if (!dense) void'(rs_check_latency(test_name, reads));
    bank_worst = 0;
    foreach (bank_reads[i])
      if (bank_reads[i].first_data_cycle - bank_reads[i].accept_cycle > bank_worst)
        bank_worst = bank_reads[i].first_data_cycle - bank_reads[i].accept_cycle;
    rs_print_slowest(test_name, reads, 5);

    // every flipped line the scrub read is written back once, and counted once
    sc_range_reads(4 * start, base, RvScrubLines, lines, clocks);
    foreach (lines[i]) read_once[lines[i]] = 1;
    foreach (read_once[b]) ecc_expect_stored(b, sc_encoded(sc_data[b]), "scrubbed line");
    u_apb.read_ok(RegEccCorrected, corrected);
    ecc_expect(corrected == 32'(read_once.num()),
               $sformatf("ECC_CORRECTED %0d, %0d lines with one flip each were scrubbed", corrected, read_once.num()));
    void'(sc_check_walk(4 * start, base, "scrub walk"));

    $display("%s: %0d host reads, %0d in the scrub's bank index, latency maximum %0d (%0d there), %0d PHY updates",
             test_name, reads.size(), bank_reads.size(), worst, bank_worst, updates);
    $display("%s: %0d scrub RDs over %0d lines, %0d batches with a host read in the next scrub line's bank",
             test_name, rv_scrub_rds, read_once.num(), rv_shared_batches);
    ecc_expect(rv_scrub_rds > 0, "the scrub read no line");
    ecc_expect(rv_shared_batches > 0, "no batch held a host read in the bank of the next scrub line");
    ecc_expect(rv_scrub_held == 0, $sformatf("%0d scrub RDs with a host batch read on another row of their bank",
                                            rv_scrub_held));
  endtask

  task automatic test_ecc_scrub_host_bank();
    rv_scrub_host_bank(0, 200_000);
  endtask

  task automatic test_ecc_scrub_host_bank_dense();
    rv_scrub_host_bank(1, 100_000);
  endtask

  // E4: scrub lines in one bank index that capture visits, on capture alone, then under saturation
  task automatic test_ecc_scrub_capture_index();
    localparam longint Cycles = 120_000;
    localparam longint Window = 25_000;
    eph_burst_addr_t base = burst_of(0, 0, RvScrubRow, 0, cfg_hash);
    eph_burst_addr_t lines[$];
    longint clocks[$];
    logic [31:0] reason;
    logic [31:0] position[2];
    longint start;
    longint spacing_max = 0;
    longint phases;
    int window_reads = 0;
    int updates;
    real utilization;

    set_watchdog(Cycles + Window + 300_000);
    sc_write_range(base, RvScrubLines, int'(ScrubIntervalReset), int'(ScrubWaitReset));
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    ecc_set_ctrl(1);
    ecc_clear_logs();
    sc_prefill(base, RvScrubLines);

    // zero-loss rate: every line needs a phase of its own
    rv_zero_loss_streams();
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    start = cycle;
    sc_control(1);
    rv_mode_watch = 1;
    fork
      rv_updates(start + Cycles, updates);
      cap_run(Cycles, 256);
    join
    rv_close_phases();
    sc_range_reads(4 * start, base, RvScrubLines, lines, clocks);
    for (int i = 1; i < clocks.size(); i++)
      if ((clocks[i] - clocks[i-1]) / 4 > spacing_max) spacing_max = (clocks[i] - clocks[i-1]) / 4;
    $display("%s: %0d scrub lines in %0d cycles, %0d cycles a line on average, %0d at most, stated at most %0d",
             test_name, lines.size(), Cycles, lines.size() > 0 ? Cycles / lines.size() : 0, spacing_max,
             RvPassCyclesMax);
    $display("%s: %0d Prep and %0d Read phases, %0d without a RD, Read mode %.2f%% of the cycles, %0d PHY updates",
             test_name, rv_prep_phases, rv_read_phases, rv_empty_phases, 100.0 * real'(rv_read_cycles) / real'(Cycles),
             updates);
    ecc_expect(longint'(lines.size()) >= Cycles / RvPassCyclesMax,
               $sformatf("%0d scrub lines in %0d cycles, the stated pass rate gives at least %0d", lines.size(), Cycles,
                         Cycles / RvPassCyclesMax));
    ecc_expect(rv_empty_phases == 0, $sformatf("%0d read phases ended without a RD", rv_empty_phases));
    void'(sc_check_walk(4 * start, base, "scrub walk on capture alone"));

    cap_quiesce(2000);
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 50_000);
    rv_expect_no_loss();
    rv_capture_checks();

    // saturated bus: the scrub makes no progress, and utilization holds
    cap_monitor_on = 0;
    cap_configure_streams(136);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    wait_cycles(2000);
    sc_reg(RegScrubPos, position[0]);
    start = cycle;
    phases = cap_wr_phases;
    wait_cycles(int'(Window));
    phases = cap_wr_phases - phases;
    sc_reg(RegScrubPos, position[1]);
    sc_range_reads(4 * start, base, RvScrubLines, lines, clocks);
    foreach (clocks[i]) if (clocks[i] < 4 * (start + Window)) window_reads++;
    utilization = real'(phases) / real'(4 * Window);
    $display("%s: saturated, %0d write data phases in %0d DRAM clocks, %.2f%%, %0d scrub RDs, SCRUB_POS %07h then %07h",
             test_name, phases, 4 * Window, 100.0 * utilization, window_reads, position[0], position[1]);
    cap_expect(utilization >= 0.85, $sformatf("utilization %.2f%% under 85%%", 100.0 * utilization));
    ecc_expect(window_reads == 0, $sformatf("%0d scrub RDs while capture saturated the bus", window_reads));
    ecc_expect(position[0] == position[1], "SCRUB_POS moved while capture saturated the bus");
    cap_quiesce();
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 20_000);
  endtask

  // A read of ECC_UE_INFO returns the log from before its access edge, so reads swept across a host
  // read's decode show the cycle in which the log takes the codeword, counted from the first read data.
  task automatic rv_take_cycle(input int trials, output longint offset);
    longint seen_min = -1;
    longint empty_max = -1;
    longint irq_offset = -1;
    ecc_log_t entry;
    eph_axi_txn t;

    for (int trial = 0; trial < trials; trial++) begin
      eph_burst_addr_t target = ecc_line(trial, 1, 1350);
      int commands;
      int index;
      logic [31:0] info;

      ecc_plant(target, random_line());
      ecc_flip(target, 0, 3, 17);
      ecc_clear_logs();
      u_apb.write_ok(RegIrqStatus, IrqEccUncorrectable);
      wait_cycles(2);
      rv_irq_rise = -1;
      rv_valid_cycles.delete();
      commands = u_phy.u_device.log.size();
      t = u_axi.new_read(ecc_id(), byte_of(target), 1);
      u_axi.start_read(t);
      rv_wait_rd(commands, target, 2000, index);
      wait_cycles(trial);
      u_apb.read_ok(RegEccUeInfo, info);
      wait_done(t);
      wait_cycles(20);
      if (rv_valid_cycles.size() == 0) begin
        ecc_expect(0, $sformatf("take trial %0d: no read data seen", trial));
        continue;
      end
      if (info[31]) begin
        if (seen_min < 0 || rv_info_edge - 1 - rv_valid_cycles[0] < seen_min) seen_min = rv_info_edge - 1 - rv_valid_cycles[0];
      end else if (rv_info_edge - rv_valid_cycles[0] > empty_max) empty_max = rv_info_edge - rv_valid_cycles[0];
      if (rv_irq_rise >= 0) begin
        if (irq_offset < 0) irq_offset = rv_irq_rise - 1 - rv_valid_cycles[0];
        ecc_expect(rv_irq_rise - 1 - rv_valid_cycles[0] == irq_offset,
                   $sformatf("take trial %0d: IRQ_STATUS set %0d cycles after the first read data, %0d before", trial,
                             rv_irq_rise - 1 - rv_valid_cycles[0], irq_offset));
      end
    end
    offset = seen_min;
    $display("%s: the log holds the codeword from %0d cycles after the first read data on, reads before showed it empty up to %0d, IRQ_STATUS set at %0d",
             test_name, seen_min, empty_max, irq_offset);
    ecc_expect(seen_min >= 0 && empty_max == seen_min,
               $sformatf("log reads do not bracket the take: empty up to %0d, taken from %0d", empty_max, seen_min));
    ecc_expect(irq_offset == seen_min,
               $sformatf("IRQ_STATUS.ECC_UNCORRECTABLE set %0d cycles after the first read data, the log takes at %0d",
                         irq_offset, seen_min));
  endtask

  // E10, first case: one uncorrectable read per trial, with the log clear swept across its decode
  task automatic rv_clear_sweep();
    localparam int Trials = 28;
    eph_burst_addr_t filler = ecc_line(0, 3, 1400);
    logic [7:0] target_syndrome = sc_syndrome(3) ^ sc_syndrome(17);
    longint offset;
    longint empty_clears[$];
    int same_cycle = 0;
    int taken = 0;
    ecc_log_t entry;
    ecc_counts_t start;
    eph_axi_txn t;

    u_apb.write_ok(RegIrqEnable, IrqEccUncorrectable);
    rv_watch = 1;
    rv_take_cycle(Trials, offset);
    ecc_plant(filler, random_line());
    ecc_flip(filler, 5, 2, 9);
    ecc_read(filler, t);

    for (int trial = 0; trial < Trials; trial++) begin
      eph_burst_addr_t target = ecc_line(trial, 2, 1300);
      logic [LineBits-1:0] data;
      logic [1:0][1:0] resp;
      int corrected;
      int flagged;
      int commands;
      int index;

      ecc_plant(target, random_line());
      ecc_flip(target, 0, 3, 17);

      // the log holds an older codeword, and the interrupt is clear
      ecc_read_log(1, entry);
      if (!entry.info[31]) ecc_read(filler, t);
      u_apb.write_ok(RegIrqStatus, IrqEccUncorrectable);
      wait_cycles(2);
      ecc_expect(!irq, $sformatf("trial %0d: irq high after clearing IRQ_STATUS", trial));
      ecc_expect(rv_irq_fall == rv_status_edge + 1,
                 $sformatf("trial %0d: irq fell %0d cycles after the clearing write", trial, rv_irq_fall - rv_status_edge));

      ecc_counts(start);
      rv_irq_rise = -1;
      rv_clear_edge = -1;
      rv_valid_cycles.delete();
      commands = u_phy.u_device.log.size();
      eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(target), 1, data, resp, corrected, flagged);
      t = u_axi.new_read(ecc_id(), byte_of(target), 1);
      u_axi.start_read(t);
      rv_wait_rd(commands, target, 2000, index);
      wait_cycles(trial);
      u_apb.write_ok(RegEccLogClear, EccLogClearUncorrectable);
      wait_done(t);
      wait_cycles(20);
      ecc_check_read(t, data, resp[0], resp[1], $sformatf("trial %0d", trial));
      ecc_expect_steps(start, 0, 1, 0, 0, $sformatf("trial %0d", trial));

      ecc_read_log(1, entry);
      if (rv_valid_cycles.size() == 0) begin
        ecc_expect(0, $sformatf("trial %0d: no read data seen", trial));
        continue;
      end
      if (entry.info[31]) begin
        taken++;
        ecc_expect_log(1, target, 0, target_syndrome, EccSourceHost, 0, $sformatf("trial %0d", trial));
        ecc_expect(rv_irq_rise >= 0, $sformatf("trial %0d: log taken without the interrupt", trial));
        ecc_expect(rv_clear_edge - rv_valid_cycles[0] <= offset,
                   $sformatf("trial %0d: log cleared %0d cycles after the first read data, later than the take at %0d",
                             trial, rv_clear_edge - rv_valid_cycles[0], offset));
        if (rv_clear_edge - rv_valid_cycles[0] == offset) same_cycle++;
      end else begin
        ecc_expect(rv_irq_rise < 0, $sformatf("trial %0d: interrupt raised, log empty", trial));
        empty_clears.push_back(rv_clear_edge - rv_valid_cycles[0]);
      end
    end

    // a log cleared after the decode stays empty; one cleared in the decode cycle takes the codeword
    foreach (empty_clears[i])
      ecc_expect(offset >= 0 && empty_clears[i] > offset,
                 $sformatf("log cleared %0d cycles after the first read data stayed empty, the take is at %0d",
                           empty_clears[i], offset));
    $display("%s: log clear sweep, %0d of %0d trials taken, %0d with the clear in the take cycle, %0d cycles after the first read data",
             test_name, taken, Trials, same_cycle, offset);
    ecc_expect(same_cycle > 0, "no trial cleared the log in its decode cycle");
    ecc_expect(empty_clears.size() > 0, "no trial cleared the log after its decode cycle");
    u_apb.write_ok(RegIrqStatus, IrqEccUncorrectable);
    u_apb.write_ok(RegIrqEnable, 0);
    rv_watch = 0;
  endtask

  // E10, second case: the end of one line and the start of the next in one decode cycle
  task automatic rv_two_lines();
    localparam int Trials = 24;
    int shared = 0;
    int first_a = 0;

    rv_watch = 1;
    for (int trial = 0; trial < Trials && shared < 3; trial++) begin
      eph_burst_addr_t first_line = burst_of(0, 1, 1500 + trial, 8 + 2 * (trial % 4), cfg_hash);
      eph_burst_addr_t second_line = first_line + 1;
      logic [LineBits-1:0] data[2];
      logic [1:0][1:0] resp[2];
      int corrected;
      int flagged;
      int commands;
      int rd_first;
      int rd_second;
      bit a_first;
      eph_axi_txn t;
      ecc_counts_t start;
      string what = $sformatf("two-line trial %0d", trial);

      // the first line's errors in its last phase, the second's in its first two
      ecc_plant(first_line, random_line());
      ecc_plant(second_line, random_line());
      ecc_flip(first_line, 14, 7);
      ecc_flip(first_line, 15, 1, 22);
      ecc_flip(second_line, 0, 4, 30);
      ecc_flip(second_line, 1, 11, 36);
      ecc_flip(second_line, 2, 35);
      ecc_flip(second_line, 3, 19);
      eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(first_line), 1, data[0], resp[0], corrected, flagged);
      eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(second_line), 1, data[1], resp[1], corrected, flagged);

      ecc_clear_logs();
      ecc_counts(start);
      wait_cycles(trial % 4);
      commands = u_phy.u_device.log.size();
      rv_valid_cycles.delete();
      t = u_axi.new_read(ecc_id(), byte_of(first_line), 3);
      u_axi.start_read(t);
      wait_done(t);
      wait_cycles(20);

      if (!t.done || t.resp.size() != 4) begin
        ecc_expect(0, $sformatf("%s: read done %0b with %0d beats", what, t.done, t.resp.size()));
        continue;
      end
      for (int beat = 0; beat < 4; beat++) begin
        ecc_expect(t.resp[beat] == resp[beat/2][beat%2],
                   $sformatf("%s: R beat %0d answered %0d, expected %0d", what, beat, t.resp[beat], resp[beat/2][beat%2]));
        ecc_expect(t.data[beat] === data[beat/2][256*(beat%2)+:256], $sformatf("%s: R beat %0d data", what, beat));
      end
      ecc_expect_steps(start, 3, 3, 0, 0, what);

      rd_first = rv_first_rd(commands, first_line);
      rd_second = rv_first_rd(commands, second_line);
      ecc_expect(rd_first >= 0 && rd_second >= 0, $sformatf("%s: RD of a line missing", what));
      a_first = rd_first < rd_second;
      if (a_first) begin
        first_a++;
        if (rv_valid_cycles.size() == 16 && rv_valid_cycles[7] == rv_valid_cycles[8]) shared++;
        ecc_expect_log(1, first_line, 15, sc_syndrome(1) ^ sc_syndrome(22), EccSourceHost, 0, what);
        ecc_expect_log(0, first_line, 14, sc_syndrome(7), EccSourceHost, 0, what);
      end else begin
        ecc_expect_log(1, second_line, 0, sc_syndrome(4) ^ sc_syndrome(30), EccSourceHost, 0, what);
        ecc_expect_log(0, second_line, 2, sc_syndrome(35), EccSourceHost, 0, what);
      end
      ecc_expect(rv_valid_cycles.size() == 16, $sformatf("%s: %0d read data phases", what, rv_valid_cycles.size()));
    end
    $display("%s: %0d two-line reads with the lower address first, %0d of them sharing a decode cycle", test_name, first_a,
             shared);
    ecc_expect(shared > 0, "no two-line read put both lines in one decode cycle");
    rv_watch = 0;
  endtask

  // E10, third case: COUNTER_CLEAR takes SCRUB_PASSES and RMW_COUNT, and leaves the logs
  task automatic rv_counter_clear();
    eph_burst_addr_t partial = ecc_line(3, 3, 1600);
    eph_burst_addr_t lines[$];
    longint clocks[$];
    logic [31:0] value;
    longint start;
    ecc_log_t log_before;
    ecc_log_t log_after;
    eph_axi_txn t;

    ecc_plant(partial, random_line());
    sc_prefill(ScBase, 4);
    ecc_read_log(1, log_before);

    ecc_rmw_expect(partial, random_line(), ecc_partial_strobes(), "first partial write");
    ecc_rmw_expect(partial, random_line(), ecc_partial_strobes(), "second partial write");
    start = 4 * cycle;
    sc_control(1);
    sc_wait_passes(2, 40_000);
    rv_scrub_off();
    sc_range_reads(start, ScBase, 4, lines, clocks);
    ecc_reg_expect(RegScrubPasses, 32'(lines.size() / 4), "SCRUB_PASSES before COUNTER_CLEAR");
    ecc_reg_expect(RegRmwCount, 2, "RMW_COUNT before COUNTER_CLEAR");

    u_apb.write_ok(RegCounterClear, 32'd1);
    ecc_reg_expect(RegScrubPasses, 0, "SCRUB_PASSES after COUNTER_CLEAR");
    ecc_reg_expect(RegRmwCount, 0, "RMW_COUNT after COUNTER_CLEAR");
    ecc_reg_expect(RegEccCorrected, 0, "ECC_CORRECTED after COUNTER_CLEAR");
    ecc_reg_expect(RegEccUncorrectable, 0, "ECC_UNCORRECTABLE after COUNTER_CLEAR");
    ecc_read_log(1, log_after);
    ecc_expect(log_after.addr == log_before.addr && log_after.info == log_before.info,
               $sformatf("COUNTER_CLEAR changed the uncorrectable log to %07h info %08h", log_after.addr,
                         log_after.info));

    // both count again from zero
    ecc_rmw_expect(partial, random_line(), ecc_partial_strobes(), "partial write after COUNTER_CLEAR");
    start = 4 * cycle;
    sc_control(1);
    sc_wait_passes(1, 40_000);
    rv_scrub_off();
    sc_range_reads(start, ScBase, 4, lines, clocks);
    ecc_reg_expect(RegScrubPasses, 32'(lines.size() / 4), "SCRUB_PASSES after a pass");
    ecc_reg_expect(RegRmwCount, 1, "RMW_COUNT after one partial write");
  endtask

  task automatic test_ecc_log_order();
    set_watchdog(300_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(ScBase, 4, 16, 32);
    ecc_bring_up();
    rv_clear_sweep();
    rv_two_lines();
    rv_counter_clear();
  endtask

  // E12: five partial writes and a queued scrub write-back under capture, with host reads on the insert port
  task automatic test_ecc_rmw_capture_scrub();
    localparam int Partials = 5;
    localparam int HostReads = 8;
    // capture writes bank index 1 when the host starts, and index 3 is free of its rows
    eph_burst_addr_t base = burst_of(0, 3, RvScrubRow, 0, cfg_hash);
    eph_burst_addr_t scrubbed = base;
    eph_burst_addr_t partial[Partials];
    eph_burst_addr_t behind = burst_of(6, 3, 3300, 20, cfg_hash);
    eph_burst_addr_t other[HostReads];
    logic [LineBits-1:0] old_line[Partials];
    logic [LineBits-1:0] chunk[Partials];
    logic [LineBytes-1:0] strobes[Partials];
    logic [LineBits-1:0] merged[Partials];
    ecc_line_t expected[Partials];
    logic [LineBits-1:0] behind_line = random_line();
    eph_axi_txn writes[Partials];
    eph_axi_txn together[Partials];
    eph_axi_txn later[Partials];
    eph_axi_txn host[HostReads];
    eph_axi_txn behind_write;
    eph_axi_txn behind_read;
    logic [31:0] reason;
    longint start;
    longint scrub_rd;
    longint writeback;
    longint first_rmw = -1;
    int read_first = 0;
    ecc_counts_t counts;

    set_watchdog(600_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(base, 8, 16, 32);
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    ecc_set_ctrl(1);
    ecc_clear_logs();
    sc_prefill(base, 8);
    ecc_flip(scrubbed, 6, 21);
    for (int i = 0; i < Partials; i++) begin
      partial[i] = burst_of(i + 1, 3, 3200 + i, 12, cfg_hash);
      old_line[i] = random_line();
      chunk[i] = random_line();
      strobes[i] = ecc_partial_strobes();
      ecc_plant(partial[i], old_line[i]);
      merged[i] = merge_line(old_line[i], chunk[i], strobes[i]);
      expected[i] = eph_ecc_ref_pkg::ecc_ref_rmw_line(ecc_stored(partial[i]), chunk[i], strobes[i]);
    end
    for (int j = 0; j < HostReads; j++) begin
      other[j] = burst_of(1 + j % 7, 2, 3100 + j, 9 + j % 5, cfg_hash);
      ecc_plant(other[j], random_line());
    end
    ecc_plant(behind, random_line());

    rv_zero_loss_streams();
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    wait_cycles(2000);
    ecc_counts(counts);
    start = 4 * cycle;
    sc_control(1);

    // The chunks start at the scrub RD, so that the fifth one is held before the write-back can
    // be inserted, and the read-modify-write reads wait for a later phase.
    sc_wait_read(scrubbed, start, 20_000, scrub_rd);

    // each chunk with a read of its line in the same cycle, and host reads of other lines beside them
    for (int i = 0; i < Partials; i++) begin
      start_line_write(ecc_id(), partial[i], chunk[i], strobes[i], writes[i]);
      together[i] = u_axi.new_read(ecc_id(), byte_of(partial[i]), 1);
      u_axi.start_read(together[i]);
    end
    start_line_write(ecc_id(), behind, behind_line, '1, behind_write);
    for (int j = 0; j < HostReads; j++) begin
      host[j] = u_axi.new_read(ecc_id(), byte_of(other[j]), 1);
      u_axi.start_read(host[j]);
    end
    foreach (writes[i]) wait_done(writes[i], 50_000);
    wait_done(behind_write, 50_000);
    foreach (together[i]) wait_done(together[i], 50_000);
    foreach (host[j]) wait_done(host[j], 50_000);
    for (int i = 0; i < Partials; i++) begin
      later[i] = u_axi.new_read(ecc_id(), byte_of(partial[i]), 1);
      u_axi.start_read(later[i]);
    end
    behind_read = u_axi.new_read(ecc_id(), byte_of(behind), 1);
    u_axi.start_read(behind_read);
    foreach (later[i]) wait_done(later[i], 50_000);
    wait_done(behind_read, 50_000);

    cap_quiesce(2000);
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 50_000);
    rv_scrub_off();
    ecc_drain();

    // the fifth chunk and the write behind it wait for the first read-modify-write's WR
    for (int i = 0; i < CFG.rmw_max; i++) begin
      longint issued = sc_first(start, CmdWr, partial[i]);
      if (issued >= 0 && (first_rmw < 0 || issued < first_rmw)) first_rmw = issued;
    end
    ecc_expect(first_rmw >= 0, "no WR of the first four read-modify-writes");
    ecc_expect(writes[Partials-1].done_cycle > first_rmw / 4,
               $sformatf("fifth partial chunk answered in cycle %0d, before the first read-modify-write's WR in %0d",
                         writes[Partials-1].done_cycle, first_rmw / 4));
    ecc_expect(behind_write.done_cycle > first_rmw / 4,
               $sformatf("write behind the fifth chunk answered in cycle %0d, before the WR in %0d",
                         behind_write.done_cycle, first_rmw / 4));

    // the write-back goes in while the fifth chunk is held, since a held chunk does not count as waiting
    writeback = scrub_rd < 0 ? -1 : sc_first(scrub_rd, CmdWr, scrubbed);
    $display("%s: scrub RD at cycle %0d, write-back WR at %0d, first read-modify-write WR at %0d, fifth chunk B at %0d",
             test_name, scrub_rd / 4, writeback / 4, first_rmw / 4, writes[Partials-1].done_cycle);
    ecc_expect(scrub_rd >= 0 && writeback >= 0, "scrubbed line not read and written back");
    ecc_expect(writes[Partials-1].accept_cycle < writeback / 4 && scrub_rd < first_rmw,
               "the write-back was not pending while the fifth chunk was held");
    ecc_expect(writeback >= 0 && writeback / 4 < writes[Partials-1].done_cycle,
               $sformatf("write-back WR in cycle %0d, after the held chunk's B in %0d", writeback / 4,
                         writes[Partials-1].done_cycle));
    ecc_expect(sc_count(start, CmdWr, scrubbed) == 1,
               $sformatf("%0d WR of the scrubbed line, its write-back alone expected", sc_count(start, CmdWr, scrubbed)));
    ecc_expect_stored(scrubbed, sc_encoded(sc_data[scrubbed]), "scrubbed line");

    // data: a read beside its chunk sees the old line or the merged one, a later read the merged one
    for (int i = 0; i < Partials; i++) begin
      logic [LineBits-1:0] seen = read_line_of(together[i]);
      ecc_expect(writes[i].bresp == RespOkay, $sformatf("partial chunk %0d answered %0d", i, writes[i].bresp));
      ecc_expect(together[i].resp.size() == 2 && together[i].resp[0] == RespOkay && together[i].resp[1] == RespOkay,
                 $sformatf("read beside chunk %0d not OKAY", i));
      ecc_expect(seen === old_line[i] || seen === merged[i],
                 $sformatf("read beside chunk %0d returned neither the old nor the merged line", i));
      if (seen === old_line[i]) read_first++;
      ecc_check_read(later[i], merged[i], RespOkay, RespOkay, $sformatf("read after chunk %0d", i));
      ecc_expect_stored(partial[i], expected[i], $sformatf("partial line %0d", i));
    end
    for (int j = 0; j < HostReads; j++) begin
      logic [LineBits-1:0] data;
      logic [1:0][1:0] resp;
      int corrected;
      int flagged;
      eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(other[j]), 1, data, resp, corrected, flagged);
      ecc_check_read(host[j], data, resp[0], resp[1], $sformatf("host read %0d", j));
    end
    ecc_check_read(behind_read, behind_line, RespOkay, RespOkay, "read of the line written behind the chunks");
    ecc_expect_stored(behind, sc_encoded(behind_line), "line written behind the chunks");
    $display("%s: %0d of %0d reads beside their chunk returned the old line", test_name, read_first, Partials);

    ecc_expect_steps(counts, 1, 0, -1, Partials, "five partial writes and a write-back");
    void'(sc_check_walk(start, base, "scrub walk"));
    rv_expect_no_loss();
    rv_capture_checks();
  endtask

  // E14: read bounds out of power-down and self-refresh on the ECC build
  int rv_latency_max = 0;

  task automatic rv_power_read(input eph_burst_addr_t b, input bit self_refresh, input string what);
    logic [LineBits-1:0] data;
    logic [1:0][1:0] resp;
    int corrected;
    int flagged;
    int bound = self_refresh ? RvSelfRefreshBound : RvPowerDownBound;
    int unsigned exits = self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx;
    eph_axi_txn t;

    eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(b), 1, data, resp, corrected, flagged);
    ecc_read(b, t, 5000);
    ecc_check_read(t, data, resp[0], resp[1], what);
    $display("%s: %s, latency %0d cycles, bound %0d", test_name, what, pw_latency(t), bound);
    if (pw_latency(t) > rv_latency_max) rv_latency_max = pw_latency(t);
    ecc_expect(pw_latency(t) <= bound, $sformatf("%s: latency %0d cycles, bound %0d", what, pw_latency(t), bound));
    ecc_expect((self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx) == exits + 1,
               $sformatf("%s: %0d exit commands", what,
                         (self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx) - exits));
  endtask

  // waits in the state, and retries when a refresh wake came first
  task automatic rv_settle(input bit self_refresh, input int delay, output bit ready);
    longint entered;
    int unsigned wakes;
    ready = 0;
    for (int attempt = 0; attempt < 4 && !ready; attempt++) begin
      pw_wait_state(self_refresh, 20_000, entered);
      if (entered < 0) return;
      wakes = u_phy.u_device.count_pdx + u_phy.u_device.count_srx;
      wait_cycles(delay);
      ready = (self_refresh ? u_phy.u_device.self_refresh : u_phy.u_device.power_down) &&
              u_phy.u_device.count_pdx + u_phy.u_device.count_srx == wakes;
    end
    ecc_expect(ready, $sformatf("no %0d quiet cycles in %s", delay, self_refresh ? "self-refresh" : "power-down"));
  endtask

  task automatic test_ecc_power_bounds();
    int pd_delays[3] = '{20, 120, 500};
    int sr_delays[2] = '{40, 400};
    eph_burst_addr_t lines[5];
    ecc_counts_t start;
    bit ready;

    set_watchdog(400_000);
    ecc_expect(pw_pd_bound() + 1 == RvPowerDownBound && pw_sr_bound() + 1 == RvSelfRefreshBound,
               $sformatf("the reset timing gives bounds of %0d and %0d on the 32-bit build", pw_pd_bound(), pw_sr_bound()));
    pw_bring_up(300, 0);
    ecc_clear_logs();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i, i % 4, 1700);
      ecc_plant(lines[i], random_line());
    end
    ecc_flip(lines[1], 9, 12);
    ecc_counts(start);

    foreach (pd_delays[i]) begin
      rv_settle(0, pd_delays[i], ready);
      if (ready) rv_power_read(lines[i], 0, $sformatf("read %0d cycles into power-down", pd_delays[i]));
    end

    pw_set_idle(300, 1500);
    foreach (sr_delays[i]) begin
      rv_settle(1, sr_delays[i], ready);
      if (ready) rv_power_read(lines[3 + i], 1, $sformatf("read %0d cycles into self-refresh", sr_delays[i]));
    end

    ecc_expect_steps(start, 1, 0, 5, 0, "power-state reads");
    ecc_reg_expect(RegLatMax, 32'(rv_latency_max), "LAT_MAX after the power-state reads");
    pw_check_counters("after the power-state reads");
  endtask

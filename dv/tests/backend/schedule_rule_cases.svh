  // reset timing with tRC at its largest and tRCD and tRAS as large as LOAD_TIMING then takes
  function automatic eph_timing_t slow_row_timing();
    eph_timing_t timing = EphTimingDdr5_4800;
    timing.trcd = 8'd216;
    timing.tras = 8'd216;
    timing.trc = 8'd255;
    return timing;
  endfunction

  // idle runs of the DFI in Read with host writes still to reach it
  bit sr_watch = 0;
  int sr_writes_accepted = 0;
  int sr_writes_issued = 0;
  int sr_idle_run = 0;
  int sr_idle_phase_max = 0;
  int sr_long_idle_phases = 0;
  longint sr_read_entry = -1;
  eph_sched_pkg::eph_mode_e sr_mode_before = eph_sched_pkg::ModeWrite;

  always @(posedge clk) begin
    if (rst_n && sr_watch) begin
      bit any_command;
      any_command = 0;
      for (int p = 0; p < DfiPhases; p++) begin
        if (eph_cmd_e'(dut_cmd[p]) != CmdNop) any_command = 1;
        if (eph_cmd_e'(dut_cmd[p]) == CmdWr) sr_writes_issued++;
      end
      if (s_axi_awvalid && s_axi_awready) sr_writes_accepted++;

      if (probe_mode == eph_sched_pkg::ModeRead && sr_mode_before != eph_sched_pkg::ModeRead) begin
        sr_read_entry = cycle;
        sr_idle_phase_max = 0;
        sr_idle_run = 0;
      end
      if (probe_mode == eph_sched_pkg::ModeRead) begin
        if (!any_command && sr_writes_accepted > sr_writes_issued) sr_idle_run++;
        else sr_idle_run = 0;
        if (sr_idle_run > sr_idle_phase_max) begin
          sr_idle_phase_max = sr_idle_run;
          if (sr_idle_run == 25) begin
            sr_long_idle_phases++;
            if (sr_long_idle_phases <= 3)
              $display("%s: Read phase from cycle %0d idle 25 cycles up to cycle %0d, %0d host writes queued",
                       test_name, sr_read_entry, cycle, sr_writes_accepted - sr_writes_issued);
          end
        end
      end
      sr_mode_before = probe_mode;
    end
  end

  // Host writes open row 40 of bank 0 in bank groups 0 to 3 and leave the write queue empty. A read to a
  // new row of another bank group and a read hit to row 40 then arrive, so W3 takes both into the batch,
  // and the first one's RD waits tRCD after its ACT in Read while host writes sent just after the reads
  // are row hits.
  task automatic test_batch_read_row_wait();
    localparam int Trials = 24;
    eph_axi_txn reads[$];
    eph_axi_txn writes[$];
    eph_burst_addr_t read_lines[$];
    int column = 0;
    // the writes arrive once W3 has taken the reads, so that they are hits through the read's wait
    localparam int WriteDelay = 6;

    set_watchdog(200_000);
    cfg_timing = slow_row_timing();
    bring_up();
    sr_watch = 1;

    for (int i = 0; i < Trials; i++) begin
      eph_burst_addr_t miss = burst_of(4 + i % 4, i % 4, 200 + i, $urandom_range(63), cfg_hash);
      eph_burst_addr_t hit = burst_of(0, 0, 40, 32 + $urandom_range(31), cfg_hash);
      eph_axi_txn opened[$];

      // rows opened by writes that have left the queue
      for (int g = 0; g < 4; g++) begin
        eph_burst_addr_t b = burst_of(g, 0, 40, column % 32, cfg_hash);
        logic [LineBits-1:0] line = random_line();
        logic [LineBytes-1:0] strobes = random_strobes();
        eph_axi_txn t;
        be_image[b] = merge_line(be_expected(b), line, strobes);
        start_line_write($urandom_range(15), b, line, strobes, t);
        writes.push_back(t);
        opened.push_back(t);
        column++;
      end
      foreach (opened[k]) wait_done(opened[k]);
      wait_quiet(100);

      for (int k = 0; k < 2; k++) begin
        eph_burst_addr_t b = (k == 0) ? miss : hit;
        eph_axi_txn t = u_axi.new_read($urandom_range(15), byte_of(b), 1);
        void'(be_expected(b));
        u_axi.start_read(t);
        reads.push_back(t);
        read_lines.push_back(b);
      end
      wait_cycles(WriteDelay);
      for (int g = 0; g < 4; g++) begin
        eph_burst_addr_t b = burst_of(g, 0, 40, column % 32, cfg_hash);
        logic [LineBits-1:0] line = random_line();
        logic [LineBytes-1:0] strobes = random_strobes();
        eph_axi_txn t;
        be_image[b] = merge_line(be_expected(b), line, strobes);
        start_line_write($urandom_range(15), b, line, strobes, t);
        writes.push_back(t);
        column++;
      end
      foreach (reads[k]) wait_done(reads[k], 4000);
      foreach (writes[k]) wait_done(writes[k], 4000);
      wait_cycles(60 + $urandom_range(60));
    end
    wait_quiet(400);
    sr_watch = 0;

    foreach (reads[i]) check_read_line(reads[i], be_expected(read_lines[i]), $sformatf("read %0d", i));
    foreach (writes[i])
      tb_check(writes[i].done && writes[i].bresp == RespOkay,
               $sformatf("write at 0x%09x: done %0b, response %0d", writes[i].addr, writes[i].done, writes[i].bresp));
    foreach (be_image[b])
      tb_check(dram_read_line(b) === be_image[b], $sformatf("DRAM line 0x%07x differs from the image", b));
    $display("batch_read_row_wait: %0d reads, %0d writes, %0d Read phases idle 25 cycles or more with writes queued",
             reads.size(), writes.size(), sr_long_idle_phases);
    tb_check(sr_long_idle_phases > 0, "no Read phase waited 25 cycles for its row with writes queued");
  endtask

  // A PHY update is held past 4,095 cycles while a write and then a read, and another pair after them,
  // wait in the queues. Once the update ends, the first write is the urgent owner and its ACT comes first.
  task automatic test_urgent_owner_long_wait();
    localparam int Hold = 4600;
    eph_burst_addr_t lines[4];
    eph_axi_txn txns[4];
    longint release_cycle;
    longint first_act = -1;
    int first_bg = -1;
    int first_bank = -1;
    int waited_long = 0;

    set_watchdog(200_000);
    cfg_timing = slow_row_timing();
    // tREFI at its largest keeps the refresh debt within the limit over the long update
    cfg_timing.trefi = 16'hffff;
    cfg_policy.refresh_limit = 4'd8;
    bring_up();
    wait_cycles(100);

    hold_scheduler();
    for (int i = 0; i < 4; i++) begin
      lines[i] = burst_of(2 * i, i, 300 + i, 5 * i, cfg_hash);
      if (i % 2 == 0) begin
        logic [LineBits-1:0] line = random_line();
        logic [LineBytes-1:0] strobes = random_strobes();
        be_image[lines[i]] = merge_line(be_expected(lines[i]), line, strobes);
        start_line_write(i, lines[i], line, strobes, txns[i]);
      end else begin
        void'(be_expected(lines[i]));
        txns[i] = u_axi.new_read(i, byte_of(lines[i]), 1);
        u_axi.start_read(txns[i]);
      end
      wait_accepted(txns[i]);
      wait_cycles(40);
    end
    while (cycle < txns[0].accept_cycle + Hold) @(posedge clk);
    release_cycle = cycle;
    release_scheduler();
    foreach (txns[i]) wait_done(txns[i], 20000);

    foreach (txns[i]) begin
      $display("urgent_owner_long_wait: %s at 0x%09x accepted in cycle %0d, %0d cycles before the release",
               txns[i].write ? "write" : "read", txns[i].addr, txns[i].accept_cycle,
               release_cycle - txns[i].accept_cycle);
      if (release_cycle - txns[i].accept_cycle > 4095) waited_long++;
    end
    foreach (u_phy.u_device.log[i])
      if (u_phy.u_device.log[i].t >= 4 * release_cycle && u_phy.u_device.log[i].cmd == CmdAct && first_act < 0) begin
        first_act = u_phy.u_device.log[i].t;
        first_bg = u_phy.u_device.log[i].bg;
        first_bank = u_phy.u_device.log[i].bank;
      end
    print_log(4 * release_cycle, 12);

    foreach (txns[i])
      if (txns[i].write) tb_check(txns[i].bresp == RespOkay, $sformatf("write %0d response %0d", i, txns[i].bresp));
      else check_read_line(txns[i], be_expected(lines[i]), $sformatf("read %0d", i));
    foreach (be_image[b])
      tb_check(dram_read_line(b) === be_image[b], $sformatf("DRAM line 0x%07x differs from the image", b));
    $display("urgent_owner_long_wait: %0d requests waited past 4,095 cycles, first ACT after the release at clock %0d to bg %0d bank %0d",
             waited_long, first_act, first_bg, first_bank);
    tb_check(waited_long == 4, $sformatf("only %0d requests waited past 4,095 cycles", waited_long));
    tb_check(first_bg == int'(map_burst(lines[0], cfg_hash).bg) && first_bank == int'(map_burst(lines[0], cfg_hash).bank),
             "the first ACT after the update is not the oldest request's");
  endtask


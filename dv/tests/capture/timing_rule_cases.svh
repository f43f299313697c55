  // precharge spacing at the DFI, every PRE and PREab of the rank
  localparam int PrechargeSpacing = 2;

  bit precharge_watch = 0;
  longint precharge_last = -1;
  int precharge_close = 0;

  always @(posedge clk) begin
    for (int p = 0; p < DfiPhases; p++) begin
      automatic longint t = 4 * cycle + p;
      automatic eph_cmd_e cmd = eph_cmd_e'(dut_cmd[p]);
      if (rst_n && precharge_watch && cmd inside {CmdPre, CmdPreab}) begin
        if (precharge_last >= 0 && t - precharge_last < PrechargeSpacing) begin
          precharge_close++;
          if (precharge_close <= 10)
            tb_error($sformatf("%s in slot %0d %0d clocks after the previous precharge (slot %0d of cycle %0d)",
                               cmd.name(), p, t - precharge_last, precharge_last % 4,
                               precharge_last / 4));
        end
        precharge_last = t;
      end
    end
  end

  // refresh debt per bank index from the REF commands at the DFI, against tREFI ticks from the end
  // of the first init table
  bit debt_watch = 0;
  int debt_init_commands = 0;
  longint debt_next_tick = -1;
  int debt_round[BanksPerGroup];
  int debt_largest = 0;
  int debt_over = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      debt_init_commands = 0;
      debt_next_tick = -1;
      foreach (debt_round[k]) debt_round[k] = 0;
    end else if (debt_watch) begin
      for (int p = 0; p < DfiPhases; p++) begin
        automatic longint t = 4 * cycle + p;
        automatic eph_cmd_e cmd = eph_cmd_e'(dut_cmd[p]);
        if (cmd == CmdNop) continue;
        if (debt_next_tick < 0) begin
          debt_init_commands++;
          if (debt_init_commands == init_table.size())
            debt_next_tick = t + longint'(init_table[init_table.size()-1].wait_clocks) + longint'(cfg_timing.trefi);
          continue;
        end
        if (cmd == CmdRefab) foreach (debt_round[k]) debt_round[k]--;
        if (cmd == CmdRefsb) debt_round[dut_bank[p]]--;
      end
      while (debt_next_tick >= 0 && 4 * cycle + 3 >= debt_next_tick) begin
        foreach (debt_round[k]) begin
          debt_round[k]++;
          if (debt_round[k] > debt_largest) debt_largest = debt_round[k];
          if (debt_round[k] > int'(cfg_policy.refresh_limit)) begin
            debt_over++;
            if (debt_over <= 10)
              tb_error($sformatf("refresh debt of bank index %0d is %0d at the tick of clock %0d, limit %0d", k,
                                 debt_round[k], debt_next_tick, cfg_policy.refresh_limit));
          end
        end
        debt_next_tick += longint'(cfg_timing.trefi);
      end
    end
  end

  // PRE and PREab one DRAM clock apart under capture and host reads to random rows
  task automatic test_precharge_spacing();
    localparam longint Cycles = 20_000;
    eph_ref_pkg::eph_ref_capture capture;
    eph_axi_txn reads[$];
    longint start;

    set_watchdog(Cycles + 100_000);
    precharge_watch = 1;
    capture_load_start(0);
    start = cycle;
    while (cycle - start < Cycles) begin
      longint burst = 64'h2_0000 + $urandom_range(64'h3f_ffff);
      eph_axi_txn t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst), 1);
      cap_preset_lines(burst, 1);
      u_axi.start_read(t);
      reads.push_back(t);
      wait_cycles(HostReadInterval);
    end
    cap_wait_all(reads);
    cap_check_reads(reads);
    capture_load_stop(capture);

    $display("%s: %0d host reads, device PRE %0d PREab %0d, %0d precharges closer than %0d clocks", test_name,
             reads.size(), u_phy.u_device.count_pre, u_phy.u_device.count_preab, precharge_close,
             PrechargeSpacing);
    tb_check(u_phy.u_device.count_pre > 0, "no PRE seen");
  endtask

  // Capture at 0.3 record a cycle with a host request every 30 cycles, every fourth a write. The run
  // ends after its cycles with requests still queued, because the updates starve the host, and the
  // largest latency is taken over the reads that finished.
  task automatic update_interval_run(input int interval);
    localparam longint Cycles = 20_000;
    localparam int Interval = 30;
    eph_axi_txn txns[$];
    longint latency_max = 0;
    longint start;
    int finished = 0;
    logic [31:0] word;

    set_watchdog(Cycles + 20_000);
    cfg_policy.refresh_limit = 4'd2;
    cfg_policy.ctrlupd_interval = 16'(interval);
    debt_watch = 1;
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    u_streams.keep_log = 0;
    cap_configure_streams(38);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();

    start = cycle;
    for (int n = 0; cycle - start < Cycles; n++) begin
      longint burst = 64'h2_0000 + $urandom_range(64'h3f_ffff);
      eph_axi_txn t;
      if (n % 4 == 3) start_line_write($urandom_range(15), eph_burst_addr_t'(burst), random_line(), '1, t);
      else begin
        t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst), 1);
        u_axi.start_read(t);
      end
      txns.push_back(t);
      wait_cycles(Interval);
    end
    u_streams.stop();

    foreach (txns[i]) begin
      if (!txns[i].done) continue;
      finished++;
      if (!txns[i].write && txns[i].first_data_cycle - txns[i].accept_cycle > latency_max)
        latency_max = txns[i].first_data_cycle - txns[i].accept_cycle;
    end
    u_apb.read_ok(RegRefMaxPostpone, word);
    $display("%s: ctrlupd_interval %0d, %0d cycles, %0d controller updates, %0d of %0d host requests done, largest read latency %0d cycles",
             test_name, interval, Cycles, u_phy.ctrlupd_count, finished, txns.size(), latency_max);
    $display("%s: largest debt %0d at the DFI, %0d ticks over the limit %0d, REF_MAX_POSTPONE %0d, device largest debt %0d",
             test_name, debt_largest, debt_over, cfg_policy.refresh_limit, word, u_phy.u_device.max_debt);
    tb_check(debt_next_tick >= 0, "the end of the init table was not seen at the DFI");
  endtask

  task automatic test_update_every_cycle_refresh();
    update_interval_run(1);
  endtask

  task automatic test_update_every_two_cycles_refresh();
    update_interval_run(2);
  endtask

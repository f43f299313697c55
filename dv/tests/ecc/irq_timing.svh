  // a host read of a line, with one APB write placed a number of cycles after its RD on the DFI
  task automatic ecc_timed_read(input eph_burst_addr_t target, input longint after_rd, input logic [11:0] addr,
                                input logic [31:0] data, output longint rd_cycle, output longint valid_cycle);
    eph_axi_txn t;
    int rds = port_rd_cycle.size();
    int waited = 0;

    rd_cycle = -1;
    valid_cycle = -1;
    t = u_axi.new_read(ecc_id(), byte_of(target), 1);
    u_axi.start_read(t);
    while (port_rd_cycle.size() == rds && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (port_rd_cycle.size() == rds) begin
      tb_error($sformatf("no RD of line 0x%07x", target));
      return;
    end
    rd_cycle = port_rd_cycle[rds];
    timing_write_at(rd_cycle + after_rd, addr, data);
    wait_done(t, 2000);
    wait_cycles(20);
    foreach (port_valid_cycle[i])
      if (port_valid_cycle[i] > rd_cycle) begin
        valid_cycle = port_valid_cycle[i];
        break;
      end
    if (valid_cycle < 0) tb_error($sformatf("no read data after the RD in cycle %0d", rd_cycle));
  endtask

  // The log takes a codeword in cycle T, counted from the first read data. A clearing write up to T leaves
  // the codeword in the log and a later one empties it, so writes alone find T.
  task automatic ecc_take_cycle(input bit kind, output longint take, output longint data_delay);
    longint kept_max = -100;
    longint empty_min = 100;
    data_delay = -1;
    for (int j = 0; j < 12; j++) begin
      eph_burst_addr_t target = ecc_line(j, 2, kind ? 1300 : 1310);
      longint rd_cycle;
      longint valid_cycle;
      longint offset;
      ecc_log_t entry;

      ecc_plant(target, random_line());
      if (kind) ecc_flip(target, 0, 3, 17);
      else ecc_flip(target, 0, 5);
      ecc_clear_logs();
      wait_cycles(4);
      ecc_timed_read(target, 10 + j, RegEccLogClear, kind ? EccLogClearUncorrectable : EccLogClearCorrectable,
                     rd_cycle, valid_cycle);
      if (valid_cycle < 0) continue;
      data_delay = valid_cycle - rd_cycle;
      offset = rd_cycle + 10 + j - valid_cycle;
      ecc_read_log(kind, entry);
      if (entry.info[31] && offset > kept_max) kept_max = offset;
      if (!entry.info[31] && offset < empty_min) empty_min = offset;
    end
    $display("%s: %s log kept the codeword for clears up to %0d cycles after the first read data, empty from %0d",
             test_name, kind ? "UE" : "CE", kept_max, empty_min);
    ecc_expect(kept_max > -100 && empty_min == kept_max + 1,
               $sformatf("%s log clears do not bracket one take cycle: kept up to %0d, empty from %0d", kind ? "UE" : "CE",
                         kept_max, empty_min));
    take = kept_max;
  endtask

  // The counter counts a codeword in the cycle its log takes it, so the interrupt is set in that cycle.
  task automatic ecc_irq_sweep(input bit kind);
    logic [31:0] mask = kind ? IrqEccUncorrectable : IrqEccCorrected;
    string name = kind ? "ECC_UNCORRECTABLE" : "ECC_CORRECTED";
    longint take;
    longint data_delay;

    ecc_take_cycle(kind, take, data_delay);
    if (data_delay < 0) return;
    irq_sweep_start();
    u_apb.write_ok(RegIrqEnable, mask);
    for (int k = -3; k <= 3; k++) begin
      eph_burst_addr_t target = ecc_line(k + 3, 2, kind ? 1320 : 1330);
      longint rd_cycle;
      longint valid_cycle;
      longint clear;

      ecc_plant(target, random_line());
      if (kind) ecc_flip(target, 0, 3, 17);
      else begin
        ecc_flip(target, 0, 5);
        u_apb.write_ok(RegCounterClear, 32'h1);
      end
      ecc_clear_logs();
      u_apb.write_ok(RegIrqStatus, mask);
      wait_cycles(4);
      clear = data_delay + take + k;
      ecc_timed_read(target, clear, RegIrqStatus, mask, rd_cycle, valid_cycle);
      if (valid_cycle < 0) continue;
      irq_check_trial(name, mask, valid_cycle + take, rd_cycle + clear);
    end
    irq_sweep_end(name);
  endtask

  // a write of ce_threshold that the counter already reaches is a crossing in the write's cycle
  task automatic ecc_irq_threshold_write();
    eph_burst_addr_t target = ecc_line(0, 2, 1340);
    logic [31:0] status;
    eph_axi_txn t;
    longint access;

    u_apb.write_ok(RegCounterClear, 32'h1);
    ecc_set_ctrl(1, 0, 5);
    ecc_plant(target, random_line());
    ecc_flip(target, 0, 9);
    ecc_read(target, t);
    u_apb.write_ok(RegIrqStatus, IrqEccCorrected);
    u_apb.write_ok(RegIrqEnable, IrqEccCorrected);
    wait_cycles(4);
    ecc_expect(!irq, "irq high with ECC_CORRECTED at 1 below a threshold of 5");
    access = cycle + 4;
    timing_write_at(access, RegEccCtrl, ecc_ctrl_word(1, 0, 1));
    wait_cycles(4);
    u_apb.read_ok(RegIrqStatus, status);
    ecc_expect((status & IrqEccCorrected) != 0, "threshold lowered to the count: ECC_CORRECTED not set");
    ecc_expect(port_irq.exists(access) && !port_irq[access] && port_irq.exists(access + 1) && port_irq[access + 1],
               $sformatf("threshold written in cycle %0d: irq %0b in that cycle, %0b in the next, first high in %0d",
                         access, port_irq[access], port_irq[access + 1], port_irq_rise(access)));
    u_apb.write_ok(RegIrqStatus, IrqEccCorrected);
    ecc_set_ctrl(1);
  endtask

  // one-line fill, so its only WR gives the cycle its data leaves the DFI
  task automatic ecc_irq_fill_done();
    irq_sweep_start();
    u_apb.write_ok(RegIrqEnable, IrqFillDone);
    for (int k = -2; k <= 2; k++) begin
      logic [31:0] reason;
      longint from;
      longint predicted;
      longint last_data;
      int writes;
      int waited = 0;

      wait_cycles(20);
      u_apb.write_ok(RegIrqStatus, IrqFillDone);
      wait_cycles(4);
      writes = port_wr_clock.size();
      from = cycle;
      dmc_command(CmdFill, reason);
      ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
      while (port_wr_clock.size() == writes && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (port_wr_clock.size() == writes) begin
        tb_error("no fill WR");
        continue;
      end
      predicted = (port_wr_clock[writes] + longint'(cfg_timing.tcwl) + BurstPhases - 1) / 4;
      timing_write_at(predicted + k, RegIrqStatus, IrqFillDone);
      wait_cycles(20);
      last_data = port_last(port_wrdata_cycle, from);
      ecc_expect(port_wr_clock.size() == writes + 1, $sformatf("%0d WRs for a one-line fill",
                                                               port_wr_clock.size() - writes));
      ecc_expect(last_data == predicted, $sformatf("last fill data phase in cycle %0d, the WR gives %0d", last_data,
                                                   predicted));
      irq_check_trial("FILL_DONE", IrqFillDone, last_data, predicted + k);
    end
    irq_sweep_end("FILL_DONE");
  endtask

  task automatic test_ecc_irq_timing();
    set_watchdog(300_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    sc_write_range(ScBase, 1, int'(ScrubIntervalReset), int'(ScrubWaitReset));
    ecc_bring_up();
    port_start();
    ecc_irq_sweep(1);
    ecc_set_ctrl(1, 0, 1);
    ecc_irq_sweep(0);
    ecc_irq_threshold_write();
    ecc_irq_fill_done();
  endtask

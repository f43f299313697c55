  // every slot the scheduler places must reach the DFI in the same slot and cycle
  bit ir_watch = 0;
  int unsigned ir_dropped = 0;
  longint ir_sched_cycle[$];
  longint ir_last_wr = -1;

  always @(posedge clk) begin
    if (rst_n && ir_watch) begin
`ifndef EPH_GATE_NETLIST
      for (int p = 0; p < DfiPhases; p++) begin
        eph_dfi_cmd_t placed;
        eph_cmd_e seen;
        placed = u_dut.sched_cmd[p];
        seen = eph_cmd_e'(dut_cmd[p]);
        if (placed.cmd == CmdNop) continue;
        ir_sched_cycle.push_back(cycle);
        if (seen != placed.cmd || dut_bg[p] != placed.bg || dut_bank[p] != placed.bank || dut_addr[p] != placed.addr) begin
          ir_dropped++;
          if (ir_dropped <= 10)
            tb_error($sformatf("scheduler %s bg%0d ba%0d in slot %0d is missing at the DFI, which carries %s",
                               placed.cmd.name(), placed.bg, placed.bank, p, seen.name()));
        end
      end
`endif
      for (int p = 0; p < DfiPhases; p++)
        if (dut_cmd[p] == 4'(CmdWr) && dut_bank[p] == '0) ir_last_wr = 4 * cycle + p;
    end
  end

  // mode register writes and an MPC, so the table leaves every bank as it found it
  function automatic void ir_table();
    init_table.delete();
    pw_table_entry(CmdMrw, 0, 0, 32'({8'd13, 8'h04}), 34);
    pw_table_entry(CmdMrw, 0, 0, 32'({8'd2, 8'h00}), 34);
    pw_table_entry(CmdMpc, 0, 0, 'h04, 72);
  endfunction

  // one read in every bank, on a row that capture leaves alone
  task automatic ir_read_banks(input int row, input string what);
    eph_axi_txn reads[$];
    eph_burst_addr_t lines[$];
    for (int b = 0; b < NumBanks; b++) begin
      eph_axi_txn t;
      lines.push_back(burst_of(b % BankGroups, b / BankGroups, row, b, cfg_hash));
      t = u_axi.new_read(b % 16, byte_of(lines[b]), 1);
      u_axi.start_read(t);
      reads.push_back(t);
    end
    foreach (reads[i]) begin
      wait_done(reads[i], 5000);
      check_read_line(reads[i], dram_read_line(lines[i]),
                      $sformatf("%s, bg%0d ba%0d", what, i % BankGroups, i / BankGroups));
    end
  endtask

  int ir_hits = 0;

  // Capture in bank index 0 until the refresh round lacks only that index, then DISARM, so that the
  // pulled-in REFsb of index 0 closes the banks capture left open. The PRE to the bank of capture's
  // last WR comes at the write-to-PRE spacing after that WR, when Done already allows RUN_INIT, and the
  // RUN_INIT write is timed so that its launch cycle falls offset cycles after the one in which the
  // scheduler places that PRE.
  task automatic ir_trial(input int round, input int offset);
    string name = $sformatf("round %0d offset %0d", round, offset);
    int unsigned device_errors = u_phy.u_device.errors;
    int write_to_pre = int'(cfg_timing.tcwl) + 8 + int'(cfg_timing.twr);
    logic [31:0] reason;
    logic [31:0] state;
    longint armed;
    longint disarm;
    longint pre_cycle;
    longint accept;
    longint table_first;
    int placed_late = 0;
    string near = "";
    int tries = 0;
    int waited = 0;

    // the round waits only for capture's index
    dmc_command(CmdArm, reason);
    tb_check(reason == ErrNone, $sformatf("%s: ARM refused, reason %0d", name, reason));
    armed = cycle;
    cap_configure_streams(16);
    u_streams.start();
    forever begin
      int others = 0;
      for (int k = 1; k < BanksPerGroup; k++)
        if (count_commands(4 * armed, 4 * cycle, CmdRefsb, -1, k) > 0) others++;
      if (others == BanksPerGroup - 1 || cycle - armed > 4000) break;
      wait_cycles(8);
    end

    // close writes to every bank group of index 0, then DISARM
    cap_configure_streams(80);
    wait_cycles(48);
    dmc_command(CmdDisarm, reason);
    disarm = pw_cmd_cycle;
    u_streams.stop();
    tb_check(reason == ErrNone, $sformatf("%s: DISARM refused, reason %0d", name, reason));
    while (cycle - ir_last_wr / 4 < 8 || cycle - disarm < 4) @(posedge clk);

    // the PRE reaches the DFI in pre_cycle, a cycle after it is placed
    pre_cycle = (ir_last_wr + longint'(write_to_pre)) / 4;
    while (cycle < pre_cycle - 4 + offset) @(posedge clk);
    ir_sched_cycle.delete();
    do begin
      pw_start_table(reason);
      tries++;
    end while (reason == ErrLocked && tries < 20);
    accept = pw_cmd_cycle;
    tb_check(reason == ErrNone, $sformatf("%s: RUN_INIT refused, reason %0d", name, reason));
    if (reason != ErrNone) return;

    while (!u_phy.u_device.initialized && waited++ < 2000) @(posedge clk);
    do u_apb.read_ok(RegState, state);
    while ((state & (StateInitBusy | StateInitDone)) != StateInitDone && waited++ < 4000);
    tb_check(u_phy.u_device.initialized && (state & StateInitBusy) == 0,
             $sformatf("%s: init table not played, STATE 0x%08x", name, state));

    // scheduler commands placed from the launch cycle on, before the table
    table_first = u_phy.u_device.init_first_t / 4;
    foreach (ir_sched_cycle[i])
      if (ir_sched_cycle[i] < table_first) begin
        if (ir_sched_cycle[i] >= accept + 2) placed_late++;
        near = {near, $sformatf(" %0d", ir_sched_cycle[i] - accept)};
      end
    if (placed_late > 0) ir_hits++;
    $display("%s: %s: DISARM in %0d, last WR at clock %0d, RUN_INIT in %0d after %0d tries; from it, PRE expected in %0d, scheduler commands in%s",
             test_name, name, disarm, ir_last_wr, accept, tries, pre_cycle - accept, near);

    ir_read_banks(100 + 20 * round + offset, name);
    tb_check(u_phy.u_device.errors == device_errors,
             $sformatf("%s: %0d device model errors", name, u_phy.u_device.errors - device_errors));
  endtask

  // RUN_INIT accepted while a refresh closes banks, swept over the end of the PRE train
  task automatic test_run_init_refresh_close();
    int unsigned refreshes;

    set_watchdog(200_000);
`ifdef EPH_GATE_NETLIST
    tb_error("sched_cmd is not in the netlist");
`endif
    ir_watch = 1;
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    bring_up();
    ir_table();
    pw_write_table();
    for (int round = 0; round < 2; round++)
      for (int offset = -9; offset <= 2; offset++) ir_trial(round, offset);

    // refresh over a few tREFI, and every bank read again
    refreshes = u_phy.u_device.count_refab + u_phy.u_device.count_refsb;
    for (int i = 0; i < 3; i++) begin
      wait_cycles(int'(cfg_timing.trefi) / 4);
      ir_read_banks(90 + i, $sformatf("tREFI %0d after the trials", i));
    end
    tb_check(u_phy.u_device.count_refab + u_phy.u_device.count_refsb > refreshes,
             "no refresh in the three tREFI after the trials");

    $display("%s: %0d trials with a scheduler command placed from the RUN_INIT launch cycle on, %0d slots missing at the DFI",
             test_name, ir_hits, ir_dropped);
    tb_check(ir_hits >= 2, $sformatf("only %0d trials placed a scheduler command from the launch cycle on", ir_hits));
  endtask

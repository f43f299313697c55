  // power-down and self-refresh at the top level
  longint pw_cmd_cycle = -1;
  bit pw_cmd_req = 0;
  bit pw_cmd_ack = 0;
  bit pw_cmd_ctrl = 0;
  int pw_ctrl_in_table = 0;
  longint pw_ctrl_last_rise = -1;
  bit pw_ctrl_prev = 0;

  // update handshakes as they stood when a CMD write completed, and controller requests in a table
  always @(posedge clk) begin
    if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == RegCmd) begin
      pw_cmd_cycle = cycle;
      pw_cmd_req = dfi_phyupd_req;
      pw_cmd_ack = dfi_phyupd_ack;
      pw_cmd_ctrl = dfi_ctrlupd_req || dfi_ctrlupd_ack;
    end
    if (rst_n && dfi_ctrlupd_req && !pw_ctrl_prev) begin
      pw_ctrl_last_rise = cycle;
      if ((u_phy.u_device.init_index > 0 && !u_phy.u_device.initialized) ||
          (u_phy.u_device.initialized && 4 * cycle < u_phy.u_device.init_prev_t + u_phy.u_device.init_prev_wait))
        pw_ctrl_in_table++;
    end
    pw_ctrl_prev = dfi_ctrlupd_req;
  end

  function automatic int pw_cycles(input int clocks);
    return (clocks + 3) / 4;
  endfunction

  // read latency out of each state, AR handshake to first R beat, in cycles
  function automatic int pw_pd_bound();
    return pw_cycles(int'(cfg_timing.tpd) + int'(cfg_timing.txp) + int'(cfg_timing.trcd) + int'(cfg_timing.tcl) +
                     8) + 24;
  endfunction

  function automatic int pw_sr_bound();
    return pw_cycles(int'(cfg_timing.tcsr) + int'(cfg_timing.txs) + int'(cfg_timing.trcd) + int'(cfg_timing.tcl) +
                     8) + 24;
  endfunction

  task automatic pw_bring_up(input int idle_pd, input int idle_sr, input int limit = 4);
    cfg_policy.idle_pd = 16'(idle_pd);
    cfg_policy.idle_sr = 16'(idle_sr);
    cfg_policy.refresh_limit = 4'(limit);
    bring_up();
  endtask

  // new idle thresholds through LOAD_TIMING, once no write is in flight
  task automatic pw_set_idle(input int idle_pd, input int idle_sr);
    logic [31:0] reason;
    logic [31:0] state;
    int polls = 0;
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while ((state & StateWritesBusy) != 0 && polls < 5000);
    cfg_policy.idle_pd = 16'(idle_pd);
    cfg_policy.idle_sr = 16'(idle_sr);
    u_apb.write_ok(RegIdle, {cfg_policy.idle_sr, cfg_policy.idle_pd});
    dmc_command(CmdLoadTiming, reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING with idle %0d/%0d refused, reason %0d", idle_pd,
                                          idle_sr, reason));
  endtask

  task automatic pw_power(output logic [1:0] power);
    logic [31:0] state;
    u_apb.read_ok(RegState, state);
    power = state_power(state);
  endtask

  // polls STATE.POWER; seen is the cycle it matched, or -1
  task automatic pw_wait_power(input logic [1:0] want, input int timeout, output longint seen);
    logic [1:0] power;
    longint start = cycle;
    seen = -1;
    forever begin
      pw_power(power);
      if (power == want) begin
        seen = cycle;
        return;
      end
      if (cycle - start > timeout) begin
        tb_error($sformatf("STATE.POWER %0d, still not %0d after %0d cycles", power, want, timeout));
        return;
      end
    end
  endtask

  task automatic pw_expect_power(input logic [1:0] want, input string when);
    logic [1:0] power;
    pw_power(power);
    tb_check(power == want, $sformatf("STATE.POWER %0d %s, expected %0d", power, when, want));
  endtask

  // newest command of a kind in the device log, in DRAM clocks
  function automatic longint pw_last(input eph_cmd_e cmd);
    for (int i = u_phy.u_device.log.size() - 1; i >= 0; i--)
      if (u_phy.u_device.log[i].cmd == cmd) return u_phy.u_device.log[i].t;
    return -1;
  endfunction

  function automatic int unsigned pw_entries(input bit self_refresh);
    return self_refresh ? u_phy.u_device.count_sre : u_phy.u_device.count_pde;
  endfunction

  // waits for the next PDE or SRE; returns its clock, or -1
  task automatic pw_wait_entry(input bit self_refresh, input longint timeout, output longint t);
    int unsigned previous = pw_entries(self_refresh);
    longint start = cycle;
    t = -1;
    while (pw_entries(self_refresh) == previous && cycle - start <= timeout) @(posedge clk);
    if (pw_entries(self_refresh) != previous) t = pw_last(self_refresh ? CmdSre : CmdPde);
    else tb_error($sformatf("no %s within %0d cycles", self_refresh ? "SRE" : "PDE", timeout));
  endtask

  // waits until the device is in the state, now or later; returns the entry clock, or -1
  task automatic pw_wait_state(input bit self_refresh, input longint timeout, output longint t);
    longint start = cycle;
    t = -1;
    while (!(self_refresh ? u_phy.u_device.self_refresh : u_phy.u_device.power_down) && cycle - start <= timeout)
      @(posedge clk);
    if (self_refresh ? u_phy.u_device.self_refresh : u_phy.u_device.power_down) t = u_phy.u_device.entry_t;
    else tb_error($sformatf("not in %s within %0d cycles", self_refresh ? "self-refresh" : "power-down", timeout));
  endtask

  // the entry counters against the commands the device saw
  task automatic pw_check_counters(input string when);
    logic [31:0] pd_entries;
    logic [31:0] sr_entries;
    u_apb.read_ok(RegPdEntries, pd_entries);
    u_apb.read_ok(RegSrEntries, sr_entries);
    tb_check(pd_entries == u_phy.u_device.count_pde,
             $sformatf("PD_ENTRIES %0d %s, device saw %0d PDE", pd_entries, when, u_phy.u_device.count_pde));
    tb_check(sr_entries == u_phy.u_device.count_sre,
             $sformatf("SR_ENTRIES %0d %s, device saw %0d SRE", sr_entries, when, u_phy.u_device.count_sre));
  endtask

  task automatic pw_read(input eph_burst_addr_t b, input string what, output eph_axi_txn t);
    t = u_axi.new_read(1, byte_of(b), 1);
    u_axi.start_read(t);
    wait_done(t, 5000);
    check_read_line(t, be_expected(b), what);
  endtask

  function automatic int pw_latency(input eph_axi_txn t);
    return int'(t.first_data_cycle - t.accept_cycle);
  endfunction

  // a closed-bank read on the active bus, for comparison
  task automatic pw_active_read(input int row);
    eph_axi_txn t;
    pw_read(burst_of(0, 3, row, 5, cfg_hash), "active read", t);
    $display("power: closed-bank read on the active bus, %0d cycles", pw_latency(t));
  endtask

  // a read that wakes the bus, against the bound of its state
  task automatic pw_wake_read(input eph_burst_addr_t b, input bit self_refresh, input string what,
                              output eph_axi_txn t);
    int bound = self_refresh ? pw_sr_bound() : pw_pd_bound();
    int unsigned exits = self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx;
    pw_read(b, what, t);
    $display("power: %s, latency %0d cycles, bound %0d", what, pw_latency(t), bound);
    tb_check(pw_latency(t) <= bound, $sformatf("%s: latency %0d cycles, bound %0d", what, pw_latency(t), bound));
    tb_check((self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx) == exits + 1,
             $sformatf("%s: %0d exit commands", what,
                       (self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx) - exits));
  endtask

  task automatic pw_write_table();
    foreach (init_table[i]) begin
      eph_dfi_cmd_t cmd;
      cmd.cmd = init_table[i].cmd;
      cmd.bg = init_table[i].bg;
      cmd.bank = init_table[i].bank;
      cmd.addr = init_table[i].addr;
      u_apb.write_init_entry(i, cmd, init_table[i].wait_clocks);
    end
    u_apb.write_ok(RegInitLen, 32'(init_table.size()));
  endtask

  task automatic pw_play_table(output logic [31:0] reason, input int timeout = 20000);
    pw_write_table();
    pw_run_table(reason, timeout);
  endtask

  // RUN_INIT of the written table. A command that the scheduler picked before the launch cycle reaches
  // the DFI up to 4 cycles after it, so the device model takes the table from the cycle after those.
  task automatic pw_start_table(output logic [31:0] reason);
    bit was_initialized = u_phy.u_device.initialized;
    bit was_running = u_phy.u_device.refresh_running;
    u_phy.u_device.expect_init(init_table);
    u_phy.u_device.init_after = 64'sh7fff_ffff_ffff_ffff;
    dmc_command(CmdRunInit, reason);
    u_phy.u_device.init_after = 4 * (pw_cmd_cycle + 6);
    if (reason == ErrNone) return;
    u_phy.u_device.initialized = was_initialized;
    u_phy.u_device.refresh_running = was_running;
  endtask

  // RUN_INIT of the written table, finished when every entry has been seen and INIT_BUSY is low
  task automatic pw_run_table(output logic [31:0] reason, input int timeout = 20000);
    logic [31:0] state;
    longint start = cycle;
    pw_start_table(reason);
    if (reason != ErrNone) return;
    while (!u_phy.u_device.initialized && cycle - start < timeout) @(posedge clk);
    pw_check_table_start();
    do u_apb.read_ok(RegState, state);
    while ((state & (StateInitBusy | StateInitDone)) != StateInitDone && cycle - start < timeout);
    tb_check(u_phy.u_device.initialized && (state & StateInitBusy) == 0,
             $sformatf("init table not played within %0d cycles, STATE 0x%08x", timeout, state));
  endtask

  // the player quiesces and waits tRFC + tCWL + 8 + tWR before the first entry
  function automatic void pw_check_table_start();
    longint first = u_phy.u_device.init_first_t;
    longint hold = longint'(cfg_timing.trfc) + longint'(cfg_timing.tcwl) + 8 + longint'(cfg_timing.twr);
    $display("power: first init entry %0d clocks after the RUN_INIT write, %0d required", first - 4 * pw_cmd_cycle,
             hold);
    tb_check(first >= 4 * pw_cmd_cycle + hold - 4,
             $sformatf("first init entry %0d clocks after RUN_INIT, tRFC + tCWL + 8 + tWR is %0d",
                       first - 4 * pw_cmd_cycle, hold));
  endfunction

  function automatic void pw_table_entry(input eph_cmd_e cmd, input int bg, input int bank, input int addr,
                                         input int wait_clocks);
    init_entry_t entry = '{cmd: cmd, bg: 3'(bg), bank: 2'(bank), addr: 18'(addr), wait_clocks: wait_clocks};
    init_table.push_back(entry);
  endfunction

  // model checks of the power states, with the controller's DFI outputs bypassed
  task automatic test_power_model_selftest();
    eph_timing_t timing = cfg_timing;
    int xs = int'(cfg_timing.txs);
    longint t0;
    int device_before;
    int phy_before;

    direct_dfi = 1;
    u_phy.u_device.set_timing(cfg_timing, 4);
    u_phy.u_device.initialized = 1;
    wait_cycles(4);

    // legal: write, recovery, PRE, PDE and PDX, then REFab, SRE and SRX
    t0 = 4 * (cycle + 8);
    direct_issue(t0, CmdAct, 0, 0, 5);
    direct_issue(t0 + 39, CmdWr, 0, 0, 3 << 4, pattern_line(2));
    direct_issue(t0 + 157, CmdPre, 0, 0, 0);
    direct_issue(t0 + 196, CmdPde, 0, 0, 0);
    direct_issue(t0 + 214, CmdPdx, 0, 0, 0);
    direct_issue(t0 + 232, CmdAct, 1, 2, 6);
    direct_issue(t0 + 309, CmdPre, 1, 2, 0);
    direct_issue(t0 + 348, CmdRefab, 0, 0, 0);
    direct_issue(t0 + 732, CmdSre, 0, 0, 0);
    direct_issue(t0 + 768, CmdSrx, 0, 0, 0);
    direct_issue(t0 + 768 + xs, CmdAct, 0, 0, 5);
    direct_issue(t0 + 845 + xs, CmdPre, 0, 0, 0);
    wait_cycles(230 + xs / 4);
    expect_errors("legal power sequence", 0, 0, 0, 0);
    tb_check(u_phy.u_device.count_pde == 1 && u_phy.u_device.count_pdx == 1 && u_phy.u_device.count_sre == 1 &&
             u_phy.u_device.count_srx == 1, "power commands not counted");

    u_phy.u_device.quiet = 1;
    u_phy.quiet = 1;

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdAct, 2, 0, 7);
    direct_issue(t0 + 80, CmdPde, 0, 0, 0);
    direct_issue(t0 + 98, CmdPdx, 0, 0, 0);
    direct_issue(t0 + 116, CmdPre, 2, 0, 0);
    wait_cycles(40);
    expect_errors("PDE with a bank open", device_before, phy_before, 1, 0);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdPreab, 0, 0, 0);
    direct_issue(t0 + 20, CmdPde, 0, 0, 0);
    direct_issue(t0 + 38, CmdPdx, 0, 0, 0);
    wait_cycles(20);
    expect_errors("PDE within tRP of PREab", device_before, phy_before, 1, 0);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdRefab, 0, 0, 0);
    direct_issue(t0 + 100, CmdPde, 0, 0, 0);
    direct_issue(t0 + 118, CmdPdx, 0, 0, 0);
    wait_cycles(140);
    expect_errors("PDE within tRFC of REFab", device_before, phy_before, 1, 0);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdRefsb, 0, 1, 0);
    direct_issue(t0 + 100, CmdSre, 0, 0, 0);
    direct_issue(t0 + 136, CmdSrx, 0, 0, 0);
    wait_cycles(50 + xs / 4);
    expect_errors("SRE within tRFCsb of REFsb", device_before, phy_before, 1, 0);

    // the early PREab is flagged too
    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdAct, 3, 3, 9);
    direct_issue(t0 + 39, CmdWr, 3, 3, 1 << 4, pattern_line(3));
    direct_issue(t0 + 89, CmdPreab, 0, 0, 0);
    direct_issue(t0 + 128, CmdPde, 0, 0, 0);
    direct_issue(t0 + 146, CmdPdx, 0, 0, 0);
    wait_cycles(60);
    expect_errors("PDE before write recovery", device_before, phy_before, 2, 0);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdPde, 0, 0, 0);
    direct_issue(t0 + 14, CmdPdx, 0, 0, 0);
    direct_issue(t0 + 32, CmdSre, 0, 0, 0);
    direct_issue(t0 + 52, CmdSrx, 0, 0, 0);
    wait_cycles(30 + xs / 4);
    expect_errors("PDX before tPD, SRX before tCSR", device_before, phy_before, 2, 0);

    // tCPDED alone needs a tPD below it
    timing.tpd = 4;
    u_phy.u_device.set_timing(timing, 4);
    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdPde, 0, 0, 0);
    direct_issue(t0 + 8, CmdPdx, 0, 0, 0);
    wait_cycles(20);
    expect_errors("PDX within tCPDED", device_before, phy_before, 1, 0);
    u_phy.u_device.set_timing(cfg_timing, 4);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdPde, 0, 0, 0);
    direct_issue(t0 + 20, CmdMrw, 0, 0, {8'd13, 8'h04});
    direct_issue(t0 + 30, CmdPdx, 0, 0, 0);
    direct_issue(t0 + 40, CmdAct, 4, 0, 3);
    direct_issue(t0 + 117, CmdPre, 4, 0, 0);
    wait_cycles(50);
    expect_errors("MRW in power-down, ACT before tXP", device_before, phy_before, 2, 0);

    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdSre, 0, 0, 0);
    direct_issue(t0 + 40, CmdAct, 5, 0, 3);
    direct_issue(t0 + 60, CmdSrx, 0, 0, 0);
    direct_issue(t0 + 260, CmdPre, 5, 0, 0);
    direct_issue(t0 + 60 + xs, CmdPreab, 0, 0, 0);
    wait_cycles(40 + xs / 4);
    expect_errors("ACT in self-refresh, PRE before tXS", device_before, phy_before, 2, 0);

    // a read enable in power-down has no RD either
    t0 = 4 * (cycle + 8);
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdPde, 0, 0, 0);
    direct_enables[t0 + 8] = 1;
    direct_issue(t0 + 40, CmdPdx, 0, 0, 0);
    wait_cycles(30);
    expect_errors("read enable in power-down", device_before, phy_before, 0, 2);

    // refresh account: running in power-down, frozen in self-refresh, restarted at SRX
    timing.tpd = cfg_timing.tpd;
    timing.trefi = 16'd400;
    u_phy.u_device.set_timing(timing, 2);
    foreach (u_phy.u_device.debt[k]) u_phy.u_device.debt[k] = 0;
    u_phy.u_device.refresh_running = 1;
    t0 = 4 * (cycle + 8);
    u_phy.u_device.next_tick = t0 + 100;
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0 + 40, CmdPde, 0, 0, 0);
    direct_issue(t0 + 1100, CmdPdx, 0, 0, 0);
    wait_cycles(290);
    expect_errors("refresh deadline missed in power-down", device_before, phy_before, 4, 0);

    foreach (u_phy.u_device.debt[k]) u_phy.u_device.debt[k] = 0;
    t0 = 4 * (cycle + 8);
    u_phy.u_device.next_tick = t0 + 200;
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0 + 20, CmdSre, 0, 0, 0);
    direct_issue(t0 + 2020, CmdSrx, 0, 0, 0);
    wait_cycles(520);
    expect_errors("self-refresh over five intervals", device_before, phy_before, 0, 0);
    tb_check(u_phy.u_device.next_tick == t0 + 2420,
             $sformatf("next refresh due at clock %0d after SRX at %0d, expected %0d", u_phy.u_device.next_tick,
                       t0 + 2020, t0 + 2420));
    foreach (u_phy.u_device.debt[k])
      tb_check(u_phy.u_device.debt[k] == 0, $sformatf("debt %0d on index %0d after SRX", u_phy.u_device.debt[k], k));

    // a round owed for longer than the slack must be paid before SRE
    wait_cycles(xs / 4);
    t0 = 4 * (cycle + 8);
    foreach (u_phy.u_device.debt[k]) u_phy.u_device.debt[k] = 0;
    u_phy.u_device.debt[2] = 1;
    u_phy.u_device.last_tick = t0 - 1000;
    u_phy.u_device.next_tick = t0 + 300;
    device_before = int'(u_phy.u_device.errors);
    phy_before = int'(u_phy.errors);
    direct_issue(t0, CmdSre, 0, 0, 0);
    direct_issue(t0 + 36, CmdSrx, 0, 0, 0);
    wait_cycles(20);
    expect_errors("SRE with a round owed", device_before, phy_before, 1, 0);
    u_phy.u_device.refresh_running = 0;

    wait_cycles(120);
    u_phy.u_device.errors = 0;
    u_phy.errors = 0;
    u_phy.u_device.quiet = 0;
    u_phy.quiet = 0;
    direct_dfi = 0;
  endtask

  // the PDE of an idle period that began at idle_start, with its delay checked
  task automatic pw_pd_after_idle(input longint idle_start, input int idle_pd, input string what,
                                  output longint pde_t);
    int delay;
    pw_wait_entry(0, idle_pd + 2000, pde_t);
    if (pde_t < 0) return;
    delay = int'(pde_t / 4 - idle_start);
    $display("power: %s, PDE %0d cycles into the idle period, idle_pd %0d", what, delay, idle_pd);
    tb_check(delay >= idle_pd, $sformatf("%s: PDE %0d cycles into the idle period, idle_pd %0d", what, delay,
                                         idle_pd));
    tb_check(delay <= idle_pd + pw_cycles(int'(cfg_timing.trp) + int'(cfg_timing.trfc)) + 16,
             $sformatf("%s: PDE %0d cycles into the idle period, idle_pd %0d", what, delay, idle_pd));
  endtask

  // power-down after idle_pd idle cycles, left by host reads
  task automatic test_pd_entry_exit();
    int idle_pd = 400;
    longint idle_start;
    longint pde_t;
    longint seen;
    eph_axi_txn t;

    set_watchdog(200_000);
    pw_bring_up(idle_pd, 0);
    pw_expect_power(PowerActive, "after init");
    pw_active_read(500);
    idle_start = cycle;
    pw_pd_after_idle(idle_start, idle_pd, "first entry", pde_t);
    if (pde_t < 0) return;
    pw_wait_power(PowerDown, 64, seen);
    pw_check_counters("in power-down");

    // a read some time into power-down
    wait_cycles(60);
    pw_wake_read(burst_of(4, 3, 500, 5, cfg_hash), 0, "read in power-down", t);
    tb_check(pw_last(CmdPdx) / 4 >= t.accept_cycle - 2, "PDX ahead of the read that woke the bus");
    pw_expect_power(PowerActive, "after the read");

    // a read accepted as PDE issues, so tPD holds the exit
    idle_start = cycle;
    pw_pd_after_idle(idle_start, idle_pd, "second entry", pde_t);
    if (pde_t < 0) return;
    pw_wake_read(burst_of(5, 3, 500, 5, cfg_hash), 0, "read at PDE", t);
    $display("pd_entry_exit: PDX %0d clocks after PDE", pw_last(CmdPdx) - pde_t);

    // a read that arrives while the block enters power-down returns it to the active state
    idle_start = cycle;
    wait_cycles(idle_pd + 2);
    begin
      int unsigned entries = u_phy.u_device.count_pde;
      int bound = pw_pd_bound() + pw_cycles(int'(cfg_timing.trfc));
      t = u_axi.new_read(1, byte_of(burst_of(6, 3, 500, 5, cfg_hash)), 1);
      u_axi.start_read(t);
      wait_done(t, 2000);
      check_read_line(t, be_expected(burst_of(6, 3, 500, 5, cfg_hash)), "read during entry");

      // the entry's PREab may follow a refresh, so the read may wait out tRFC as well
      $display("pd_entry_exit: read during entry, latency %0d cycles, bound %0d, %0d PDE after it arrived",
               pw_latency(t), bound, u_phy.u_device.count_pde - entries);
      tb_check(pw_latency(t) <= bound, $sformatf("read during entry: latency %0d cycles, bound %0d", pw_latency(t),
                                                 bound));
      tb_check(u_phy.u_device.count_pdx == u_phy.u_device.count_pde, "power-down not left for the read during entry");
    end
    pw_expect_power(PowerActive, "after the read during entry");
    pw_check_counters("after three entries");

    // idle_pd 0 turns power-down off
    pw_set_idle(0, 0);
    begin
      int unsigned previous = u_phy.u_device.count_pde;
      wait_cycles(3 * idle_pd);
      tb_check(u_phy.u_device.count_pde == previous, "PDE with idle_pd 0");
      pw_expect_power(PowerActive, "with idle_pd 0");
    end
  endtask

  // self-refresh after idle_sr, owed rounds paid first, left by a read, by ARM and by RUN_INIT
  task automatic test_sr_entry_exit();
    int idle_pd = 300;
    int idle_sr = idle_pd + pw_cycles(7 * int'(cfg_timing.trefi) / 2);
    longint idle_start;
    longint sre_t;
    longint seen;
    int delay;
    int owed = 0;
    eph_axi_txn t;
    eph_ref_pkg::eph_ref_capture capture;
    eph_buffer_cfg_t buffer = cap_buffer(64'h2000, 512, 0, 300);
    logic [31:0] reason;

    set_watchdog(400_000);
    cfg_buffer = buffer;
    pw_bring_up(idle_pd, idle_sr, 2);
    cap_model.set_buffer(buffer);
    cap_monitor_on = 1;
    pw_active_read(600);
    idle_start = cycle;

    // the debt when the idle count reaches idle_sr
    wait_cycles(idle_sr);
    foreach (u_phy.u_device.debt[k]) if (u_phy.u_device.debt[k] > owed) owed = u_phy.u_device.debt[k];
    tb_check(u_phy.u_device.count_sre == 0, "SRE before idle_sr idle cycles");
    pw_wait_state(1, 2000, sre_t);
    if (sre_t < 0) return;
    delay = int'(sre_t / 4 - idle_start);
    $display("sr_entry_exit: SRE %0d cycles after the last read, idle_sr %0d, %0d rounds owed at idle_sr, %0d refreshes between",
             delay, idle_sr, owed, count_commands(4 * (idle_start + idle_sr), sre_t, CmdRefsb, -1, -1) +
             count_commands(4 * (idle_start + idle_sr), sre_t, CmdRefab, -1, -1));
    tb_check(delay >= idle_sr, $sformatf("SRE %0d cycles into the idle period, idle_sr %0d", delay, idle_sr));
    tb_check(u_phy.u_device.count_pde >= 1, "no power-down before self-refresh");
    if (owed <= 0) $display("sr_entry_exit: no round was owed at idle_sr, so the payment before SRE was not exercised");
    pw_wait_power(PowerSelfRefresh, 64, seen);
    pw_check_counters("in self-refresh");

    // exit by a host read
    wait_cycles(100);
    pw_wake_read(burst_of(4, 3, 600, 5, cfg_hash), 1, "read in self-refresh", t);
    idle_start = cycle;
    pw_expect_power(PowerActive, "after the read");

    // shorter thresholds for the rest
    idle_sr = 1500;
    pw_set_idle(idle_pd, idle_sr);

    // a read on the way from power-down to self-refresh returns the block to the active state
    wait_cycles(idle_sr - 2 - int'(cycle - idle_start));
    begin
      int unsigned exits = u_phy.u_device.count_pdx;
      int unsigned entries = u_phy.u_device.count_sre;
      longint start = cycle;
      while (u_phy.u_device.count_pdx == exits && u_phy.u_device.count_sre == entries && cycle - start < 200)
        @(posedge clk);
      tb_check(u_phy.u_device.count_pdx != exits, "power-down not left on the way to self-refresh");
      t = u_axi.new_read(1, byte_of(burst_of(5, 3, 600, 5, cfg_hash)), 1);
      u_axi.start_read(t);
      wait_done(t, 2000);
      check_read_line(t, be_expected(burst_of(5, 3, 600, 5, cfg_hash)), "read on the way to self-refresh");
      $display("sr_entry_exit: read on the way to self-refresh, latency %0d cycles, %0d SRE after the PDX",
               pw_latency(t), u_phy.u_device.count_sre - entries);
      tb_check(pw_latency(t) <= pw_sr_bound(), $sformatf("read on the way to self-refresh: latency %0d cycles, bound %0d",
                                                         pw_latency(t), pw_sr_bound()));
      tb_check(!u_phy.u_device.self_refresh, "self-refresh not left for the read");
    end
    pw_expect_power(PowerActive, "after the read on the way to self-refresh");

    // exit by ARM: a capture from self-refresh
    pw_wait_state(1, idle_sr + 2000, sre_t);
    if (sre_t < 0) return;
    wait_cycles(50);
    cap_configure_streams(64);
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    wait_cycles(200);
    tb_check(pw_last(CmdSrx) > sre_t, "no SRX after ARM");
    u_streams.trigger_next[2] = 1;
    cap_wait_state(3'(CapDone), 50_000, 16);
    cap_quiesce();
    capture = cap_finish();
    cap_expect_no_loss();
    cap_check_capture(capture);
    cap_expect_no_markers(capture);
    begin
      logic [31:0] state;
      u_apb.read_ok(RegState, state);
      tb_check((state & StateLoss) == 0, "STATE.LOSS set by a capture started from self-refresh");
    end

    // exit by RUN_INIT
    pw_wait_state(1, idle_sr + 4000, sre_t);
    if (sre_t < 0) return;
    wait_cycles(50);
    default_init_table(1);
    pw_play_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT in self-refresh refused, reason %0d", reason));
    tb_check(pw_last(CmdSrx) > sre_t, "no SRX before the init table");
    pw_check_counters("after three self-refresh entries");
    pw_read(burst_of(4, 3, 600, 5, cfg_hash), "read after RUN_INIT", t);
  endtask

  // a refresh falling due in power-down wakes the bus on its own
  task automatic test_pd_refresh_due();
    int limit = 2;
    int stint = (2 * limit + 1) * int'(cfg_timing.trefi) / 4 + 2000;
    longint pde_t;
    int refresh_wakes = 0;

    set_watchdog(200_000);
    pw_bring_up(100, 0, limit);
    pw_wait_entry(0, 3000, pde_t);
    if (pde_t < 0) return;

    // each PDX without traffic comes with the debt at the limit, and power-down follows the refresh at once
    for (int wake = 0; wake < 3; wake++) begin
      int unsigned exits = u_phy.u_device.count_pdx;
      longint start = cycle;
      longint pdx_t;
      int debt = 0;
      int refreshes;
      while (u_phy.u_device.count_pdx == exits && cycle - start < stint) @(posedge clk);
      if (u_phy.u_device.count_pdx == exits) begin
        tb_error($sformatf("no PDX within %0d cycles of power-down", stint));
        break;
      end
      pdx_t = pw_last(CmdPdx);
      foreach (u_phy.u_device.debt[k]) if (u_phy.u_device.debt[k] > debt) debt = u_phy.u_device.debt[k];
      tb_check(debt >= limit - 1, $sformatf("PDX at clock %0d with debt %0d, limit %0d", pdx_t, debt, limit));
      pw_wait_entry(0, 4000, pde_t);
      if (pde_t < 0) break;
      refreshes = count_commands(pdx_t, pde_t, CmdRefsb, -1, -1) + count_commands(pdx_t, pde_t, CmdRefab, -1, -1);
      $display("pd_refresh_due: PDX with device debt %0d, limit %0d, %0d refreshes, back in power-down after %0d cycles",
               debt, limit, refreshes, (pde_t - pdx_t) / 4);
      tb_check(refreshes > 0, $sformatf("no refresh between PDX at %0d and PDE at %0d", pdx_t, pde_t));
      refresh_wakes++;
    end
    $display("pd_refresh_due: %0d refresh wakes, device debt reached %0d, limit %0d", refresh_wakes,
             u_phy.u_device.max_debt, limit);
    tb_check(refresh_wakes == 3, $sformatf("%0d refresh wakes seen", refresh_wakes));
    pw_check_counters("after refresh wakes");
  endtask

  // self-refresh over several intervals, deadline checked across entry and exit
  task automatic test_sr_long();
    longint sre_t;
    longint srx_t;
    longint first_ref;
    int intervals = 5;
    eph_axi_txn t;

    set_watchdog(300_000);
    pw_bring_up(100, 400);
    pw_active_read(700);
    pw_wait_entry(1, 3000, sre_t);
    if (sre_t < 0) return;
    wait_cycles(intervals * int'(cfg_timing.trefi) / 4);
    tb_check(u_phy.u_device.self_refresh, "self-refresh left without a request");
    tb_check(pw_last(CmdSrx) < sre_t, "SRX with no request");
    pw_expect_power(PowerSelfRefresh, "after five intervals");

    pw_wake_read(burst_of(4, 3, 700, 5, cfg_hash), 1, "read after a long self-refresh", t);
    srx_t = pw_last(CmdSrx);

    // traffic now and then for three intervals after the exit
    for (int i = 0; i < 12; i++) begin
      pw_read(burst_of(i % 8, i % 4, 710 + i, 2, cfg_hash), "read after self-refresh", t);
      wait_cycles(int'(cfg_timing.trefi) / 16);
    end
    first_ref = -1;
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (first_ref < 0 && entry.t > srx_t && (entry.cmd == CmdRefsb || entry.cmd == CmdRefab)) first_ref = entry.t;
    end
    $display("sr_long: %0d clocks in self-refresh, first refresh %0d clocks after SRX, tREFI %0d", srx_t - sre_t,
             first_ref - srx_t, cfg_timing.trefi);
    tb_check(first_ref > 0, "no refresh after SRX");
    pw_check_counters("after self-refresh");
  endtask

  // PHY update acknowledged inside a state; a read meanwhile waits for it to end
  task automatic pw_update_inside(input bit self_refresh);
    string name = self_refresh ? "self-refresh" : "power-down";
    int unsigned exits = self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx;
    int waited;
    longint release_cycle;
    logic [31:0] status;
    eph_axi_txn t;

    u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
    $display("power_phyupd: ack %0d cycles after the request in %s, limit %0d", waited, name,
             cfg_policy.phyupd_limit);
    tb_check(waited <= int'(cfg_policy.phyupd_limit), $sformatf("ack in %s after %0d cycles", name, waited));
    tb_check(self_refresh ? u_phy.u_device.self_refresh : u_phy.u_device.power_down,
             $sformatf("%s left for the update", name));
    pw_expect_power(self_refresh ? PowerSelfRefresh : PowerDown, "during the update");

    t = u_axi.new_read(2, byte_of(burst_of(6, 2, 800 + self_refresh, 1, cfg_hash)), 1);
    u_axi.start_read(t);
    wait_cycles(150);
    tb_check(t.accept_cycle >= 0, $sformatf("read not accepted during the update in %s", name));
    tb_check(!t.done, $sformatf("read completed during the update in %s", name));
    tb_check((self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx) == exits,
             $sformatf("%s left while the update was acknowledged", name));
    release_cycle = cycle;
    u_phy.phyupd_end();
    wait_done(t, 2000);
    check_read_line(t, be_expected(t.addr[32:6]), "read held by the update");
    tb_check(t.first_data_cycle > release_cycle, $sformatf("read in %s returned before the update ended", name));
    tb_check(pw_last(self_refresh ? CmdSrx : CmdPdx) / 4 >= release_cycle - 1,
             $sformatf("%s left before the update ended", name));
    u_apb.read_ok(RegIrqStatus, status);
    tb_check((status & IrqUpdateTimeout) == 0, $sformatf("UPDATE_TIMEOUT raised by an update in %s", name));
  endtask

  task automatic test_power_phyupd();
    // An update on an idle bus in Read mode is acknowledged only at half the limit, so the idle count is long
    // enough to hold the whole update.
    int idle_pd = 700;
    longint idle_start;
    longint entry_t;
    longint release_cycle;
    eph_axi_txn t;

    set_watchdog(200_000);
    pw_bring_up(idle_pd, 0);
    upd_watch = 1;

    // an update inside the idle count does not restart it
    pw_active_read(800);
    idle_start = cycle;
    wait_cycles(100);
    phy_update(50, int'(cfg_policy.phyupd_limit));
    pw_pd_after_idle(idle_start, idle_pd, "update inside the idle count", entry_t);
    if (entry_t < 0) return;

    // an update across the idle_pd point holds the entry until it ends
    pw_read(burst_of(1, 3, 800, 5, cfg_hash), "read before the second idle count", t);
    idle_start = cycle;
    wait_cycles(idle_pd - 50);
    begin
      int waited;
      u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
    end
    wait_cycles(idle_pd - (int'(cycle - idle_start)) + 100);
    tb_check(!u_phy.u_device.power_down, "power-down entered while an update was acknowledged");
    release_cycle = cycle;
    u_phy.phyupd_end();
    pw_wait_entry(0, 2000, entry_t);
    if (entry_t < 0) return;
    $display("power_phyupd: PDE %0d cycles after the update that spanned idle_pd ended", entry_t / 4 - release_cycle);
    tb_check(entry_t / 4 - release_cycle <= pw_cycles(int'(cfg_timing.trp) + int'(cfg_timing.trfc)) + 16,
             $sformatf("PDE %0d cycles after the update ended", entry_t / 4 - release_cycle));

    // updates inside each state
    wait_cycles(30);
    pw_update_inside(0);
    pw_set_idle(100, 400);
    pw_wait_entry(1, 3000, entry_t);
    if (entry_t < 0) return;
    wait_cycles(30);
    pw_update_inside(1);

    pw_check_counters("after the updates");
    tb_check(upd_quiet_violations == 0, "DFI activity during an acknowledged update");
    upd_watch = 0;
  endtask

  // traffic at once after a table, to the banks it left open and to others
  task automatic pw_traffic_after_table(input int open_bg, input int open_bank, input int open_row,
                                        input string what);
    eph_axi_txn reads[$];
    eph_axi_txn writes[$];
    eph_burst_addr_t read_lines[$];
    eph_burst_addr_t write_lines[$];
    logic [LineBits-1:0] write_data[$];
    longint table_end = u_phy.u_device.init_prev_t + u_phy.u_device.init_prev_wait;
    longint first_t = -1;

    read_lines = '{burst_of(open_bg, open_bank, open_row, 3, cfg_hash),
                   burst_of(open_bg, open_bank, open_row + 1, 4, cfg_hash),
                   burst_of(0, 0, 10, 1, cfg_hash), burst_of(5, 3, 11, 2, cfg_hash),
                   burst_of(open_bg ^ 1, open_bank, open_row, 6, cfg_hash)};
    write_lines = '{burst_of(open_bg, open_bank, open_row, 5, cfg_hash), burst_of(1, 2, 12, 7, cfg_hash)};
    foreach (read_lines[i]) begin
      eph_axi_txn t = u_axi.new_read(i, byte_of(read_lines[i]), 1);
      u_axi.start_read(t);
      reads.push_back(t);
    end
    foreach (write_lines[i]) begin
      eph_axi_txn t;
      write_data.push_back(random_line());
      start_line_write(8 + i, write_lines[i], write_data[i], '1, t);
      writes.push_back(t);
    end
    foreach (reads[i]) begin
      wait_done(reads[i], 5000);
      check_read_line(reads[i], be_expected(read_lines[i]), $sformatf("%s, read %0d", what, i));
    end
    foreach (writes[i]) begin
      wait_done(writes[i], 5000);
      tb_check(writes[i].bresp == RespOkay, $sformatf("%s, write %0d response %0d", what, i, writes[i].bresp));
      be_image[write_lines[i]] = write_data[i];
    end
    foreach (write_lines[i]) begin
      eph_axi_txn t;
      pw_read(write_lines[i], $sformatf("%s, write %0d read back", what, i), t);
    end
    foreach (u_phy.u_device.log[i])
      if (first_t < 0 && u_phy.u_device.log[i].t >= table_end) first_t = u_phy.u_device.log[i].t;
    $display("init_open_bank: %s, first command %0d clocks after the table's last wait", what, first_t - table_end);
    wait_quiet(50);
    expect_row_classes($sformatf("init_open_bank, %s", what));
  endtask

  // write or refresh commands the device has seen
  function automatic int unsigned pw_count(input eph_cmd_e cmd);
    return cmd == CmdWr ? u_phy.u_device.count_wr : u_phy.u_device.count_refab + u_phy.u_device.count_refsb;
  endfunction

  // RUN_INIT as soon as the scheduler places a command of the kind, with the table already written
  task automatic pw_run_init_after(input eph_cmd_e cmd, input string what);
    logic [31:0] reason;
    eph_axi_txn writes[$];
    int unsigned seen;
    longint start;

    pw_write_table();
    seen = pw_count(cmd);
    start = cycle;
    if (cmd == CmdWr)
      for (int i = 0; i < 4; i++) begin
        eph_axi_txn t;
        logic [LineBits-1:0] line = random_line();
        start_line_write(i, burst_of(i, 0, 30, i, cfg_hash), line, '1, t);
        writes.push_back(t);
        be_image[burst_of(i, 0, 30, i, cfg_hash)] = line;
      end
    while (pw_count(cmd) == seen && cycle - start < 5000) @(posedge clk);
    tb_check(pw_count(cmd) != seen, $sformatf("no %s seen before RUN_INIT", what));
    pw_run_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT %s refused, reason %0d", what, reason));
    foreach (writes[i]) begin
      wait_done(writes[i], 5000);
      tb_check(writes[i].bresp == RespOkay, $sformatf("write %0d around RUN_INIT: response %0d", i, writes[i].bresp));
    end
    foreach (writes[i]) begin
      eph_axi_txn t;
      pw_read(writes[i].addr[32:6], $sformatf("write %0d around RUN_INIT read back", i), t);
    end
  endtask

  task automatic test_init_open_bank();
    logic [31:0] reason;
    logic [31:0] state;
    int polls = 0;

    set_watchdog(200_000);
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while (!(state & StatePhyReady) && polls < 1000);
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));

    // REFab with its full wait, then an ACT whose tRCD and tRAS run past the table
    default_init_table();
    pw_table_entry(CmdRefab, 0, 0, 0, int'(cfg_timing.trfc));
    pw_table_entry(CmdAct, 2, 1, 77, 4);
    pw_play_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
    pw_traffic_after_table(2, 1, 77, "bank left open");

    // PREab first, then a REFab still running when the table ends
    default_init_table(1);
    pw_table_entry(CmdAct, 6, 2, 90, int'(cfg_timing.tras));
    pw_table_entry(CmdPre, 6, 2, 0, int'(cfg_timing.trp));
    pw_table_entry(CmdRefab, 0, 0, 0, 8);
    wait_quiet(50);
    pw_play_table(reason);
    tb_check(reason == ErrNone, $sformatf("second RUN_INIT refused, reason %0d", reason));
    pw_traffic_after_table(6, 2, 90, "refresh running");

    // every bank opened, then closed by PREs two clocks apart, the last bank change at the end
    init_table.delete();
    for (int b = 0; b < NumBanks; b++)
      pw_table_entry(CmdAct, b % BankGroups, b / BankGroups, 100 + b, b == NumBanks - 1 ? int'(cfg_timing.tras) : 8);
    for (int b = 0; b < NumBanks; b++)
      pw_table_entry(CmdPre, b % BankGroups, b / BankGroups, 0, b == NumBanks - 1 ? 1 : 2);
    wait_quiet(50);
    pw_play_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT of 64 bank changes refused, reason %0d", reason));
    pw_traffic_after_table(3, 2, 131, "32 banks closed");

    // RUN_INIT right behind a WR and right behind a refresh of the scheduler's
    default_init_table(1);
    pw_run_init_after(CmdWr, "behind a WR");
    default_init_table(1);
    pw_run_init_after(CmdRefab, "behind a refresh");
  endtask

  // RUN_INIT refused while an update is requested or acknowledged; updates during a table
  task automatic test_run_init_during_update();
    logic [31:0] reason;
    logic [31:0] state;
    logic [31:0] status;
    logic [31:0] word;
    logic slverr;
    int waited;
    int model;
    eph_axi_txn writes[$];
    bit requested_only = 0;
    longint entry_t;
    int entry_wait;
    longint release_cycle;
    longint next_t;

    set_watchdog(200_000);
    bring_up();
    upd_watch = 1;
    default_init_table(1);
    pw_write_table();

    // a REFsb entry is refused at the table write
    apb_write(reg_init_table(1, InitWordCmd), {22'd0, 2'd2, 1'b0, 3'd0, 4'(CmdRefsb)}, slverr);
    tb_check(slverr, "INIT_TABLE word 0 with REFsb accepted");
    u_apb.read_ok(reg_init_table(1, InitWordCmd), word);
    tb_check(word[3:0] == 4'(init_table[1].cmd), $sformatf("INIT_TABLE(1) word 0 is 0x%08x after a refused REFsb", word));
    if (!slverr) pw_write_table();

    // acknowledged
    u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
    dmc_command(CmdRunInit, reason);
    model = eph_ref_pkg::eph_ref_run_init_check(3'(CapIdle), 0, pw_cmd_req || pw_cmd_ack, 1, 1);
    tb_check(pw_cmd_ack, "ack not high at the RUN_INIT write");
    tb_check(reason == ErrLocked && model == int'(ErrLocked),
             $sformatf("RUN_INIT with the update acknowledged: reason %0d, model %0d", reason, model));
    u_apb.read_ok(RegState, state);
    tb_check((state & StateInitBusy) == 0, "INIT_BUSY after a refused RUN_INIT");
    u_phy.phyupd_end();

    // requested, not yet acknowledged: writes in flight hold the ack back
    for (int attempt = 0; attempt < 4 && !requested_only; attempt++) begin
      writes.delete();
      for (int i = 0; i < 12; i++) begin
        eph_axi_txn t;
        start_line_write(i, burst_of(i % 8, 1, 200 + i, i, cfg_hash), random_line(), '1, t);
        writes.push_back(t);
      end
      // the request and the RUN_INIT write start together just after a WR, whose data holds the ack back
      begin
        int unsigned wr_seen = u_phy.u_device.count_wr;
        longint start = cycle;
        while (u_phy.u_device.count_wr == wr_seen && cycle - start < 2000) @(posedge clk);
      end
      wait_cycles(attempt);
      fork
        u_phy.phyupd_begin(4095, waited);
        dmc_command(CmdRunInit, reason);
      join
      $display("run_init_during_update: RUN_INIT with request %0b and ack %0b: reason %0d", pw_cmd_req, pw_cmd_ack,
               reason);
      tb_check(pw_cmd_req, "request not high at the RUN_INIT write");
      tb_check(reason == ErrLocked, $sformatf("RUN_INIT with the update requested: reason %0d", reason));
      if (pw_cmd_req && !pw_cmd_ack) requested_only = 1;
      u_phy.phyupd_end();
      foreach (writes[i]) wait_done(writes[i]);
      foreach (writes[i]) be_image[writes[i].addr[32:6]] = read_line_of(writes[i]);
    end
    tb_check(requested_only, "no RUN_INIT write met a request that was not yet acknowledged");
    u_apb.read_ok(RegState, state);
    tb_check((state & StateInitBusy) == 0 && u_phy.u_device.initialized, "init played after a refusal");

    // a short update inside the long ZQ wait leaves the wait exact
    wait_quiet(50);
    pw_start_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT after the update refused, reason %0d", reason));
    while (u_phy.u_device.init_index < 3) @(posedge clk);
    entry_t = u_phy.u_device.init_prev_t;
    entry_wait = u_phy.u_device.init_prev_wait;
    wait_cycles(100);
    upd_req_first = -1;
    upd_ack_first = -1;
    u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
    wait_cycles(40);
    release_cycle = cycle;
    u_phy.phyupd_end();
    while (u_phy.u_device.init_index < 4) @(posedge clk);
    next_t = u_phy.u_device.init_prev_t;
    $display("run_init_during_update: request in a %0d-clock wait, ack after %0d cycles, next entry %0d clocks after the entry",
             entry_wait, upd_ack_first - upd_req_first, next_t - entry_t);
    tb_check(upd_ack_first >= 0 && upd_ack_first - upd_req_first <= longint'(cfg_policy.phyupd_limit),
             $sformatf("ack %0d cycles after a request in mid-table", upd_ack_first - upd_req_first));
    tb_check(next_t - entry_t == longint'(entry_wait),
             $sformatf("wait of %0d clocks became %0d with an update inside it", entry_wait, next_t - entry_t));

    // an update longer than a short wait stretches it
    entry_t = u_phy.u_device.init_prev_t;
    entry_wait = u_phy.u_device.init_prev_wait;
    u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
    wait_cycles(60);
    release_cycle = cycle;
    u_phy.phyupd_end();
    while (u_phy.u_device.init_index < 5) @(posedge clk);
    next_t = u_phy.u_device.init_prev_t;
    $display("run_init_during_update: %0d-clock wait stretched to %0d clocks by the update", entry_wait,
             next_t - entry_t);
    tb_check(next_t / 4 >= release_cycle, "table continued before the request dropped");
    do u_apb.read_ok(RegState, state); while ((state & StateInitBusy) != 0);
    u_apb.read_ok(RegIrqStatus, status);
    tb_check((status & IrqUpdateTimeout) == 0, "UPDATE_TIMEOUT raised by an update in mid-table");

    // a controller update that falls due during the table is requested after it
    upd_program(int'(cfg_policy.phyupd_limit), 100);
    pw_ctrl_in_table = 0;
    for (int attempt = 0; attempt < 3; attempt++) begin
      wait_quiet(20);
      pw_start_table(reason);
      if (!(reason == ErrLocked && pw_cmd_ctrl)) break;
    end
    tb_check(reason == ErrNone, $sformatf("RUN_INIT with controller updates on refused, reason %0d", reason));
    while (!u_phy.u_device.initialized) @(posedge clk);
    wait_cycles(300);
    $display("run_init_during_update: %0d controller requests while the table played, last request %0d cycles after its last entry",
             pw_ctrl_in_table, pw_ctrl_last_rise - u_phy.u_device.init_prev_t / 4);
    tb_check(pw_ctrl_in_table == 0, $sformatf("%0d controller update requests while the table played",
                                              pw_ctrl_in_table));
    tb_check(pw_ctrl_last_rise > u_phy.u_device.init_prev_t / 4, "no controller update after the table");
    upd_program(int'(cfg_policy.phyupd_limit), 0);
    tb_check(upd_quiet_violations == 0, "DFI activity during an acknowledged update");
    upd_watch = 0;
  endtask

  // reset in power-down or self-refresh, then APB, AXI and a record in the first cycle after release;
  // the DRAM stays in that state, so the bring-up table starts with the exit
  task automatic reset_in_power_state(input bit self_refresh);
    string name = self_refresh ? "reset_in_sr" : "reset_in_pd";
    longint entry_t;
    logic [1:0] power;
    logic [31:0] reason;
    eph_axi_txn t;
    init_entry_t exit_entry;

    set_watchdog(200_000);
    if (self_refresh) pw_bring_up(100, 400);
    else pw_bring_up(100, 0);
    pw_wait_entry(self_refresh, 3000, entry_t);
    if (entry_t < 0) return;
    wait_cycles(40);
    pw_power(power);
    tb_check(power == (self_refresh ? PowerSelfRefresh : PowerDown),
             $sformatf("%s: STATE.POWER %0d before the reset", name, power));

    reset_in_traffic(name);
    tb_check(self_refresh ? u_phy.u_device.self_refresh : u_phy.u_device.power_down,
             $sformatf("%s: device left the power state with no init table", name));

    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING after reset refused, reason %0d", reason));
    default_init_table(1);
    if (self_refresh) exit_entry = '{cmd: CmdSrx, bg: '0, bank: '0, addr: '0, wait_clocks: int'(cfg_timing.txs)};
    else exit_entry = '{cmd: CmdPdx, bg: '0, bank: '0, addr: '0, wait_clocks: int'(cfg_timing.txp)};
    init_table.push_front(exit_entry);
    run_init(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT after reset refused, reason %0d", reason));
    be_image.delete();
    pw_read(burst_of(2, 1, 77, 5, cfg_hash), "read after init", t);
  endtask

  task automatic test_reset_in_sr();
    reset_in_power_state(1);
  endtask

  task automatic test_reset_in_pd();
    reset_in_power_state(0);
  endtask

  // T_POWER, CAPTURE_AGE, STATE.POWER and the entry counters, with the new LOAD_TIMING checks
  task automatic test_power_registers();
    eph_timing_t good = EphTimingDdr5_4800;
    eph_policy_t policy = default_policy();
    eph_buffer_cfg_t buffer = cap_buffer(0, 64, 0, 0);
    eph_timing_t t;
    eph_policy_t p;
    logic [11:0] unmapped[2] = '{12'h0ac, 12'h188};
    logic [31:0] word;
    logic [31:0] reason;
    logic slverr;

    set_watchdog(200_000);
    u_apb.read_ok(RegTPower, word);
    tb_check(word == {8'd0, good.tcpded, good.tcsr, good.tpd}, $sformatf("T_POWER 0x%08x after reset", word));
    u_apb.read_ok(RegCaptureAge, word);
    tb_check(word == 32'd192, $sformatf("CAPTURE_AGE 0x%08x after reset", word));
    u_apb.read_ok(RegPdEntries, word);
    tb_check(word == 0, $sformatf("PD_ENTRIES %0d after reset", word));
    u_apb.read_ok(RegSrEntries, word);
    tb_check(word == 0, $sformatf("SR_ENTRIES %0d after reset", word));
    pw_expect_power(PowerActive, "after reset");
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], word, slverr);
      tb_check(slverr && word == 0, $sformatf("read of unmapped 0x%03x: slverr %0b data 0x%08x", unmapped[i], slverr,
                                              word));
      tb_check(!eph_ref_pkg::eph_ref_mapped(unmapped[i]), $sformatf("model maps 0x%03x", unmapped[i]));
    end
    apb_write(RegPdEntries, 32'h1, slverr);
    tb_check(slverr, "write to PD_ENTRIES accepted");
    apb_write(RegSrEntries, 32'h1, slverr);
    tb_check(slverr, "write to SR_ENTRIES accepted");

    // bits outside the fields
    u_apb.write_ok(RegTPower, 32'hffff_ffff);
    u_apb.read_ok(RegTPower, word);
    tb_check(word == 32'h00ff_ffff, $sformatf("T_POWER 0x%08x after writing all ones", word));
    u_apb.write_ok(RegCaptureAge, 32'hffff_ffff);
    u_apb.read_ok(RegCaptureAge, word);
    tb_check(word == 32'h0000_0fff, $sformatf("CAPTURE_AGE 0x%08x after writing all ones", word));

    // each new check alone
    t = good;
    t.txp = 0;
    cap_load_refused(t, policy, buffer, ErrTiming, "tXP zero");
    t = good;
    t.txs = 0;
    cap_load_refused(t, policy, buffer, ErrTiming, "tXS zero");
    t = good;
    t.tpd = 0;
    cap_load_refused(t, policy, buffer, ErrTiming, "tPD zero");
    t = good;
    t.tcsr = 0;
    cap_load_refused(t, policy, buffer, ErrTiming, "tCSR zero");
    t = good;
    t.tcwl = 15;
    t.tcl = 20;
    cap_load_refused(t, policy, buffer, ErrTiming, "tCWL 15");
    t = good;
    t.tcl = 7;
    t.tcwl = 16;
    cap_load_refused(t, policy, buffer, ErrTiming, "tCL 7");
    t = good;
    t.tcl = 129;
    t.tcwl = 120;
    cap_load_refused(t, policy, buffer, ErrTiming, "tCL 129");
    p = policy;
    p.capture_age_cap = 0;
    cap_load_refused(good, p, buffer, ErrPolicy, "capture_age_cap zero");
    p = policy;
    p.capture_age_cap = p.age_cap + 1;
    cap_load_refused(good, p, buffer, ErrPolicy, "capture_age_cap above age_cap");

    // the edges that pass
    p = policy;
    p.capture_age_cap = p.age_cap;
    t = good;
    t.tcpded = 0;
    tb_check(eph_ref_pkg::eph_ref_load_check(t, p, buffer) == 0, "model refuses capture_age_cap equal to age_cap");
    u_apb.write_timing(t);
    u_apb.write_policy(t, p);
    u_apb.write_buffer(buffer);
    dmc_command(CmdLoadTiming, reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING with capture_age_cap = age_cap and tCPDED 0: reason %0d",
                                          reason));

    // staging lock while init runs
    cfg_buffer = buffer;
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    default_init_table();
    pw_write_table();
    u_phy.u_device.expect_init(init_table);
    dmc_command(CmdRunInit, reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
    tb_check(eph_ref_pkg::eph_ref_staging(RegTPower) && eph_ref_pkg::eph_ref_staging(RegCaptureAge),
             "model does not lock T_POWER and CAPTURE_AGE");
    apb_write(RegTPower, 32'h0001_0101, slverr);
    tb_check(slverr, "T_POWER write accepted while init runs");
    apb_write(RegCaptureAge, 32'd10, slverr);
    tb_check(slverr, "CAPTURE_AGE write accepted while init runs");
    do u_apb.read_ok(RegState, word); while (!(word & StateInitDone));
    u_apb.read_ok(RegTPower, word);
    tb_check(word == {8'd0, good.tcpded, good.tcsr, good.tpd}, $sformatf("T_POWER 0x%08x after a refused write",
                                                                       word));
    u_apb.read_ok(RegCaptureAge, word);
    tb_check(word == 32'd192, $sformatf("CAPTURE_AGE 0x%08x after a refused write", word));
  endtask

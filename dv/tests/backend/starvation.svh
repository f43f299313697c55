  // host writes that keep one row of a bank busy with hits
  bit flood_on = 0;
  int flood_sent = 0;

  task automatic write_flood(input int bg, input int bank, input int row);
    int column = 0;
    while (flood_on) begin
      if (u_axi.writes_outstanding + u_axi.aw_queue.size() < CFG.axi_max_writes) begin
        eph_axi_txn t;
        start_line_write(flood_sent % 16, burst_of(bg, bank, row, column, cfg_hash), random_line(), '1, t);
        column = (column + 1) % 64;
        flood_sent++;
      end
      @(posedge clk);
    end
  endtask

  // one read to another row of the flooded bank; returns its waits in cycles
  task automatic starve_once(input string label, output int act_wait, output int rd_wait, output int data_wait,
                             output int refresh_cycles);
    eph_axi_txn victim;
    eph_burst_addr_t target = burst_of(0, 0, 20, 0, cfg_hash);
    longint start_t;
    int act;
    int rd;

    flood_on = 1;
    fork
      write_flood(0, 0, 10);
    join_none
    wait_cycles(400);
    start_t = 4 * cycle;
    victim = u_axi.new_read(5, byte_of(target), 1);
    u_axi.start_read(victim);
    wait_done(victim, 5000);
    wait_cycles(50);
    flood_on = 0;
    wait_quiet(200);

    act = find_command(start_t, CmdAct, 0, 0, 20);
    rd = find_command(start_t, CmdRd, 0, 0, 20, 0);
    act_wait = act < 0 ? -1 : int'(command_time(act) / 4 - victim.accept_cycle);
    rd_wait = rd < 0 ? -1 : int'(command_time(rd) / 4 - victim.accept_cycle);
    data_wait = int'(victim.first_data_cycle - victim.accept_cycle);
    refresh_cycles = (rd < 0) ? 0 :
        (count_commands(start_t, command_time(rd), CmdRefab, -1, -1) * cfg_timing.trfc +
         count_commands(start_t, command_time(rd), CmdRefsb, -1, -1) * cfg_timing.trfcsb + 3) / 4;
    $display("starvation %s: threshold %0d, age cap %0d: ACT after %0d cycles, RD after %0d, first data after %0d; %0d flood writes",
             label, cfg_policy.conflict_threshold, cfg_policy.age_cap, act_wait, rd_wait, data_wait, flood_sent);
    tb_check(act >= 0 && rd >= 0, {label, ": victim read never issued"});
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t >= start_t && entry.t <= command_time(rd) &&
          ((entry.bg == 0 && entry.bank == 0 && entry.cmd inside {CmdAct, CmdPre, CmdRd}) ||
           entry.cmd inside {CmdPreab, CmdRefab, CmdRefsb, CmdPde, CmdSre}))
        $display("  cycle %0d (age %0d) %s bg%0d ba%0d row %0d", entry.t / 4, entry.t / 4 - victim.accept_cycle,
                 entry.cmd.name(), entry.bg, entry.bank, entry.row);
    end
    begin
      longint last_wr = -1;
      foreach (u_phy.u_device.log[i])
        if (u_phy.u_device.log[i].t <= command_time(rd) && u_phy.u_device.log[i].cmd == CmdWr)
          last_wr = u_phy.u_device.log[i].t;
      $display("  last WR before the victim's RD at cycle %0d (age %0d)", last_wr / 4, last_wr / 4 - victim.accept_cycle);
    end
    check_read_line(victim, be_expected(target), {label, " victim"});
  endtask

  task automatic test_starvation();
    int act_wait;
    int rd_wait;
    int data_wait;
    int refresh_cycles;
    logic [31:0] reason;
    int slack = 80;

    set_watchdog(400_000);
    bring_up();

    // reservation at the conflict threshold opens the row long before the age cap
    starve_once("reserved", act_wait, rd_wait, data_wait, refresh_cycles);
    tb_check(act_wait >= 0 && act_wait <= int'(cfg_policy.conflict_threshold) + slack,
             $sformatf("reserved: victim ACT after %0d cycles, threshold %0d", act_wait, cfg_policy.conflict_threshold));
    tb_check(rd_wait >= 0 && rd_wait <= int'(cfg_policy.age_cap) + slack + refresh_cycles,
             $sformatf("reserved: victim RD after %0d cycles, age cap %0d, refresh %0d", rd_wait, cfg_policy.age_cap,
                       refresh_cycles));

    // reservation moved just below the age cap
    cfg_policy.conflict_threshold = cfg_policy.age_cap - 1;
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    starve_once("age cap", act_wait, rd_wait, data_wait, refresh_cycles);
    tb_check(rd_wait >= 0 && rd_wait <= int'(cfg_policy.age_cap) + slack + refresh_cycles,
             $sformatf("age cap: victim RD after %0d cycles, age cap %0d, refresh %0d", rd_wait, cfg_policy.age_cap,
                       refresh_cycles));
  endtask

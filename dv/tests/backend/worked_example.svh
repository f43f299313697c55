  // "FR-FCFS Explained", section "A worked example": bank 0 holds row 5 open,
  // A(0,5) B(0,7) C(0,5) D(1,2) are queued oldest first
  task automatic test_worked_example();
    eph_axi_txn opener;
    eph_axi_txn requests[4];
    eph_burst_addr_t addresses[4];
    int rows[4] = '{5, 7, 5, 2};
    int groups[4] = '{0, 0, 0, 1};
    int columns[4] = '{1, 2, 3, 4};
    string names[4] = '{"A", "B", "C", "D"};
    int index[4];
    int act_d;
    int pre_b;
    int act_b;
    longint start_t;
    int attempts = 0;

    set_watchdog(200_000);
    bring_up();
    foreach (addresses[i]) addresses[i] = burst_of(groups[i], 0, rows[i], columns[i], cfg_hash);

    // open row 5 with an earlier read, then hold the scheduler while the four queue up
    do begin
      axi_read(0, byte_of(burst_of(0, 0, 5, 0, cfg_hash)), 1, BurstIncr, opener);
      hold_scheduler();
      attempts++;
      if (u_phy.u_device.bank_open[0] && u_phy.u_device.bank_row[0] == 5) break;
      release_scheduler();
    end while (attempts < 4);
    tb_check(u_phy.u_device.bank_open[0] && u_phy.u_device.bank_row[0] == 5,
             "bank 0 does not hold row 5 open before the example");

    foreach (requests[i]) begin
      requests[i] = u_axi.new_read(i + 1, byte_of(addresses[i]), 1);
      u_axi.start_read(requests[i]);
      wait_accepted(requests[i]);
    end
    wait_cycles(16);
    start_t = 4 * (cycle + 1);
    release_scheduler();
    foreach (requests[i]) wait_done(requests[i]);

    // the order on the DFI
    foreach (requests[i]) begin
      index[i] = find_command(start_t, CmdRd, groups[i], 0, rows[i], columns[i]);
      tb_check(index[i] >= 0, $sformatf("no RD for %s", names[i]));
    end
    act_d = find_command(start_t, CmdAct, 1, 0, 2);
    pre_b = find_command(start_t, CmdPre, 0, 0);
    act_b = find_command(start_t, CmdAct, 0, 0, 7);
    $display("worked_example: RD A %0d, RD C %0d, ACT D %0d, PRE B %0d, ACT B %0d, RD B %0d, RD D %0d",
             command_time(index[0]), command_time(index[2]), command_time(act_d), command_time(pre_b),
             command_time(act_b), command_time(index[1]), command_time(index[3]));
    print_log(start_t, 16);
    tb_check(index[0] >= 0 && index[2] >= 0 && command_time(index[0]) < command_time(index[2]), "RD A before RD C");
    tb_check(pre_b >= 0 && command_time(index[2]) < command_time(pre_b), "RD C before B's PRE");
    tb_check(act_b >= 0 && command_time(pre_b) < command_time(act_b), "B's PRE before B's ACT");
    tb_check(index[1] >= 0 && command_time(act_b) < command_time(index[1]), "B's ACT before RD B");
    tb_check(act_d >= 0 && command_time(act_d) < command_time(pre_b), "D's ACT before B's PRE");
    tb_check(count_commands(start_t, command_time(index[1]), CmdPre, 0, 0) == 1, "exactly one PRE on bank 0");
    tb_check(count_commands(start_t, command_time(index[1]), CmdAct, 0, 0) == 1, "exactly one ACT on bank 0");
    tb_check(count_commands(start_t, command_time(index[1]), CmdPreab, -1, -1) == 0, "no PREab inside the example");

    foreach (requests[i]) check_read_line(requests[i], be_expected(addresses[i]), names[i]);
  endtask

  // isolated hit and conflict latencies at the DFI, with each command slot covered
  task automatic test_hit_conflict_latency();
    int pre_slots[4] = '{0, 0, 0, 0};
    int rd_slots[4] = '{0, 0, 0, 0};
    int hits = 0;
    int conflicts = 0;
    int skipped = 0;
    int trials = 48;
    void'($value$plusargs("trials=%d", trials));

    set_watchdog(100_000 + 4000 * trials);
    bring_up();

    for (int trial = 0; trial < trials; trial++) begin
      int bg = $urandom_range(7);
      int bank = $urandom_range(3);
      int id = bank * BankGroups + bg;
      int row = 100 + 4 * trial;
      int kind = $urandom_range(4);
      bit conflict = $urandom_range(1);
      int delay = $urandom_range(12);
      int open_row;
      int target_row;
      eph_axi_txn opener;
      eph_axi_txn primer;
      eph_axi_txn measured;
      longint start_t;
      longint end_t;
      int rd;
      int pre;
      int act;

      int other = (bg + 1 + $urandom_range(6)) % 8 + 8 * $urandom_range(3);
      eph_axi_txn partner;

      // kind 4 opens another bank and leaves this one closed, so that a hit RD and this
      // bank's ACT share one cycle
      if (kind == 4) begin
        axi_read(1, byte_of(burst_of(other % 8, other / 8, row, 0, cfg_hash)), 1, BurstIncr, opener);
        wait_quiet(60);
        if (u_phy.u_device.bank_open[id] || !u_phy.u_device.bank_open[other]) begin
          skipped++;
          continue;
        end
      end else begin
        axi_read(1, byte_of(burst_of(bg, bank, row, 0, cfg_hash)), 1, BurstIncr, opener);
        wait_quiet(60);
        if (!u_phy.u_device.bank_open[id] || u_phy.u_device.bank_row[id] != row) begin
          skipped++;
          continue;
        end
      end
      start_t = 4 * cycle;
      open_row = row;

      // primer that leaves a timer running on the bank
      case (kind)
        1: begin
          primer = u_axi.new_read(2, byte_of(burst_of(bg, bank, row, 1, cfg_hash)), 1);
          u_axi.start_read(primer);
        end
        2: begin
          logic [LineBits-1:0] line = random_line();
          start_line_write(3, burst_of(bg, bank, row, 2, cfg_hash), line, '1, primer);
          be_image[burst_of(bg, bank, row, 2, cfg_hash)] = line;
        end
        3: begin
          open_row = row + 1;
          primer = u_axi.new_read(2, byte_of(burst_of(bg, bank, open_row, 1, cfg_hash)), 1);
          u_axi.start_read(primer);
        end
        4: begin
          hold_scheduler();
          partner = u_axi.new_read(5, byte_of(burst_of(other % 8, other / 8, row, 1, cfg_hash)), 1);
          u_axi.start_read(partner);
          primer = u_axi.new_read(2, byte_of(burst_of(bg, bank, row, 1, cfg_hash)), 1);
          u_axi.start_read(primer);
          wait_accepted(primer);
          wait_cycles(6);
        end
        default: primer = null;
      endcase
      if (kind != 4) wait_cycles(delay);

      target_row = conflict ? open_row + 2 : open_row;
      measured = u_axi.new_read(4, byte_of(burst_of(bg, bank, target_row, 5, cfg_hash)), 1);
      u_axi.start_read(measured);
      if (kind == 4) begin
        wait_accepted(measured);
        wait_cycles(6);
        release_scheduler();
      end
      wait_done(measured);
      if (primer != null) wait_done(primer);
      wait_cycles(8);
      end_t = 4 * cycle;

      if (count_commands(start_t, end_t, CmdRefab, -1, -1) + count_commands(start_t, end_t, CmdRefsb, -1, -1) +
          count_commands(start_t, end_t, CmdPreab, -1, -1) > 0) begin
        skipped++;
        continue;
      end

      rd = find_command(start_t, CmdRd, bg, bank, target_row, 5);
      if (rd < 0) begin
        tb_error($sformatf("trial %0d: no RD for the measured read", trial));
        print_log(start_t);
        continue;
      end
      rd_slots[command_time(rd)%4]++;
      if (conflict) begin
        act = find_command(start_t, CmdAct, bg, bank, target_row);
        pre = -1;
        foreach (u_phy.u_device.log[i]) begin
          cmd_log_t entry = u_phy.u_device.log[i];
          if (entry.t >= start_t && entry.t < command_time(act) && entry.cmd == CmdPre && entry.bg == bg &&
              entry.bank == bank)
            pre = i;
        end
        if (act < 0 || pre < 0) begin
          tb_error($sformatf("trial %0d: conflict without PRE and ACT", trial));
          print_log(start_t);
          continue;
        end
        pre_slots[command_time(pre)%4]++;
        conflicts++;
        if (command_time(rd) + cfg_timing.tcl - command_time(pre) != 118) begin
          tb_error($sformatf("trial %0d (primer %0d, delay %0d): conflict measures %0d clocks from the PRE in slot %0d, expected 118",
                             trial, kind, delay, command_time(rd) + cfg_timing.tcl - command_time(pre),
                             command_time(pre) % 4));
          print_log(start_t);
        end
      end else begin
        hits++;
        tb_check(count_commands(start_t, command_time(rd), CmdAct, bg, bank) == 0 || kind >= 3,
                 $sformatf("trial %0d: hit needed an ACT", trial));
      end

      // the PHY model checks every enable against its RD; confirm the first one here
      begin
        bit seen = 0;
        foreach (u_phy.read_enable_log[i]) if (u_phy.read_enable_log[i] == command_time(rd) + cfg_timing.tcl) seen = 1;
        tb_check(seen, $sformatf("trial %0d: no read enable 40 clocks after the RD", trial));
      end
      check_read_line(measured, be_expected(burst_of(bg, bank, target_row, 5, cfg_hash)), "measured read");
    end

    $display("hit_conflict_latency: %0d hits, %0d conflicts, %0d trials skipped for refresh", hits, conflicts, skipped);
    $display("hit_conflict_latency: PRE slots %0d %0d %0d %0d, RD slots %0d %0d %0d %0d", pre_slots[0], pre_slots[1],
             pre_slots[2], pre_slots[3], rd_slots[0], rd_slots[1], rd_slots[2], rd_slots[3]);
    foreach (pre_slots[s]) begin
      tb_check(pre_slots[s] > 0, $sformatf("no conflict had its PRE in slot %0d", s));
      tb_check(rd_slots[s] > 0, $sformatf("no measured RD in slot %0d", s));
    end
  endtask

  // DFI hand-over between the scheduler and the init player under random commands
  localparam longint HandoverHostLines = 32;

  eph_dfi_cmd_t [DfiPhases-1:0] handover_placed;

`ifndef EPH_GATE_NETLIST
  assign handover_placed = u_dut.sched_cmd;
`else
  assign handover_placed = '0;
`endif

  bit handover_watch = 0;
  bit handover_table_open = 0;
  bit handover_table_waiting = 0;
  bit handover_keep_account = 0;
  bit handover_table_refab = 0;
  int handover_saved_debt[BanksPerGroup];
  bit handover_saved_round[BanksPerGroup];
  longint handover_saved_tick;
  longint handover_compared = 0;
  int handover_dropped = 0;
  int handover_strays = 0;
  int handover_player_slots = 0;
  longint handover_last_placed = -1;
  longint handover_last_precharge = -1;

  // Sampled on the falling edge, where the DFI outputs hold the values the PHY model takes at the next
  // rising edge, so the device model's table start can be set before it sees the first entry.
  always @(negedge clk) begin
    if (rst_n && handover_watch) begin
      for (int p = 0; p < DfiPhases; p++) begin
        automatic eph_cmd_e seen = eph_cmd_e'(dut_cmd[p]);
        if (handover_placed[p].cmd != CmdNop) begin
          handover_compared++;
          handover_last_placed = cycle;
          if (handover_placed[p].cmd inside {CmdPre, CmdPreab}) handover_last_precharge = cycle;
          if (seen != handover_placed[p].cmd || dut_bg[p] != handover_placed[p].bg ||
              dut_bank[p] != handover_placed[p].bank || dut_addr[p] != handover_placed[p].addr) begin
            handover_dropped++;
            if (handover_dropped <= 10)
              tb_error($sformatf("cycle %0d slot %0d: scheduler placed %s bg%0d ba%0d 0x%05x, DFI carries %s bg%0d ba%0d 0x%05x",
                                 cycle, p, handover_placed[p].cmd.name(), handover_placed[p].bg,
                                 handover_placed[p].bank, handover_placed[p].addr, seen.name(), dut_bg[p],
                                 dut_bank[p], dut_addr[p]));
          end
        end else if (seen != CmdNop) begin
          if (!handover_table_open) begin
            handover_strays++;
            if (handover_strays <= 10)
              tb_error($sformatf("cycle %0d slot %0d: %s on the DFI, placed by neither the scheduler nor a table",
                                 cycle, p, seen.name()));
          end else begin
            handover_player_slots++;
            // The device model expects the table only from the player's first entry, because every
            // scheduler command before it, a REFab or REFsb included, must still count as the
            // scheduler's. The block's own PDX or SRX may come ahead of the table.
            if (handover_table_waiting && !(seen inside {CmdPdx, CmdSrx})) begin
              automatic bit running = u_phy.u_device.refresh_running;
              u_phy.u_device.expect_init(init_table);
              u_phy.u_device.init_after = 4 * u_phy.cycle + longint'(p);
              u_phy.u_device.refresh_running = running;
              handover_keep_account = running;
              handover_table_waiting = 0;
            end
          end
        end
      end

      // A later table keeps the refresh account and the open REFsb round, which the device model
      // restarts when a table ends, so both are put back as they stood before the last entry. A REFab
      // in the table ends the round in the model as well, so the round is then left empty.
      if (handover_keep_account && u_phy.u_device.initialized) begin
        foreach (handover_saved_debt[k]) begin
          u_phy.u_device.debt[k] = handover_saved_debt[k];
          if (!handover_table_refab) u_phy.u_device.round_done[k] = handover_saved_round[k];
        end
        u_phy.u_device.next_tick = handover_saved_tick;
        handover_keep_account = 0;
      end else if (handover_keep_account) begin
        foreach (handover_saved_debt[k]) begin
          handover_saved_debt[k] = u_phy.u_device.debt[k];
          handover_saved_round[k] = u_phy.u_device.round_done[k];
        end
        handover_saved_tick = u_phy.u_device.next_tick;
      end
      if (handover_table_open && !handover_table_waiting && u_phy.u_device.initialized) handover_table_open = 0;
    end
  end

  // stimulus settings of one seed
  int handover_interval_choice[] = '{0, 0, 1, 2, 3, 5, 17, 60, 400, 2000};
  int handover_rate = 41;
  int handover_host_mode = 0;
  bit handover_host_on = 0;
  bit handover_phy_on = 0;
  int handover_phy_gap_min = 200;
  int handover_phy_gap_max = 3000;
  int handover_phy_updates = 0;
  eph_axi_txn handover_reads[$];
  eph_axi_txn handover_writes[$];

  // outcome counts
  int handover_init_accepted = 0;
  int handover_init_empty = 0;
  int handover_init_with_preab = 0;
  int handover_init_refused = 0;
  int handover_init_in_power = 0;
  int handover_init_busy = 0;
  int handover_init_precharge = 0;
  int handover_load_accepted = 0;
  int handover_load_refused = 0;
  int handover_arm_refused = 0;
  int handover_power_seen[4];
  longint handover_done_longest = 0;

  function automatic int handover_pick(input int choices[]);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  // reads and writes of the host lines; mode 1 sends both, mode 2 writes only
  task automatic handover_host();
    while (handover_host_on) begin
      wait_cycles($urandom_range(3, 40));
      if (handover_host_mode == 0 || u_axi.reads_outstanding + u_axi.writes_outstanding > 12) continue;
      if (handover_host_mode == 1 && $urandom_range(1) == 1) begin
        eph_axi_txn read = cap_read_txn(HostBurst + longint'($urandom_range(int'(HandoverHostLines) - 1)), 2);
        u_axi.start_read(read);
        handover_reads.push_back(read);
      end else begin
        eph_axi_txn write;
        logic [LineBytes-1:0] strobes = ($urandom_range(3) == 0) ? random_strobes() : '1;
        start_line_write($urandom_range(15), eph_burst_addr_t'(HostBurst + longint'($urandom_range(int'(HandoverHostLines) - 1))),
                         random_line(), strobes, write);
        handover_writes.push_back(write);
      end
    end
  endtask

  task automatic handover_phy();
    while (handover_phy_on) begin
      wait_cycles($urandom_range(handover_phy_gap_min, handover_phy_gap_max));
      if (!handover_phy_on) break;
      u_phy.phy_update($urandom_range(0, 40), int'(cfg_policy.phyupd_limit));
      handover_phy_updates++;
    end
  endtask

  // A short table of mode register writes and MPCs, with or without PREab, and zero entries in some
  // rounds. A REFab follows only a PREab or REFab whose wait covers tRP or tRFC.
  function automatic void handover_table();
    int entries = ($urandom_range(5) == 0) ? 0 : $urandom_range(1, 5);
    bit closed = 0;
    init_table.delete();
    for (int i = 0; i < entries; i++) begin
      case ($urandom_range(5))
        0, 1: pw_table_entry(CmdMrw, 0, 0, 32'({8'($urandom_range(2, 13)), 8'($urandom)}),
                             $urandom_range(0, 3) == 0 ? 34 : $urandom_range(4, 40));
        2: pw_table_entry(CmdMpc, 0, 0, $urandom_range(1) == 1 ? 'h05 : 'h04, $urandom_range(4, 80));
        3, 4: begin
          pw_table_entry(CmdPreab, 0, 0, 0, $urandom_range(1) == 1 ? int'(cfg_timing.trp) : $urandom_range(2, 8));
          closed = init_table[$].wait_clocks >= int'(cfg_timing.trp);
        end
        default:
          if (closed) begin
            pw_table_entry(CmdRefab, 0, 0, 0, $urandom_range(1) == 1 ? int'(cfg_timing.trfc) : 8);
            closed = init_table[$].wait_clocks >= int'(cfg_timing.trfc);
          end else pw_table_entry(CmdMrw, 0, 0, 32'({8'd13, 8'h04}), 34);
      endcase
    end
  endfunction

  // STATE at the APB's rate until the capture state is Done or Idle and no init runs
  task automatic handover_wait_settled(input longint timeout, input string what, output bit settled);
    logic [31:0] state;
    longint start = cycle;
    settled = 0;
    forever begin
      u_apb.read_ok(RegState, state);
      handover_power_seen[state_power(state)]++;
      if ((state & StateCaptureMask) inside {StateIdle, StateDone} && (state & StateInitBusy) == 0) begin
        settled = 1;
        return;
      end
      if (cycle - start > timeout) begin
        tb_error($sformatf("%s: STATE 0x%04x after %0d cycles", what, state, cycle - start));
        return;
      end
    end
  endtask

  // RUN_INIT of the written table, retried at the APB's rate while it is refused with code 1
  task automatic handover_run_init(input string what);
    logic [31:0] reason;
    logic [31:0] state;
    bit settled;
    int attempts = 0;
    longint access;

    wait_cycles($urandom_range(3) == 0 ? $urandom_range(1, 30) : 0);
    do begin
      dmc_command(CmdRunInit, reason);
      attempts++;
      if (reason != ErrNone) begin
        handover_init_refused++;
        tb_check(reason == ErrLocked, $sformatf("%s: RUN_INIT refused with code %0d", what, reason));
        wait_cycles($urandom_range(3));
      end
    end while (reason == ErrLocked && attempts < 400);
    if (reason != ErrNone) begin
      $display("%s: %s: RUN_INIT refused %0d times, last code %0d", test_name, what, attempts, reason);
      return;
    end
    access = pw_cmd_cycle;

    if (init_table.size() != 0) begin
      handover_table_waiting = 1;
      handover_table_refab = 0;
      foreach (init_table[i]) if (init_table[i].cmd == CmdRefab) handover_table_refab = 1;
      handover_table_open = 1;
    end else handover_init_empty++;
    foreach (init_table[i]) if (init_table[i].cmd == CmdPreab) begin
      handover_init_with_preab++;
      break;
    end
    handover_init_accepted++;
    u_apb.read_ok(RegState, state);
    if (state_power(state) != PowerActive) handover_init_in_power++;

    // a second RUN_INIT or a LOAD_TIMING at once is refused while init runs
    if ($urandom_range(2) == 0) begin
      logic [31:0] second = $urandom_range(1) == 1 ? CmdRunInit : CmdLoadTiming;
      dmc_command(second, reason);
      tb_check(reason == ErrLocked, $sformatf("%s: command 0x%0x during init, code %0d", what, second, reason));
    end

    // scheduler commands that reach the DFI from the launch cycle on, the hand-over this test is after
    while (cycle < access + 5) @(posedge clk);
    if (handover_last_placed > access) handover_init_busy++;
    if (handover_last_precharge > access) handover_init_precharge++;

    handover_wait_settled(40_000, {what, ": init"}, settled);
    if (init_table.size() != 0)
      tb_check(u_phy.u_device.initialized && !handover_table_open && !handover_table_waiting,
               $sformatf("%s: table of %0d entries accepted in cycle %0d, device saw %0d", what, init_table.size(),
                         access, u_phy.u_device.init_index));
    $display("%s: %s: RUN_INIT of %0d entries accepted in cycle %0d after %0d attempts, init ended by cycle %0d",
             test_name, what, init_table.size(), access, attempts, cycle);
  endtask

  // LOAD_TIMING of the working set, the other spacing set, a longer tREFI, another refresh_limit or other
  // update and idle settings
  task automatic handover_load(input string what);
    eph_timing_t set = cfg_timing;
    eph_policy_t policy = cfg_policy;
    eph_timing_t reset_set = EphTimingDdr5_4800;
    logic [31:0] reason;
    longint access;
    int attempts = 0;
    int kind = $urandom_range(4);

    case (kind)
      1: begin
        set = (cfg_timing.trcd == reset_set.trcd) ? lf_short_set(reset_set) : reset_set;
        set.trefi = cfg_timing.trefi;
      end
      // the device model times the interval in which tREFI changes with the old value, so it only grows
      2: set.trefi = cfg_timing.trefi + 16'(8 * $urandom_range(1, 4));
      3: policy.refresh_limit = 4'($urandom_range(2, 8));
      4: begin
        policy.ctrlupd_interval = 16'(handover_pick(handover_interval_choice));
        policy.idle_pd = 16'($urandom_range(0, 2) == 0 ? 0 : $urandom_range(16, 400));
        policy.idle_sr = 16'($urandom_range(0, 1) == 0 ? 0 : $urandom_range(300, 3000));
      end
      default: ;
    endcase
    u_apb.write_timing(set);
    u_apb.write_policy(set, policy);

    // host writes keep STATE.WRITES_BUSY up, so they stop after a few refusals
    do begin
      dmc_command(CmdLoadTiming, reason);
      if (reason == ErrNone) break;
      handover_load_refused++;
      tb_check(reason == ErrLocked, $sformatf("%s: LOAD_TIMING of kind %0d refused with code %0d", what, kind, reason));
      if (++attempts == 20) handover_host_mode = 0;
      wait_cycles($urandom_range(3));
    end while (reason == ErrLocked && attempts < 400);
    access = pw_cmd_cycle;
    if (reason != ErrNone) begin
      $display("%s: %s: LOAD_TIMING of kind %0d refused %0d times", test_name, what, kind, attempts);
      return;
    end

    // the new set holds from A + 2, and a changed spacing keeps the DFI empty well past A + 7
    while (cycle < access + 7) @(posedge clk);
    cfg_timing = set;
    cfg_policy = policy;
    u_phy.u_device.set_timing(cfg_timing, int'(cfg_policy.refresh_limit));
    handover_load_accepted++;
    $display("%s: %s: LOAD_TIMING of kind %0d accepted in cycle %0d, ctrlupd_interval %0d, idle %0d/%0d, limit %0d",
             test_name, what, kind, access, cfg_policy.ctrlupd_interval, cfg_policy.idle_pd, cfg_policy.idle_sr,
             cfg_policy.refresh_limit);
  endtask

  // what follows Done: commands at once, or after an idle stretch in which power states may be entered
  task automatic handover_after_done(input string what);
    int plan = $urandom_range(6);
    if (plan >= 4) begin
      handover_host_mode = 0;
      wait_cycles($urandom_range(50, 4000));
    end
    case (plan)
      0, 4: handover_run_init(what);
      1: begin
        handover_run_init(what);
        handover_load(what);
      end
      2: begin
        handover_load(what);
        handover_run_init(what);
      end
      3: begin
        handover_load(what);
        handover_load(what);
      end
      5: handover_load(what);
      default: ;
    endcase
  endtask

  task automatic handover_round(input int round);
    string what = $sformatf("round %0d", round);
    eph_ref_pkg::eph_ref_capture capture;
    logic [31:0] reason;
    logic [31:0] disarm_reason;
    logic [31:0] lost;
    logic [2:0] state;
    logic [63:0] count;
    longint disarm;
    longint waited;
    bit settled;
    int attempts = 0;

    // the table for this round is written while nothing holds it locked
    handover_table();
    pw_write_table();

    // ARM, retried while the previous capture's writes are in flight
    cap_snapshot_buffer(cap_model.buffer);
    cap_samples.delete();
    cap_sample_index = 0;
    handover_host_mode = $urandom_range(2);
    do begin
      cap_arm(reason);
      if (reason == ErrNone) break;
      handover_arm_refused++;
      tb_check(reason == ErrLocked, $sformatf("%s: ARM refused with code %0d", what, reason));
    end while (++attempts < 200);
    cap_expect(reason == ErrNone, $sformatf("%s: ARM refused %0d times", what, attempts));
    if (reason != ErrNone) return;

    // capture with host traffic and PHY updates
    wait_cycles(8);
    u_streams.start();
    wait_cycles($urandom_range(800, 4000));
    u_streams.stop();
    wait_cycles($urandom_range(400, 1500));

    // DISARM, then STATE at the APB's rate until Done; a capture that stopped by itself refuses it
    handover_host_mode = $urandom_range(1) == 1 ? 2 : 0;
    dmc_command(CmdDisarm, disarm_reason);
    disarm = cycle;
    if (disarm_reason != ErrNone) begin
      cap_state(state);
      tb_check(disarm_reason == ErrNotArmed && state inside {3'(CapStopping), 3'(CapDone)},
               $sformatf("%s: DISARM refused with code %0d in capture state %0d", what, disarm_reason, state));
    end
    handover_wait_settled(200_000, {what, ": capture after DISARM"}, settled);
    waited = cycle - disarm;
    if (waited > handover_done_longest) handover_done_longest = waited;
    cap_state(state);
    cap_expect(state == 3'(CapDone), $sformatf("%s: capture state %0d after DISARM", what, state));

    handover_after_done(what);

    // the capture against the model, while the state is still Done
    capture = cap_finish();
    read_status64(RegRecordsLo, count);
    if (disarm_reason == ErrNone)
      cap_expect(capture.accept_stored(longint'(count)),
                 $sformatf("%s: record count %0d beyond the %0d offered", what, count, capture.stored));
    u_apb.read_ok(RegLossTotal, lost);
    if (lost == 0) cap_check_capture(capture, 0);
    else update_check_lossy(capture, lost);
    $display("%s: %s: %0d records stored, %0d lost, Done %0d cycles after DISARM", test_name, what, count, lost,
             waited);
  endtask

  task automatic test_handover_random();
    eph_buffer_cfg_t buffer = cap_buffer(64'h1000 * longint'($urandom_range(1, 8)), 2048, 0, $urandom_range(200, 4000));
    int rounds = $urandom_range(10, 16);
    logic [31:0] word;

    set_watchdog(1_500_000);
    cfg_policy.ctrlupd_interval = 16'(handover_pick(handover_interval_choice));
    cfg_policy.refresh_limit = 4'($urandom_range(2, 8));
    case ($urandom_range(3))
      0: {cfg_policy.idle_pd, cfg_policy.idle_sr} = {16'd0, 16'd0};
      1: {cfg_policy.idle_pd, cfg_policy.idle_sr} = {16'($urandom_range(16, 200)), 16'd0};
      2: {cfg_policy.idle_pd, cfg_policy.idle_sr} = {16'($urandom_range(16, 200)), 16'($urandom_range(300, 2000))};
      default: {cfg_policy.idle_pd, cfg_policy.idle_sr} = {16'd0, 16'($urandom_range(300, 2500))};
    endcase
    handover_rate = handover_pick('{20, 41, 64});
    handover_phy_gap_min = handover_pick('{100, 400, 2000});
    handover_phy_gap_max = handover_phy_gap_min * 4;
    $display("%s: ctrlupd_interval %0d, refresh_limit %0d, idle %0d/%0d, %0d records per 1024 cycles a stream, PHY updates every %0d to %0d cycles, %0d rounds",
             test_name, cfg_policy.ctrlupd_interval, cfg_policy.refresh_limit, cfg_policy.idle_pd, cfg_policy.idle_sr,
             handover_rate, handover_phy_gap_min, handover_phy_gap_max, rounds);

    cap_bring_up(buffer);
    cap_preset_lines(HostBurst, HandoverHostLines);
    u_streams.keep_log = 0;
    cap_configure_streams(handover_rate);
    for (int s = 0; s < CFG.num_streams; s++) u_streams.trigger_per_million[s] = $urandom_range(0, 2) == 0 ? 300 : 0;
    handover_watch = 1;
    handover_host_on = 1;
    handover_phy_on = 1;
    fork
      handover_host();
      handover_phy();
    join_none

    for (int round = 0; round < rounds; round++) handover_round(round);

    handover_host_on = 0;
    handover_phy_on = 0;
    wait fork;
    cap_wait_all(handover_reads);
    cap_wait_all(handover_writes);
    wait_cycles(200);
    cap_record_writes(handover_writes);
    cap_check_reads(handover_reads);
    foreach (handover_writes[i])
      cap_expect(handover_writes[i].bresp == RespOkay,
                 $sformatf("write at %09h response %0d", handover_writes[i].addr, handover_writes[i].bresp));
    u_apb.read_ok(RegRefMaxPostpone, word);

    $display("%s: %0d scheduler slots compared, %0d not on the DFI, %0d unplaced DFI slots outside tables, %0d player slots",
             test_name, handover_compared, handover_dropped, handover_strays, handover_player_slots);
    $display("%s: RUN_INIT %0d accepted (%0d empty, %0d with PREab, %0d in a power state, %0d with scheduler commands after the launch, %0d of them PRE or PREab), %0d refusals; LOAD_TIMING %0d accepted, %0d refused; ARM retried %0d times",
             test_name, handover_init_accepted, handover_init_empty, handover_init_with_preab, handover_init_in_power,
             handover_init_busy, handover_init_precharge, handover_init_refused, handover_load_accepted, handover_load_refused, handover_arm_refused);
    $display("%s: STATE reads with POWER active %0d, power-down %0d, self-refresh %0d, changing %0d", test_name,
             handover_power_seen[0], handover_power_seen[1], handover_power_seen[2], handover_power_seen[3]);
    $display("%s: %0d PHY updates, %0d controller updates, PDE %0d SRE %0d, %0d host reads, %0d host writes, longest DISARM to Done %0d cycles, REF_MAX_POSTPONE %0d, device max debt %0d",
             test_name, handover_phy_updates, u_phy.ctrlupd_count, u_phy.u_device.count_pde, u_phy.u_device.count_sre,
             handover_reads.size(), handover_writes.size(), handover_done_longest, word, u_phy.u_device.max_debt);
    tb_check(handover_compared > 0, "no scheduler slot compared");
  endtask

  // refreshes and power-down entries at the DFI, for the re-timing test
  longint retime_event_count = 0;
  longint retime_event_clock = -1;
  eph_cmd_e retime_event_cmd = CmdNop;

  always @(posedge clk)
    for (int p = 0; p < DfiPhases; p++)
      if (rst_n && eph_cmd_e'(dut_cmd[p]) inside {CmdRefab, CmdRefsb, CmdPde}) begin
        retime_event_count++;
        retime_event_clock = 4 * cycle + p;
        retime_event_cmd = eph_cmd_e'(dut_cmd[p]);
      end

  // LOAD_TIMING that lengthens tRFC and tRFCsb soon after a refresh or PDE of an idle block. The device
  // model holds the new set from the accepted command on, also against the commands before it.
  task automatic test_load_timing_retime();
    localparam int Loads = 16;
    localparam int LatestLoad = 120;
    eph_timing_t reset_set = cfg_timing;
    eph_timing_t short_set = cfg_timing;
    int idle_pd = 60 + $urandom_range(100);
    int errors_before;
    int lengthened = 0;

    set_watchdog(Loads * 4000 + 50_000);
    short_set.trfc = 10'd298;
    short_set.trfcsb = 10'd186;
    cfg_timing = short_set;
    cfg_policy.idle_pd = 16'(idle_pd);
    // A load refused in power-down is taken only after the refresh wake, which can bring the run past idle_sr,
    // and a block in self-refresh gives no further refresh or PDE to wait for.
    cfg_policy.idle_sr = 16'd0;
    bring_up();
    lf_staged = cfg_timing;
    lf_staged_limit = cfg_policy.refresh_limit;
    errors_before = int'(u_phy.u_device.errors);

    for (int i = 0; i < Loads; i++) begin
      eph_timing_t next_set = (i % 2 == 0) ? reset_set : short_set;
      longint seen = retime_event_count;
      longint event_clock;
      eph_cmd_e event_cmd;
      int delay = $urandom_range(LatestLoad);
      longint start;
      logic [31:0] reason;

      lf_stage(next_set, cfg_policy.refresh_limit, 0);
      while (retime_event_count == seen) @(posedge clk);
      event_clock = retime_event_clock;
      event_cmd = retime_event_cmd;
      wait_cycles(delay);

      // a changed set is refused while a round is owed, so it is written again until the round is paid
      start = cycle;
      do lf_load(next_set, cfg_policy.refresh_limit, 0, $sformatf("tRFC %0d", next_set.trfc), reason);
      while (reason == ErrLocked && cycle - start < 6000);
      if (reason != ErrNone) begin
        tb_error($sformatf("LOAD_TIMING with tRFC %0d refused, reason %0d", next_set.trfc, reason));
        continue;
      end
      if (i % 2 == 0) lengthened++;
      if (cycle - start > 8) begin
        event_clock = retime_event_clock;
        event_cmd = retime_event_cmd;
      end
      $display("%s: tRFC %0d from cycle %0d, %0d cycles after %s at clock %0d", test_name, next_set.trfc,
               pw_cmd_cycle, pw_cmd_cycle - event_clock / 4, event_cmd.name(), event_clock);
    end
    wait_cycles(2000);

    $display("%s: idle_pd %0d, %0d loads that lengthen tRFC, %0d refused with a round owed, device REFab %0d REFsb %0d PDE %0d SRE %0d, %0d flags",
             test_name, idle_pd, lengthened, lf_refused_owed, u_phy.u_device.count_refab, u_phy.u_device.count_refsb,
             u_phy.u_device.count_pde, u_phy.u_device.count_sre, int'(u_phy.u_device.errors) - errors_before);
    tb_check(u_phy.u_device.count_pde > 0, "the block never entered power-down");
  endtask

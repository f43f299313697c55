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
    bring_up();
    errors_before = int'(u_phy.u_device.errors);

    for (int i = 0; i < Loads; i++) begin
      eph_timing_t next_set = (i % 2 == 0) ? reset_set : short_set;
      longint seen = retime_event_count;
      longint event_clock;
      eph_cmd_e event_cmd;
      int delay = $urandom_range(LatestLoad);
      logic [31:0] reason;

      u_apb.write_ok(RegTRfc, {6'd0, next_set.trfcsb, 6'd0, next_set.trfc});
      while (retime_event_count == seen) @(posedge clk);
      event_clock = retime_event_clock;
      event_cmd = retime_event_cmd;
      wait_cycles(delay);
      dmc_command(CmdLoadTiming, reason);
      if (reason != ErrNone) begin
        tb_error($sformatf("LOAD_TIMING with tRFC %0d refused, reason %0d", next_set.trfc, reason));
        continue;
      end
      cfg_timing = next_set;
      u_phy.u_device.set_timing(cfg_timing, int'(cfg_policy.refresh_limit));
      if (i % 2 == 0) lengthened++;
      $display("%s: tRFC %0d from cycle %0d, %0d cycles after %s at clock %0d", test_name, next_set.trfc, cycle,
               delay, event_cmd.name(), event_clock);
    end
    wait_cycles(2000);

    $display("%s: idle_pd %0d, %0d loads that lengthen tRFC, device REFab %0d REFsb %0d PDE %0d SRE %0d, %0d flags",
             test_name, idle_pd, lengthened, u_phy.u_device.count_refab, u_phy.u_device.count_refsb,
             u_phy.u_device.count_pde, u_phy.u_device.count_sre, int'(u_phy.u_device.errors) - errors_before);
    tb_check(u_phy.u_device.count_pde > 0, "the block never entered power-down");
  endtask

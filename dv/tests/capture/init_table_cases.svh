  function automatic logic [31:0] init_word(input eph_cmd_e cmd, input int bg, input int bank);
    return {22'd0, 2'(bank), 1'b0, 3'(bg), cmd};
  endfunction

  // a word-0 write that the block must refuse, leaving the entry as it was
  task automatic init_word_refused(input int entry, input eph_cmd_e cmd, input int bg, input int bank);
    logic [31:0] old_word;
    logic [31:0] new_word;
    logic slverr;
    u_apb.read_ok(reg_init_table(entry, InitWordCmd), old_word);
    u_apb.apb_write(reg_init_table(entry, InitWordCmd), init_word(cmd, bg, bank), slverr);
    u_apb.read_ok(reg_init_table(entry, InitWordCmd), new_word);
    $display("%s: %s into entry %0d, PSLVERR %0d, word 0 0x%03x, was 0x%03x", test_name, cmd.name(), entry, slverr,
             new_word, old_word);
    tb_check(slverr, $sformatf("word-0 write of %s into init entry %0d completed without PSLVERR", cmd.name(), entry));
    tb_check(new_word == old_word, $sformatf("init entry %0d word 0 is 0x%03x after a refused %s write, was 0x%03x", entry,
                                        new_word, cmd.name(), old_word));
  endtask

  // RD and WR are refused in the init table as REFsb is, and a table around them still plays
  task automatic test_init_table_column_refused();
    logic [31:0] reason;
    logic [31:0] state;
    int waited = 0;

    set_watchdog(100_000);
    do begin
      u_apb.read_ok(RegState, state);
      waited++;
    end while (!(state & StatePhyReady) && waited < 1000);
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));

    init_table.delete();
    pw_table_entry(CmdPreab, 0, 0, 0, cfg_timing.trp);
    pw_table_entry(CmdAct, 1, 2, 16'h0123, 40);
    pw_table_entry(CmdMrw, 0, 0, {2'd0, 8'd13, 8'h04}, 40);
    pw_table_entry(CmdPreab, 0, 0, 0, cfg_timing.trp);
    pw_write_table();

    init_word_refused(1, CmdRd, 1, 2);
    init_word_refused(2, CmdWr, 1, 2);
    init_word_refused(3, CmdRefsb, 0, 2);
    init_word_refused(9, CmdRd, 0, 0);
    init_word_refused(9, CmdWr, 3, 1);

    pw_run_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
    wait_cycles(200);
    $display("%s: table of %0d entries played, device ACT %0d PREab %0d RD %0d WR %0d", test_name, init_table.size(),
             u_phy.u_device.count_act, u_phy.u_device.count_preab, u_phy.u_device.count_rd,
             u_phy.u_device.count_wr);
    tb_check(u_phy.u_device.count_rd == 0 && u_phy.u_device.count_wr == 0, "a RD or WR reached the DFI");
  endtask

  task automatic refusal_expect(input logic [31:0] bits, input int want, input string what);
    logic [31:0] reason;
    dmc_command(bits, reason);
    $display("%s: %s, CMD_ERROR %0d, expected %0d", test_name, what, reason, want);
    tb_check(reason == 32'(want), $sformatf("%s: CMD_ERROR %0d, expected %0d", what, reason, want));
  endtask

  // Each refusal comes from the first failing row of its command, made with two or more rows failing
  // at once where the ports allow it
  task automatic test_command_refusal_order();
    eph_buffer_cfg_t short_buffer = cap_buffer(0, 4, 8, 8);
    eph_buffer_cfg_t good_buffer = cap_buffer(0, 64, 0, 0);
    eph_timing_t bad_timing = cfg_timing;
    eph_policy_t bad_policy = cfg_policy;
    eph_buffer_cfg_t bad_buffer = cap_buffer(0, 0, 0, 0);
    logic [31:0] reason;
    logic [31:0] state;
    int waited = 0;

    set_watchdog(200_000);

    // The PHY model completes init 8 cycles after the request, before a test starts, so the block is
    // reset again and the PHY model's delay stretched while PHY_READY is held low for the first rows.
    rst_n <= 1'b0;
    u_phy.dfi_init_complete <= 1'b0;
    wait_cycles(16);
    rst_n <= 1'b1;
    while (!u_phy.init_start_seen && waited++ < 100) @(posedge clk);
    tb_check(u_phy.init_start_seen && !u_phy.dfi_init_complete, "dfi_init_start not seen after reset");
    u_phy.init_delay = 4000;
    u_apb.read_ok(RegState, state);
    tb_check((state & (StatePhyReady | StateTimingLoaded | StateInitDone)) == 0,
             $sformatf("STATE 0x%08x after reset", state));

    // no timing, no PHY_READY, no init
    refusal_expect(CmdRunInit, eph_ref_pkg::eph_ref_run_init_check(3'(CapIdle), 0, 0, 0, 0),
                   "RUN_INIT without timing and PHY_READY");
    refusal_expect(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapIdle), 0, 0, 0, 0, 0, cfg_buffer),
                   "ARM without timing and init");
    refusal_expect(CmdArm | CmdLoadTiming, 10, "ARM and LOAD_TIMING together");
    refusal_expect(32'd0, 10, "no command bit");

    // a PHY update requested as well
    u_phy.dfi_phyupd_req <= 1'b1;
    wait_cycles(4);
    refusal_expect(CmdRunInit, eph_ref_pkg::eph_ref_run_init_check(3'(CapIdle), 0, 1, 0, 0),
                   "RUN_INIT with a PHY update requested, without timing and PHY_READY");
    u_phy.dfi_phyupd_req <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((dfi_phyupd_ack || dfi_phyupd_req) && waited < 200);
    tb_check(!dfi_phyupd_ack, "dfi_phyupd_ack still high after the request dropped");

    // timing loaded with a set too short for its pre and post counts, init not run
    u_phy.init_delay = 1;
    waited = 0;
    do begin
      u_apb.read_ok(RegState, state);
      waited++;
    end while (!(state & StatePhyReady) && waited < 1000);
    tb_check((state & StatePhyReady) != 0, "PHY_READY never set");
    cfg_buffer = short_buffer;
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    refusal_expect(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapIdle), 0, 0, 0, 1, 0, short_buffer, Ecc),
                   "ARM before init with pre and post counts over the buffer");

    // staging that fails every LOAD_TIMING check
    bad_timing.trcd = 8'd0;
    bad_timing.fgr_mode = 1'b0;
    bad_policy.refsb_enable = 1'b1;
    bad_policy.refresh_limit = 4'd1;
    u_apb.write_timing(bad_timing);
    u_apb.write_policy(bad_timing, bad_policy);
    u_apb.write_buffer(bad_buffer);

    // the first init table after reset
    default_init_table();
    pw_write_table();
    pw_start_table(reason);
    tb_check(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
    u_apb.read_ok(RegState, state);
    tb_check((state & StateInitBusy) != 0, $sformatf("INIT_BUSY low after RUN_INIT, STATE 0x%08x", state));
    refusal_expect(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapIdle), 1, 0, 0, 1, 0, short_buffer, Ecc),
                   "ARM during the first init table");
    refusal_expect(CmdLoadTiming, 1, "LOAD_TIMING during the first init table with every check failing");
    refusal_expect(CmdRunInit, eph_ref_pkg::eph_ref_run_init_check(3'(CapIdle), 1, 0, 1, 1),
                   "RUN_INIT during the first init table");
    refusal_expect(CmdArm | CmdRunInit, 10, "ARM and RUN_INIT together during the first init table");
    u_apb.read_ok(RegState, state);
    tb_check((state & StateInitBusy) != 0, $sformatf("init ended before the refusals were made, STATE 0x%08x", state));
    waited = 0;
    do begin
      u_apb.read_ok(RegState, state);
      waited++;
    end while ((state & (StateInitBusy | StateInitDone)) != StateInitDone && waited < 20000);
    tb_check((state & StateInitDone) != 0, "first init table not done");

    // LOAD_TIMING checks taken away one by one
    refusal_expect(CmdLoadTiming, eph_ref_pkg::eph_ref_load_check(bad_timing, bad_policy, bad_buffer),
                   "LOAD_TIMING with every check failing");
    bad_timing.trcd = cfg_timing.trcd;
    u_apb.write_timing(bad_timing);
    refusal_expect(CmdLoadTiming, eph_ref_pkg::eph_ref_load_check(bad_timing, bad_policy, bad_buffer),
                   "LOAD_TIMING with refresh mode, buffer and policy failing");
    bad_timing.fgr_mode = cfg_timing.fgr_mode;
    u_apb.write_policy(bad_timing, bad_policy);
    refusal_expect(CmdLoadTiming, eph_ref_pkg::eph_ref_load_check(bad_timing, bad_policy, bad_buffer),
                   "LOAD_TIMING with buffer and policy failing");
    u_apb.write_buffer(short_buffer);
    refusal_expect(CmdLoadTiming, eph_ref_pkg::eph_ref_load_check(bad_timing, bad_policy, short_buffer),
                   "LOAD_TIMING with policy failing");

    // a later table, the rows as before
    u_apb.write_policy(cfg_timing, cfg_policy);
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    default_init_table(1);
    pw_write_table();
    pw_start_table(reason);
    tb_check(reason == ErrNone, $sformatf("second RUN_INIT refused, reason %0d", reason));
    refusal_expect(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapIdle), 1, 0, 0, 1, 1, short_buffer, Ecc),
                   "ARM during a later init table");
    waited = 0;
    do begin
      u_apb.read_ok(RegState, state);
      waited++;
    end while ((state & (StateInitBusy | StateInitDone)) != StateInitDone && waited < 20000);
    tb_check((state & StateInitDone) != 0, "second init table not done");

    // init done, ARM refused for size alone, then accepted
    refusal_expect(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapIdle), 0, 0, 0, 1, 1, short_buffer, Ecc),
                   "ARM with pre and post counts over the buffer");
    cfg_buffer = good_buffer;
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    refusal_expect(CmdDisarm, 9, "DISARM while Idle");
    refusal_expect(CmdArm, 0, "ARM");
    refusal_expect(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapArmed), 0, 0, 0, 1, 1, good_buffer, Ecc),
                   "ARM while Armed");
    refusal_expect(CmdDisarm, 0, "DISARM");
    wait_cycles(2000);
  endtask

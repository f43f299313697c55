  // a refused write changes neither the register nor CMD_ERROR
  task automatic lock_refused_write(input logic [11:0] addr, input logic [31:0] data, input string what);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] error_before;
    logic [31:0] error_after;
    logic slverr;
    u_apb.read_ok(RegCmdError, error_before);
    apb_read(addr, old_value, slverr);
    apb_write(addr, data, slverr);
    tb_check(slverr, $sformatf("%s: write of 0x%08x to 0x%03x accepted", what, data, addr));
    apb_read(addr, new_value, slverr);
    u_apb.read_ok(RegCmdError, error_after);
    tb_check(new_value == old_value, $sformatf("%s: 0x%03x read 0x%08x, 0x%08x after the refused write", what, addr, old_value,
                                        new_value));
    tb_check(error_after == error_before, $sformatf("%s: CMD_ERROR went from %0d to %0d", what, error_before,
                                                    error_after));
  endtask

  task automatic lock_command(input logic [31:0] bits, input logic [31:0] want, input string what);
    logic [31:0] reason;
    logic [31:0] state_before;
    logic [31:0] state_after;
    logic [31:0] code;
    u_apb.read_ok(RegState, state_before);
    dmc_command(bits, reason);
    u_apb.read_ok(RegState, state_after);
    u_apb.read_ok(RegCmdError, code);
    tb_check(reason == want && code == want, $sformatf("%s: command 0x%02x gave reason %0d, CMD_ERROR %0d, expected %0d",
                                                       what, bits, reason, code, want));
    if (want != ErrNone)
      tb_check(state_after[2:0] == state_before[2:0] && (state_after & StateInitBusy) == (state_before & StateInitBusy),
               $sformatf("%s: refused command moved STATE from 0x%08x to 0x%08x", what, state_before, state_after));
  endtask

  task automatic lock_staging_refused(input string what);
    lock_refused_write(RegTRefi, 32'h0048_1000, what);
    lock_refused_write(RegInitLen, 32'd3, what);
    lock_refused_write(reg_init_table(2, InitWordWait), 32'd99, what);
  endtask

  task automatic test_apb_locked_writes();
    logic [11:0] read_only[$] = '{RegId, RegState, RegCmdError, RegTrigAddrLo, RegCommitHi, RegRecordsLo,
                                  RegLossTotal, RegOrderStreams, RegRowHits, RegHostReads, RegLatMax,
                                  RegRefMaxPostpone, RegPdEntries, RegSrEntries, reg_loss_stream(7)};
    logic [11:0] write_only[$] = '{RegCmd, RegCounterClear};
    logic [31:0] enable_bits = CFG.ecc ? 32'h1ff : 32'h3f;
    logic [31:0] value;
    logic [31:0] reason;
    logic [31:0] state;
    logic slverr;
    int polls = 0;

    set_watchdog(200_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    cfg_buffer = cap_buffer(0, 4096, 0, 8000);
    bring_up();
    if (CFG.ecc) begin
      read_only.push_back(RegEccStatus);
      read_only.push_back(RegEccCorrected);
      read_only.push_back(RegScrubPos);
      write_only.push_back(RegEccLogClear);
    end

    // read-only and write-only registers, with CMD_ERROR holding a code
    lock_command(CmdDisarm, ErrNotArmed, "DISARM while idle");
    foreach (read_only[i]) lock_refused_write(read_only[i], 32'hffff_ffff, "read-only register");
    foreach (write_only[i]) begin
      apb_read(write_only[i], value, slverr);
      tb_check(!slverr && value == 0, $sformatf("write-only 0x%03x reads 0x%08x, slverr %0b", write_only[i], value,
                                                slverr));
    end

    // offsets with bits [1:0] set are unaligned
    apb_read(RegId + 12'h1, value, slverr);
    tb_check(slverr && value == 0, $sformatf("read at 0x001: slverr %0b, data 0x%08x", slverr, value));
    apb_read(RegState + 12'h2, value, slverr);
    tb_check(slverr && value == 0, $sformatf("read at 0x00a: slverr %0b, data 0x%08x", slverr, value));
    lock_refused_write(RegIrqEnable + 12'h3, 32'h3f, "unaligned write to IRQ_ENABLE");
    u_apb.read_ok(RegIrqEnable, value);
    tb_check(value == 0, $sformatf("IRQ_ENABLE 0x%08x after an unaligned write", value));

    // enable bits of the build only, and a W1C write of zero clears nothing
    u_apb.write_ok(RegIrqEnable, 32'hffff_ffff);
    u_apb.read_ok(RegIrqEnable, value);
    tb_check(value == enable_bits, $sformatf("IRQ_ENABLE reads 0x%08x after writing ones, 0x%08x expected", value,
                                             enable_bits));
    u_apb.write_ok(RegIrqEnable, 32'h0);
    u_apb.read_ok(RegIrqStatus, value);
    tb_check(value == IrqInitDone, $sformatf("IRQ_STATUS 0x%08x after bring-up", value));
    u_apb.write_ok(RegIrqStatus, 32'h0);
    u_apb.write_ok(RegIrqStatus, ~IrqInitDone);
    u_apb.read_ok(RegIrqStatus, value);
    tb_check(value == IrqInitDone, $sformatf("IRQ_STATUS 0x%08x after writes that clear no set bit", value));
    u_apb.write_ok(RegIrqStatus, IrqInitDone);

    // while a table plays, ARM meets the lock before the init check
    u_apb.write_ok(RegInitLen, 32'(init_table.size()));
    u_phy.u_device.expect_init(init_table);
    lock_command(CmdRunInit, ErrNone, "RUN_INIT");
    while (u_phy.u_device.init_index < 1 && polls++ < 5000) @(posedge clk);
    polls = 0;
    lock_command(CmdArm, ErrLocked, "ARM while init runs");
    lock_command(CmdRunInit, ErrLocked, "RUN_INIT while init runs");
    lock_command(CmdForceTrigger, ErrNotArmed, "FORCE_TRIGGER while init runs");
    lock_staging_refused("init running");
    u_apb.read_ok(RegState, state);
    tb_check((state & StateInitBusy) != 0, "table ended before the checks made while it plays");
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while ((state & StateInitBusy) != 0 && polls < 20_000);

    // armed and triggered
    lock_command(CmdArm, ErrNone, "ARM");
    lock_command(CmdRunInit, ErrLocked, "RUN_INIT while armed");
    lock_staging_refused("armed");
    cap_configure_streams(40);
    u_streams.start();
    lock_command(CmdForceTrigger, ErrNone, "FORCE_TRIGGER");
    polls = 0;
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while (state[2:0] != 3'(CapTriggered) && polls < 2000);
    tb_check(state[2:0] == 3'(CapTriggered), $sformatf("capture state %0d after FORCE_TRIGGER", state[2:0]));
    lock_command(CmdForceTrigger, ErrNotArmed, "FORCE_TRIGGER while triggered");
    lock_command(CmdArm, ErrLocked, "ARM while triggered");
    lock_command(CmdLoadTiming, ErrLocked, "LOAD_TIMING while triggered");
    lock_command(CmdRunInit, ErrLocked, "RUN_INIT while triggered");
    lock_staging_refused("triggered");

    // Stopping lasts while a PHY update holds the capture writes in the queue
    hold_scheduler();
    wait_cycles(200);
    lock_command(CmdDisarm, ErrNone, "DISARM");
    u_streams.stop();
    u_apb.read_ok(RegState, state);
    tb_check(state[2:0] == 3'(CapStopping), $sformatf("capture state %0d after DISARM with writes held", state[2:0]));
    lock_command(CmdDisarm, ErrNotArmed, "DISARM while stopping");
    lock_command(CmdForceTrigger, ErrNotArmed, "FORCE_TRIGGER while stopping");
    lock_command(CmdArm, ErrLocked, "ARM while stopping");
    lock_command(CmdLoadTiming, ErrLocked, "LOAD_TIMING while stopping");
    lock_staging_refused("stopping");
    release_scheduler();

    // Done: commands refused, staging open, and an accepted command clears CMD_ERROR
    polls = 0;
    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while (state[2:0] != 3'(CapDone) && polls < 20_000);
    lock_command(CmdDisarm, ErrNotArmed, "DISARM in Done");
    lock_command(CmdForceTrigger, ErrNotArmed, "FORCE_TRIGGER in Done");
    apb_write(RegTRefi, {8'd0, cfg_timing.trefsbrd, cfg_timing.trefi}, slverr);
    tb_check(!slverr, "staging write refused in Done");
    u_apb.read_ok(RegCmdError, value);
    tb_check(value == ErrNotArmed, $sformatf("CMD_ERROR %0d after a staging write", value));
    lock_command(CmdLoadTiming, ErrNone, "LOAD_TIMING in Done");
  endtask

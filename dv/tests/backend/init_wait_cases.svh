  // first cycle with irq high since the test last cleared this
  longint iw_irq_rise = -1;

  always @(posedge clk)
    if (rst_n && irq && iw_irq_rise < 0) iw_irq_rise = cycle;

  // a short table that ends on a mode register write, so the end of its last wait is exact
  localparam int IwLastWait = 160;

  function automatic void iw_table(input int variant);
    init_table.delete();
    pw_table_entry(CmdMpc, 0, 0, 'h05, 200);
    pw_table_entry(CmdMrw, 0, 0, 32'({8'd2, 8'(variant)}), 34);
    pw_table_entry(CmdMrw, 0, 0, 32'({8'd4, 8'h10}), 34);
    pw_table_entry(CmdMrw, 0, 0, 32'({8'd13, 8'(4 + variant)}), IwLastWait);
  endfunction

  task automatic iw_read(input logic [11:0] addr, output logic [31:0] value, output longint access);
    u_apb.read_ok(addr, value);
    access = cycle - 1;
  endtask

  task automatic iw_dropped_write(input logic [11:0] addr, input logic [31:0] data, input string what);
    logic slverr;
    apb_write(addr, data, slverr);
    tb_check(slverr, $sformatf("%s: write of 0x%08x completed without PSLVERR while RUN_INIT waits", what, data));
  endtask

  task automatic iw_refused(input logic [31:0] command, input int expected, input string what);
    logic [31:0] reason;
    dmc_command(command, reason);
    tb_check(reason == expected, $sformatf("%s while RUN_INIT waits: code %0d, expected %0d", what, reason,
                                           expected));
    // an accepted ARM would hold off the table, so it is taken back
    if (command == CmdArm && reason == ErrNone) dmc_command(CmdDisarm, reason);
  endtask

  // reads of one bit, which must be set from the access phase first to last and clear otherwise
  function automatic void iw_check_reads(input string name, input string field, input longint access[$],
                                         input logic [31:0] value[$], input logic [31:0] mask, input longint first,
                                         input longint last);
    int wrong = 0;
    longint first_wrong = -1;
    longint last_wrong = -1;
    foreach (access[i])
      if (((value[i] & mask) != 0) != (access[i] >= first && access[i] <= last)) begin
        if (wrong == 0) first_wrong = access[i];
        last_wrong = access[i];
        wrong++;
      end
    tb_check(wrong == 0, $sformatf("%s: %s wrong in %0d of %0d reads, in cycles %0d to %0d, set from %0d to %0d wanted",
                                   name, field, wrong, access.size(), first_wrong, last_wrong, first, last));
  endfunction

  // RUN_INIT written just after PDE or SRE. tPD and tCSR are long, so the bus cannot leave the state
  // before the refused commands and dropped writes are made.
  task automatic iw_case(input bit self_refresh, input int variant);
    string name = self_refresh ? string'("self-refresh") : string'("power-down");
    logic [31:0] reason;
    logic [31:0] value;
    logic [31:0] staged_refi;
    logic [31:0] staged_len;
    logic [11:0] table_addr[$];
    logic [31:0] table_word[$];
    longint state_cycle[$];
    logic [31:0] state_value[$];
    longint irq_cycle[$];
    logic [31:0] irq_value[$];
    longint access;
    longint entry_t;
    longint run_cycle;
    longint end_cycle;
    int last = 3;
    int unsigned exits;
    int wait_clocks;
    eph_axi_txn t;

    // table, staging and interrupt state before RUN_INIT
    iw_table(variant);
    pw_write_table();
    u_apb.read_ok(RegTRefi, staged_refi);
    u_apb.read_ok(RegInitLen, staged_len);
    foreach (init_table[i])
      for (int w = 0; w < 3; w++) begin
        table_addr.push_back(reg_init_table(i, 12'(4 * w)));
        u_apb.read_ok(table_addr[$], value);
        table_word.push_back(value);
      end
    u_apb.write_ok(RegIrqStatus, IrqInitDone);
    u_apb.write_ok(RegIrqEnable, IrqInitDone);

    // a read keeps the bus awake until the entry waited for
    pw_read(burst_of(variant, 1, 300 + variant, 3, cfg_hash), {name, ": read before the entry"}, t);
    wait_cycles(2);
    iw_irq_rise = -1;
    pw_wait_entry(self_refresh, 20_000, entry_t);
    if (entry_t < 0) return;
    exits = self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx;

    pw_start_table(reason);
    run_cycle = pw_cmd_cycle;
    tb_check(reason == ErrNone, $sformatf("%s: RUN_INIT refused, reason %0d", name, reason));
    if (reason != ErrNone) return;
    $display("%s: %s: RUN_INIT access phase in cycle %0d, %0d clocks after %s", test_name, name, run_cycle,
             4 * run_cycle - entry_t, self_refresh ? "SRE" : "PDE");

    // refusals and dropped writes while the RUN_INIT waits
    iw_read(RegState, value, access);
    state_cycle.push_back(access);
    state_value.push_back(value);
    iw_dropped_write(RegTRefi, staged_refi ^ 32'h0000_0100, "T_REFI");
    iw_dropped_write(RegInitLen, staged_len - 1, "INIT_LEN");
    iw_dropped_write(reg_init_table(0, InitWordCmd), 32'(CmdMrw), "INIT_TABLE(0) word 0");
    iw_dropped_write(reg_init_table(1, InitWordWait), 32'd4, "INIT_TABLE(1) word 8");
    iw_dropped_write(reg_init_table(last, InitWordAddr), 32'(init_table[last].addr ^ 18'h1), "INIT_TABLE(3) word 4");
    u_apb.read_ok(RegCmdError, value);
    tb_check(value == ErrNone, $sformatf("%s: CMD_ERROR %0d after dropped writes", name, value));
    iw_refused(CmdRunInit, eph_ref_pkg::eph_ref_run_init_check(3'(CapIdle), 1, 0, 1, 1), "a second RUN_INIT");
    iw_refused(CmdLoadTiming, int'(ErrLocked), "LOAD_TIMING");
    iw_refused(CmdArm, eph_ref_pkg::eph_ref_arm_check(3'(CapIdle), 1, 0, 0, 1, 1, cfg_buffer, Ecc), "ARM");
    iw_read(RegState, value, access);
    state_cycle.push_back(access);
    state_value.push_back(value);
    tb_check((self_refresh ? u_phy.u_device.count_srx : u_phy.u_device.count_pdx) == exits,
             $sformatf("%s: the bus left the state before cycle %0d, when the refusals were made", name, cycle));

    // what a dropped write leaves
    u_apb.read_ok(RegTRefi, value);
    tb_check(value == staged_refi, $sformatf("%s: T_REFI 0x%08x after a dropped write, 0x%08x before", name, value,
                                             staged_refi));
    u_apb.read_ok(RegInitLen, value);
    tb_check(value == staged_len, $sformatf("%s: INIT_LEN %0d after a dropped write, %0d before", name, value,
                                            staged_len));
    foreach (table_addr[i]) begin
      u_apb.read_ok(table_addr[i], value);
      tb_check(value == table_word[i], $sformatf("%s: init table word 0x%03x is 0x%08x, 0x%08x before RUN_INIT",
                                                 name, table_addr[i], value, table_word[i]));
    end

    // STATE and IRQ_STATUS until after the table; the device model checks the played entries
    while (!u_phy.u_device.initialized && cycle - run_cycle < 6000) begin
      iw_read(RegState, value, access);
      state_cycle.push_back(access);
      state_value.push_back(value);
      iw_read(RegIrqStatus, value, access);
      irq_cycle.push_back(access);
      irq_value.push_back(value);
    end
    tb_check(u_phy.u_device.initialized && u_phy.u_device.init_index == init_table.size(),
             $sformatf("%s: %0d of %0d entries played by cycle %0d", name, u_phy.u_device.init_index,
                       init_table.size(), cycle));
    if (!u_phy.u_device.initialized) return;
    wait_clocks = u_phy.u_device.init_prev_wait == 0 ? 1 : u_phy.u_device.init_prev_wait;
    end_cycle = (u_phy.u_device.init_prev_t + longint'(wait_clocks) - 1) / 4;
    while (cycle < end_cycle + 8) begin
      iw_read(RegState, value, access);
      state_cycle.push_back(access);
      state_value.push_back(value);
      iw_read(RegIrqStatus, value, access);
      irq_cycle.push_back(access);
      irq_value.push_back(value);
    end
    $display("%s: %s: exit in cycle %0d, first entry in %0d, last wait ends in %0d, irq first high in %0d",
             test_name, name, pw_last(self_refresh ? CmdSrx : CmdPdx) / 4, u_phy.u_device.init_first_t / 4, end_cycle,
             iw_irq_rise);

    // INIT_BUSY from RUN_INIT + 2 to the end + 1, INIT_DONE from the end + 2
    iw_check_reads(name, "STATE.INIT_BUSY", state_cycle, state_value, StateInitBusy, run_cycle + 2, end_cycle + 1);
    iw_check_reads(name, "IRQ_STATUS.INIT_DONE", irq_cycle, irq_value, IrqInitDone, end_cycle + 2, cycle);
    tb_check(iw_irq_rise == end_cycle + 2,
             $sformatf("%s: irq first high in cycle %0d, table end in %0d", name, iw_irq_rise, end_cycle));

    // the lock ends with the table
    dmc_command(CmdLoadTiming, reason);
    tb_check(reason == ErrNone, $sformatf("%s: LOAD_TIMING after the table refused, reason %0d", name, reason));
    u_apb.write_ok(RegIrqStatus, IrqInitDone);
    u_apb.write_ok(RegIrqEnable, 32'd0);
    pw_read(burst_of(variant + 2, 2, 310 + variant, 7, cfg_hash), {name, ": read after the table"}, t);
  endtask

  task automatic test_init_wait_locked();
    set_watchdog(40_000);
    cfg_timing.tpd = 8'd240;
    cfg_timing.tcsr = 8'd240;
    pw_bring_up(40, 300);
    iw_case(0, 1);
    iw_case(1, 2);
  endtask

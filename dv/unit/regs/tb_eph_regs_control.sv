`timescale 1ns / 1ps

module tb_eph_regs_control;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgEcc;

  localparam int CmdLoadTiming = 0;
  localparam int CmdRunInit = 1;
  localparam int CmdArm = 2;
  localparam int CmdDisarm = 3;
  localparam int CmdForceTrigger = 4;
  localparam int CmdFill = 5;
  localparam int StateInitDone = 3;
  localparam int StateInitBusy = 4;
  localparam int IrqInitDone = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.8335 clk = ~clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // APB and decode
  logic access = 1'b0;
  logic write_access = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [1:0] table_word = '0;
  logic pslverr;
  logic addr_table = 1'b0;
  logic addr_staging = 1'b0;
  logic addr_cmd = 1'b0;
  logic addr_irq_status = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;

  // status seen by the refusals
  logic [3:0] load_error = '0;
  logic arm_too_large = 1'b0;
  logic timing_loaded = 1'b0;
  logic scrub_empty = 1'b0;
  logic arm_ok = 1'b1;
  eph_cap_state_e capture_state = CapIdle;
  logic init_busy = 1'b0;
  logic init_waiting = 1'b0;
  logic init_done = 1'b0;
  logic phy_ready = 1'b0;
  logic update_busy = 1'b0;
  logic writes_busy = 1'b0;
  logic fill_busy = 1'b0;
  logic cmd_fill;
  logic refresh_owed = 1'b0;
  logic reads_queued = 1'b0;

  // the compare comes from the settings register, or from the testbench in the random case
  logic from_settings = 1'b0;
  logic differ_driven = 1'b0;
  logic refresh_driven = 1'b0;
  logic settings_differ;
  logic settings_refresh_differ;
  logic spacings_differ;
  logic refresh_differ;
  logic [3:0] settings_load_error;
  eph_timing_t timing;
  /* verilator lint_off UNUSEDSIGNAL */
  logic settings_arm_too_large;
  eph_policy_t policy;
  eph_buffer_cfg_t buffer_cfg;
  eph_hash_t hash;
  logic settings_loaded;
  logic timing_new;
  logic [6:0] init_length;
  logic [31:0] staging_read_data;
  logic staging_hit;
  eph_burst_addr_t scrub_base;
  logic [BurstAddrWidth-1:0] scrub_size;
  logic [23:0] scrub_interval;
  logic [15:0] scrub_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  assign spacings_differ = from_settings ? settings_differ : differ_driven;
  assign refresh_differ = from_settings ? settings_refresh_differ : refresh_driven;

  logic cmd_arm;
  logic cmd_disarm;
  logic cmd_force_trigger;
  logic cmd_run_init;
  logic load_accept;
  logic fill_accept;
  logic staging_write;
  logic table_write_en;
  logic counter_clear;
  logic [31:0] state;
  logic [31:0] irq_status_value;
  logic [31:0] irq_enable_value;
  logic [3:0] cmd_error_value;
  logic irq;

  int refusals[16];

  eph_regs_control #(
      .CFG(CFG)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .write_access(write_access),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .table_word(table_word),
      .pslverr(pslverr),
      .addr_mapped(1'b1),
      .addr_read_only(1'b0),
      .addr_table(addr_table),
      .addr_staging(addr_staging),
      .addr_cmd(addr_cmd),
      .addr_irq_status(addr_irq_status),
      .addr_irq_enable(1'b0),
      .addr_counter_clear(1'b0),
      .load_error(load_error),
      .arm_too_large(arm_too_large),
      .spacings_differ(spacings_differ),
      .refresh_differ(refresh_differ),
      .timing_loaded(timing_loaded),
      .scrub_empty(scrub_empty),
      .cmd_arm(cmd_arm),
      .cmd_disarm(cmd_disarm),
      .cmd_force_trigger(cmd_force_trigger),
      .cmd_run_init(cmd_run_init),
      .load_accept(load_accept),
      .fill_accept(fill_accept),
      .staging_write(staging_write),
      .table_write_en(table_write_en),
      .counter_clear(counter_clear),
      .arm_ok(arm_ok),
      .capture_state(capture_state),
      .init_busy(init_busy),
      .init_waiting(init_waiting),
      .init_done(init_done),
      .phy_ready(phy_ready),
      .trigger_seen(1'b0),
      .power_state(2'd0),
      .update_busy(update_busy),
      .writes_busy(writes_busy),
      .fill_busy(fill_busy),
      .cmd_fill(cmd_fill),
      .refresh_owed(refresh_owed),
      .reads_queued(reads_queued),
      .loss_event('0),
      .order_error_event('0),
      .trigger_event(1'b0),
      .capture_done_event(1'b0),
      .update_timeout_event(1'b0),
      .ecc_irq_set('0),
      .state(state),
      .irq_status_value(irq_status_value),
      .irq_enable_value(irq_enable_value),
      .cmd_error_value(cmd_error_value),
      .irq(irq)
  );

  eph_settings #(
      .CFG(CFG)
  ) u_settings (
      .write_en(staging_write),
      .addr(paddr),
      .write_data(pwdata),
      .read_data(staging_read_data),
      .hit(staging_hit),
      .load(load_accept),
      .load_error(settings_load_error),
      .arm_too_large(settings_arm_too_large),
      .spacings_differ(settings_differ),
      .refresh_differ(settings_refresh_differ),
      .timing_loaded(settings_loaded),
      .*
  );

  // the FILL pulse comes back from the ECC registers one cycle after the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_fill <= 1'b0;
    else cmd_fill <= fill_accept;
  end

  `include "tb_common.svh"

  // the refusal rows of each command, in the interface's order
  function automatic int expected_code(input logic [31:0] word);
    bit idle_or_done = capture_state inside {CapIdle, CapDone};
    bit locked = !idle_or_done || init_busy || init_waiting || cmd_run_init;
    bit writes = writes_busy || (capture_state == CapStopping);
    bit fill = cmd_fill || fill_busy;
    // read the compare's source, because the net takes a change made in this step only later
    bit differ = from_settings ? settings_differ : differ_driven;
    bit refresh = from_settings ? settings_refresh_differ : refresh_driven;
    if (word[31:6] != '0 || !$onehot(word[5:0])) return 10;
    if (word[CmdLoadTiming]) begin
      if (locked || writes || fill) return 1;
      if (differ && (refresh_owed || reads_queued)) return 1;
      if (refresh && refresh_owed) return 1;
      return int'(load_error);
    end
    if (word[CmdRunInit]) begin
      if (locked || update_busy || fill) return 1;
      if (init_done && (refresh_owed || reads_queued)) return 1;
      if (!timing_loaded) return 6;
      if (!phy_ready) return 7;
      return 0;
    end
    if (word[CmdArm]) begin
      if (locked || !arm_ok || fill) return 1;
      if (!timing_loaded) return 6;
      if (!init_done) return 7;
      if (arm_too_large) return 8;
      return 0;
    end
    if (word[CmdDisarm]) return (capture_state inside {CapArmed, CapTriggered}) ? 0 : 9;
    if (word[CmdForceTrigger]) return (capture_state == CapArmed) ? 0 : 9;
    if (locked || !init_done || writes || fill) return 1;
    if (scrub_empty) return 4;
    return 0;
  endfunction

  // the access phase ends at the next edge
  task automatic end_access();
    @(posedge clk);
    #0.1;
    access = 1'b0;
    write_access = 1'b0;
    pwrite = 1'b0;
    addr_cmd = 1'b0;
    addr_table = 1'b0;
    addr_staging = 1'b0;
    addr_irq_status = 1'b0;
  endtask

  // one CMD write; inputs change just past the edge and the access is checked before the next
  task automatic command(input logic [31:0] word, input string what);
    int want;
    want = expected_code(word);
    access = 1'b1;
    write_access = 1'b1;
    pwrite = 1'b1;
    addr_cmd = 1'b1;
    pwdata = word;
    #0.5;
    check(pslverr == (want != 0), $sformatf(
          "%s: PSLVERR %0b, code %0d expected", what, pslverr, want));
    check(load_accept == (want == 0 && word == 32'(1 << CmdLoadTiming)), {
          what, ": LOAD_TIMING accept"});
    end_access();
    check(int'(cmd_error_value) == want, $sformatf(
          "%s: CMD_ERROR %0d, %0d expected", what, cmd_error_value, want));
    check(
        {cmd_fill, cmd_force_trigger, cmd_disarm, cmd_arm, cmd_run_init} ==
              ((want == 0) ? word[5:1] : 5'd0),
        {what, ": command pulses"});
    refusals[want]++;
  endtask

  // one INIT_TABLE write of the given word
  task automatic table_write(input logic [1:0] word, input logic [31:0] data, input bit refused,
                             input string what);
    access = 1'b1;
    write_access = 1'b1;
    pwrite = 1'b1;
    addr_table = 1'b1;
    table_word = word;
    pwdata = data;
    #0.5;
    check(pslverr == refused && table_write_en == !refused, $sformatf(
          "%s: PSLVERR %0b, write enable %0b", what, pslverr, table_write_en));
    end_access();
  endtask

  // one write to a staging register, or to IRQ_STATUS
  task automatic other_write(input bit staging, input logic [31:0] data, input bit refused,
                             input string what);
    access = 1'b1;
    write_access = 1'b1;
    pwrite = 1'b1;
    addr_staging = staging;
    addr_irq_status = !staging;
    pwdata = data;
    #0.5;
    check(pslverr == refused && staging_write == (staging && !refused), $sformatf(
          "%s: PSLVERR %0b, staging write %0b", what, pslverr, staging_write));
    end_access();
  endtask

  // the flags settle just after the inputs change
  task automatic check_init_flags(input bit busy_shown, input bit done_shown, input bit irq_done,
                                  input string what);
    #0.05;
    check(
        state[StateInitBusy] == busy_shown && state[StateInitDone] == done_shown &&
          irq_status_value[IrqInitDone] == irq_done,
        $sformatf(
        "%s: STATE.INIT_BUSY %0b, STATE.INIT_DONE %0b, IRQ_STATUS.INIT_DONE %0b",
        what,
        state[StateInitBusy],
        state[StateInitDone],
        irq_status_value[IrqInitDone]
        ));
  endtask

  // quiet status, with init done or not
  task automatic calm_status(input bit done);
    capture_state = CapIdle;
    timing_loaded = 1'b1;
    phy_ready = 1'b1;
    init_busy = 1'b0;
    init_waiting = 1'b0;
    init_done = done;
    arm_ok = 1'b1;
    arm_too_large = 1'b0;
    update_busy = 1'b0;
    writes_busy = 1'b0;
    load_error = '0;
    scrub_empty = 1'b0;
  endtask

  task automatic settle();
    fill_busy = 1'b0;
    wait_cycles(2);
  endtask

  // ARM while the first table plays, and while a later one does
  task automatic case_arm_in_init();
    settle();
    capture_state = CapIdle;
    timing_loaded = 1'b1;
    phy_ready = 1'b1;
    init_busy = 1'b1;
    init_done = 1'b0;
    command(32'(1 << CmdArm), "ARM in the first table");
    check(cmd_error_value == 4'd1, "ARM in the first table not refused as locked");
    init_done = 1'b1;
    command(32'(1 << CmdArm), "ARM in a later table");
    timing_loaded = 1'b0;
    init_done = 1'b0;
    command(32'(1 << CmdArm), "ARM in the first table without a timing set");
    init_busy = 1'b0;
    command(32'(1 << CmdArm), "ARM without a timing set");
    arm_ok = 1'b0;
    timing_loaded = 1'b1;
    command(32'(1 << CmdArm), "ARM with capture writes in flight before init");
    arm_ok = 1'b1;
    fill_busy = 1'b1;
    command(32'(1 << CmdArm), "ARM in a fill before init");
    settle();
  endtask

  // word 0 refuses RD, WR and REFsb, and nothing else; the other words take any data
  task automatic case_table_commands();
    settle();
    capture_state = CapIdle;
    init_busy = 1'b0;
    for (int c = 0; c < 16; c++) begin
      bit refused = c inside {int'(CmdRd), int'(CmdWr), int'(CmdRefsb)};
      table_write(2'd0, {22'd0, 2'd1, 1'b0, 3'd2, 4'(c)}, refused, $sformatf(
                  "word 0 with command %0d", c));
    end
    table_write(2'd1, 32'(CmdRd), 1'b0, "word 1 with the RD code");
    table_write(2'd2, 32'(CmdWr), 1'b0, "word 2 with the WR code");
    init_busy = 1'b1;
    table_write(2'd0, 32'(CmdMrw), 1'b1, "word 0 while init runs");
    init_busy = 1'b0;
    init_waiting = 1'b1;
    table_write(2'd0, 32'(CmdMrw), 1'b1, "word 0 while RUN_INIT waits");
    init_waiting = 1'b0;
  endtask

  // A RUN_INIT accepted in power-down waits for the bus, with the player's waiting flag from the
  // cycle after the command pulse until busy rises. The commands follow each other without idle
  // cycles, so the first lands in the pulse cycle itself.
  task automatic case_run_init_waits(input bit first);
    string run = first ? "first RUN_INIT" : "later RUN_INIT";
    settle();
    calm_status(!first);
    wait_cycles(2);
    other_write(1'b0, 32'(1 << IrqInitDone), 1'b0, "IRQ_STATUS.INIT_DONE cleared");
    check_init_flags(1'b0, !first, 1'b0, {run, ": before RUN_INIT"});

    command(32'(1 << CmdRunInit), {run, " in power-down"});
    check(cmd_error_value == 4'd0, {run, " in power-down refused"});
    command(32'(1 << CmdArm), {run, ": ARM in the command pulse cycle"});
    check(cmd_error_value == 4'd1, {run, ": ARM in the command pulse cycle not locked"});
    init_waiting = 1'b1;
    check_init_flags(1'b1, !first, 1'b0, {run, ": wait begun"});

    // every locked command and write in the wait
    command(32'(1 << CmdLoadTiming), {run, ": LOAD_TIMING in the wait"});
    check_init_flags(1'b1, !first, 1'b0, {run, ": after LOAD_TIMING"});
    other_write(1'b1, 32'd7, 1'b1, {run, ": staging write in the wait"});
    check_init_flags(1'b1, !first, 1'b0, {run, ": after the staging write"});
    table_write(2'd0, 32'(CmdMrw), 1'b1, {run, ": table write in the wait"});
    check_init_flags(1'b1, !first, 1'b0, {run, ": after the table write"});
    command(32'(1 << CmdRunInit), {run, ": second RUN_INIT in the wait"});
    check(cmd_error_value == 4'd1, {run, ": second RUN_INIT in the wait not locked"});
    command(32'(1 << CmdArm), {run, ": ARM in the wait"});
    check(cmd_error_value == 4'd1, {run, ": ARM in the wait not locked"});
    command(32'(1 << CmdFill), {run, ": FILL in the wait"});
    check(cmd_error_value == 4'd1, {run, ": FILL in the wait not locked"});
    for (int i = 0; i < 4; i++) begin
      wait_cycles(1);
      check_init_flags(1'b1, !first, 1'b0, {run, ": idle in the wait"});
    end

    // the bus wakes and the table plays
    init_waiting = 1'b0;
    init_busy = 1'b1;
    for (int i = 0; i < 3; i++) begin
      check_init_flags(1'b1, !first, 1'b0, {run, ": table playing"});
      wait_cycles(1);
    end
    command(32'(1 << CmdArm), {run, ": ARM while the table plays"});
    check(cmd_error_value == 4'd1, {run, ": ARM while the table plays not locked"});

    // the table ends, and STATE and the interrupt follow a cycle later
    init_busy = 1'b0;
    init_done = 1'b1;
    check_init_flags(1'b1, !first, 1'b0, {run, ": last cycle of the table seen"});
    wait_cycles(1);
    check_init_flags(1'b0, 1'b1, 1'b1, {run, ": table ended"});
    command(32'(1 << CmdArm), {run, ": ARM after the table"});
    check(cmd_error_value == 4'd0, {run, ": ARM after the table refused"});
    settle();
  endtask

  // one staging write, then the setup cycle of the next transfer
  task automatic stage(input logic [11:0] addr, input logic [31:0] data, input string what);
    paddr = addr;
    other_write(1'b1, data, 1'b0, what);
    paddr = '0;
    wait_cycles(1);
  endtask

  // one command with the owed and queued flags given, checked against its own code
  task automatic flagged(input int command_bit, input bit owed, input bit queued, input int code,
                         input string what);
    refresh_owed = owed;
    reads_queued = queued;
    command(32'(1) << command_bit, what);
    check(int'(cmd_error_value) == code, $sformatf(
          "%s: code %0d, %0d expected", what, cmd_error_value, code));
    refresh_owed = 1'b0;
    reads_queued = 1'b0;
    wait_cycles(1);
  endtask

  // LOAD_TIMING at the shortest spacing from the transfer before
  task automatic load(input bit owed, input bit queued, input int code, input string what);
    flagged(CmdLoadTiming, owed, queued, code, what);
  endtask

  // A set that changes a spacing waits for a paid refresh account and an empty read queue, and
  // any other set does not. Each LOAD_TIMING follows the staging write or load that decides it by
  // the shortest APB spacing, so the registered compare must be current in its access phase.
  task automatic case_changed_set_held();
    eph_timing_t reset_set;
    eph_timing_t changed;
    reset_set = EphTimingDdr5_4800;
    changed = reset_set;
    changed.trp = 8'd21;
    changed.trcd = 8'd26;
    changed.tras = 8'd43;
    changed.trc = 8'd65;
    changed.tcl = 8'd55;
    changed.tcwl = 8'd54;
    changed.twr = 8'd46;
    settle();
    calm_status(1'b1);
    from_settings = 1'b1;
    wait_cycles(1);

    stage(12'h068, 32'd4096, "buffer size staged");
    check(settings_load_error == 4'd0, "staged set fails its checks");
    load(1'b1, 1'b1, 0, "buffer change while owed and reads queued");

    stage(12'h040, {changed.trp, changed.trcd, changed.tcwl, changed.tcl}, "changed tCL word");
    load(1'b1, 1'b0, 1, "changed set while owed");
    load(1'b0, 1'b1, 1, "changed set while reads queued");
    check(timing == reset_set, "refused set applied");

    stage(12'h040, {reset_set.trp, reset_set.trcd, reset_set.tcwl, reset_set.tcl},
          "tCL word restored");
    load(1'b1, 1'b1, 0, "restored set while owed and reads queued");

    stage(12'h040, {changed.trp, changed.trcd, changed.tcwl, changed.tcl}, "changed tCL word");
    stage(12'h044, {changed.trrd_l, changed.trrd_s, changed.trc, changed.tras}, "changed tRAS word");
    stage(12'h04c, {changed.trtp, changed.twtr_l, changed.twtr_s, changed.twr}, "changed tWR word");
    load(1'b0, 1'b0, 0, "changed set with no debt and no read");
    check(timing == changed, "changed set not applied");
    load(1'b1, 1'b1, 0, "same set again while owed and reads queued");

    changed.trefi = reset_set.trefi + 16'd320;
    stage(12'h054, {8'd0, changed.trefsbrd, changed.trefi}, "tREFI changed");
    load(1'b1, 1'b0, 1, "tREFI change while owed");
    check(timing.trefi == reset_set.trefi, "refused tREFI change applied");
    load(1'b0, 1'b1, 0, "tREFI change while reads queued");
    check(timing == changed, "tREFI change not applied");

    changed.fgr_mode = 1'b0;
    stage(12'h05c, 32'h0000_0040, "refresh mode changed");
    load(1'b1, 1'b0, 1, "refresh mode change while owed");
    load(1'b0, 1'b1, 0, "refresh mode change while reads queued");
    check(timing == changed, "refresh mode change not applied");

    stage(12'h05c, 32'h0000_0030, "refresh_limit lowered");
    load(1'b1, 1'b0, 1, "refresh_limit change while owed");
    check(policy.refresh_limit == 4'd4, "refused refresh_limit change applied");
    load(1'b0, 1'b1, 0, "refresh_limit change while reads queued");
    check(policy.refresh_limit == 4'd3, "refresh_limit change not applied");
    load(1'b1, 1'b1, 0, "same refresh fields again while owed and reads queued");

    from_settings = 1'b0;
    settle();
  endtask

  // LOAD_TIMING refuses a tREFI at or below the longest of tXS, tRFC, tRFCsb and 391, plus 22.
  // The settings register's check reaches the refusal here as in the block.
  task automatic trefi_limit(input int txs, input int trfc, input int trfcsb, input string what);
    int window;
    window = 391;
    if (txs > window) window = txs;
    if (trfc > window) window = trfc;
    if (trfcsb > window) window = trfcsb;
    window += 22;
    stage(12'h050, {6'd0, 10'(trfcsb), 6'd0, 10'(trfc)}, {what, ": tRFC word"});
    stage(12'h058, {6'd0, 10'(txs), 8'd0, 8'd18}, {what, ": tXS word"});
    stage(12'h054, {8'd0, 8'd72, 16'(window)}, {what, ": tREFI at the hold"});
    load_error = settings_load_error;
    load(1'b0, 1'b0, 2, {what, ": tREFI at the hold"});
    stage(12'h054, {8'd0, 8'd72, 16'(window + 1)}, {what, ": tREFI above the hold"});
    load_error = settings_load_error;
    load(1'b0, 1'b0, 0, {what, ": tREFI above the hold"});
    check(int'(timing.trefi) == window + 1 && int'(timing.txs) == txs &&
              int'(timing.trfc) == trfc && int'(timing.trfcsb) == trfcsb,
          {what, ": set not applied"});
  endtask

  task automatic case_trefi_check();
    settle();
    calm_status(1'b1);
    from_settings = 1'b1;
    wait_cycles(1);
    trefi_limit(732, 384, 312, "reset tXS");
    trefi_limit(100, 200, 150, "391 longest");
    trefi_limit(100, 600, 150, "tRFC longest");
    trefi_limit(100, 200, 1023, "tRFCsb longest");
    trefi_limit(1023, 1023, 1023, "all at their largest");
    trefi_limit(732, 384, 312, "reset set again");
    load_error = '0;
    from_settings = 1'b0;
    settle();
  endtask

  // Once INIT_DONE is set, RUN_INIT waits for a paid account and an empty read queue, after the
  // lock row's other terms and before the later rows
  task automatic case_run_init_held();
    settle();
    calm_status(1'b0);
    flagged(CmdRunInit, 1'b1, 1'b1, 0, "first RUN_INIT with owed and queued flags");
    calm_status(1'b1);
    flagged(CmdRunInit, 1'b1, 1'b0, 1, "later RUN_INIT while owed");
    flagged(CmdRunInit, 1'b0, 1'b1, 1, "later RUN_INIT while a read is queued");
    phy_ready = 1'b0;
    flagged(CmdRunInit, 1'b0, 1'b1, 1, "later RUN_INIT with a read queued and PHY_READY low");
    phy_ready = 1'b1;
    flagged(CmdRunInit, 1'b0, 1'b0, 0, "later RUN_INIT with nothing owed or queued");
    settle();
  endtask

  // every command against random status, with the status weighted toward single faults
  task automatic case_random(input int count);
    logic [31:0] word;
    int pick;
    for (int i = 0; i < count; i++) begin
      capture_state = eph_cap_state_e'($urandom_range(0, 4));
      if ($urandom_range(0, 2) != 0)
        capture_state = ($urandom_range(0, 1) != 0) ? CapIdle : CapDone;
      init_busy = $urandom_range(0, 3) == 0;
      init_waiting = !init_busy && ($urandom_range(0, 5) == 0);
      init_done = $urandom_range(0, 3) != 0;
      timing_loaded = $urandom_range(0, 3) != 0;
      phy_ready = $urandom_range(0, 5) != 0;
      update_busy = $urandom_range(0, 4) == 0;
      writes_busy = $urandom_range(0, 4) == 0;
      fill_busy = $urandom_range(0, 5) == 0;
      arm_ok = $urandom_range(0, 4) != 0;
      arm_too_large = $urandom_range(0, 4) == 0;
      scrub_empty = $urandom_range(0, 4) == 0;
      load_error = ($urandom_range(0, 2) == 0) ? 4'($urandom_range(2, 5)) : 4'd0;
      differ_driven = $urandom_range(0, 1) != 0;
      refresh_driven = $urandom_range(0, 1) != 0;
      refresh_owed = $urandom_range(0, 2) == 0;
      reads_queued = $urandom_range(0, 2) == 0;
      pick = $urandom_range(0, 7);
      if (pick == 6) word = 32'($urandom_range(0, 63));
      else if (pick == 7) word = $urandom;
      else word = 32'(1) << $urandom_range(0, 5);
      command(word, $sformatf("random command 0x%08x", word));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    wait_cycles(2);

    case_arm_in_init();
    case_table_commands();
    case_run_init_waits(1'b1);
    case_run_init_waits(1'b0);
    case_changed_set_held();
    case_trefi_check();
    case_run_init_held();
    case_random(20_000);
    for (int code = 0; code <= 10; code++) begin
      $display("code %0d: %0d", code, refusals[code]);
      check(refusals[code] > 0, $sformatf("code %0d never given", code));
    end

    if (errors == 0) $display("PASS tb_eph_regs_control");
    else $display("FAIL tb_eph_regs_control: %0d errors", errors);
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

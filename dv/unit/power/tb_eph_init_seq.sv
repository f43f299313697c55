`timescale 1ns / 1ps

module tb_eph_init_seq;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgDefault;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #0.8335 clk = ~clk;
  end

  int errors = 0;
  longint cycle;
  always @(posedge clk or negedge rst_n) cycle <= rst_n ? cycle + 1 : 0;

  eph_timing_t timing;
  eph_policy_t policy;
  logic start;
  logic [6:0] length;
  logic table_write_en;
  logic [5:0] table_index;
  logic [1:0] table_word;
  logic [31:0] table_write_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] table_read_data;
  logic init_active;
  logic update_timeout_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic phy_ready;
  logic busy;
  logic waiting;
  logic done;
  eph_dfi_cmd_t [DfiPhases-1:0] cmd;
  logic init_evt_valid;
  eph_bank_evt_t init_evt;
  logic init_flush;
  logic power_active;
  logic refresh_at_limit;
  logic update_busy;
  logic ctrl_due;
  logic update_prepare;
  logic update_force;
  logic update_drained;
  logic sched_hold;
  logic sched_quiet;
  logic drive;
  logic data_quiet;
  /* verilator lint_off UNUSEDSIGNAL */
  logic dfi_init_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dfi_init_complete;
  logic dfi_ctrlupd_req;
  logic dfi_ctrlupd_ack;
  logic dfi_phyupd_req;
  logic dfi_phyupd_ack;

  eph_init_seq #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .policy(policy),
      .start(player_start),
      .length(length),
      .table_write_en(player_table_write),
      .table_index(table_index),
      .table_word(table_word),
      .table_write_data(table_write_data),
      .table_read_data(table_read_data),
      .busy(busy),
      .waiting(waiting),
      .done(done),
      .phy_ready(phy_ready),
      .cmd(cmd),
      .drive(drive),
      .init_active(init_active),
      .init_evt_valid(init_evt_valid),
      .init_evt(init_evt),
      .init_flush(init_flush),
      .power_active(power_active),
      .refresh_at_limit(refresh_at_limit),
      .update_busy(update_busy),
      .ctrl_due(ctrl_due),
      .update_prepare(update_prepare),
      .update_force(update_force),
      .update_drained(update_drained),
      .sched_hold(sched_hold),
      .sched_quiet(sched_quiet),
      .data_quiet(data_quiet),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .update_timeout_event(update_timeout_event)
  );

  // The register control unit in front of the player, as in the block. Its APB writes reach the
  // player beside the testbench's own start and table writes.
  localparam int CmdLoadTiming = 0;
  localparam int CmdRunInit = 1;
  localparam int CmdArm = 2;
  localparam int StateInitDone = 3;
  localparam int StateInitBusy = 4;
  localparam int IrqInitDone = 4;

  logic access;
  logic write_access;
  logic [31:0] pwdata;
  logic addr_table;
  logic addr_staging;
  logic addr_cmd;
  logic addr_irq_status;
  logic pslverr;
  logic cmd_run_init;
  logic load_accept;
  logic staging_write;
  logic control_table_write;
  logic [31:0] state;
  logic [31:0] irq_status_value;
  logic [3:0] cmd_error_value;
  logic player_start;
  logic player_table_write;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cmd_arm;
  logic cmd_disarm;
  logic cmd_force_trigger;
  logic fill_accept;
  logic counter_clear;
  logic [31:0] irq_enable_value;
  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */

  assign player_start = start || cmd_run_init;
  assign player_table_write = table_write_en || control_table_write;

  eph_regs_control #(
      .CFG(CFG)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .write_access(write_access),
      .pwrite(write_access),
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
      .load_error(4'd0),
      .arm_too_large(1'b0),
      .timing_loaded(1'b1),
      .scrub_empty(1'b0),
      .cmd_arm(cmd_arm),
      .cmd_disarm(cmd_disarm),
      .cmd_force_trigger(cmd_force_trigger),
      .cmd_run_init(cmd_run_init),
      .load_accept(load_accept),
      .fill_accept(fill_accept),
      .staging_write(staging_write),
      .table_write_en(control_table_write),
      .counter_clear(counter_clear),
      .arm_ok(1'b1),
      .capture_state(CapIdle),
      .init_busy(busy),
      .init_waiting(waiting),
      .init_done(done),
      .phy_ready(phy_ready),
      .trigger_seen(1'b0),
      .power_state(2'd0),
      .update_busy(update_busy),
      .writes_busy(1'b0),
      .fill_busy(1'b0),
      .cmd_fill(1'b0),
      .loss_event('0),
      .order_error_event('0),
      .trigger_event(1'b0),
      .capture_done_event(1'b0),
      .update_timeout_event(update_timeout_event),
      .ecc_irq_set('0),
      .state(state),
      .irq_status_value(irq_status_value),
      .irq_enable_value(irq_enable_value),
      .cmd_error_value(cmd_error_value),
      .irq(irq)
  );

  // The scheduler is quiet once its hold has lasted quiet_delay cycles (a command placed in the
  // first held cycle keeps it busy longer), and the PHY acks controller updates at once. The
  // ack may be held for ctrl_ack_tail cycles after the request drops, as a PHY still updating would.
  int ctrl_ack_tail = 0;
  int ctrl_ack_left;
  int quiet_delay = 1;
  int held_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_quiet <= 1'b0;
      held_cycles <= 0;
      dfi_ctrlupd_ack <= 1'b0;
      ctrl_ack_left <= 0;
    end else begin
      held_cycles <= sched_hold ? held_cycles + 1 : 0;
      sched_quiet <= sched_hold && (held_cycles + 1 >= quiet_delay);
      if (dfi_ctrlupd_req) begin
        dfi_ctrlupd_ack <= 1'b1;
        ctrl_ack_left <= ctrl_ack_tail;
      end else if (ctrl_ack_left > 0) begin
        ctrl_ack_left <= ctrl_ack_left - 1;
      end else begin
        dfi_ctrlupd_ack <= 1'b0;
      end
    end
  end

  typedef struct {
    eph_cmd_e cmd;
    int bg;
    int bank;
    int addr;
    int wait_clocks;
  } entry_t;

  typedef struct {
    longint clock;
    eph_cmd_e cmd;
    int bg;
    int bank;
    int addr;
  } played_t;

  entry_t table_entries[$];
  played_t played[$];
  eph_bank_evt_t events[$];
  bit ctrl_seen;
  longint flush_cycle;
  longint ack_rise[$];
  longint ack_fall[$];
  longint ctrl_rise[$];
  longint due_rise[$];
  bit due_seen;
  int timeouts;
  bit drive_before;
  bit quiet_seen;
  longint drive_rose;

  // monitors: played commands, bank events one a cycle under the hold, DFI quiet under the ack
  always @(posedge clk) begin
    if (rst_n) begin
      for (int phase = 0; phase < DfiPhases; phase++) begin
        if (cmd[phase].cmd != CmdNop) begin
          played.push_back('{clock: 4 * cycle + longint'(phase), cmd: eph_cmd_e'(cmd[phase].cmd),
                             bg: int'(cmd[phase].bg), bank: int'(cmd[phase].bank),
                             addr: int'(cmd[phase].addr)});
          if (dfi_phyupd_ack) fail("table command while the PHY update is acknowledged");
          if (!drive) fail("table command while the player does not drive the bus");
        end
      end
      // the bus is the scheduler's until it has been seen quiet under this hold
      if (drive && !drive_before && !quiet_seen) fail("player drives the bus before the scheduler was quiet");
      if (drive && !drive_before) drive_rose <= cycle;
      drive_before <= drive;
      quiet_seen <= sched_hold && (quiet_seen || sched_quiet);
      if (init_evt_valid) begin
        events.push_back(init_evt);
        if (!sched_hold) fail("bank event without the scheduler hold");
      end
      if (init_flush) begin
        flush_cycle <= cycle;
        if (!sched_hold) fail("flush without the scheduler hold");
      end
      if (dfi_phyupd_ack && ack_rise.size() == ack_fall.size()) ack_rise.push_back(cycle);
      if (!dfi_phyupd_ack && ack_rise.size() > ack_fall.size()) ack_fall.push_back(cycle);
      if (dfi_ctrlupd_ack && !sched_hold) fail("scheduler released while the controller update is acknowledged");
      if (dfi_ctrlupd_req && !ctrl_seen) ctrl_rise.push_back(cycle);
      ctrl_seen <= dfi_ctrlupd_req;
      if (ctrl_due && !due_seen) due_rise.push_back(cycle);
      due_seen <= ctrl_due;
      if (update_timeout_event) timeouts <= timeouts + 1;
    end
  end

`include "tb_common.svh"

  // register-side inputs change at the falling edge, away from the sampling edge
  task automatic write_word(input logic [5:0] index, input logic [1:0] word,
                            input logic [31:0] data);
    @(negedge clk);
    table_write_en = 1'b1;
    table_index = index;
    table_word = word;
    table_write_data = data;
    @(negedge clk);
    table_write_en = 1'b0;
  endtask

  task automatic load_table();
    foreach (table_entries[i]) begin
      write_word(6'(i), 2'd0, {22'd0, 2'(table_entries[i].bank), 1'b0, 3'(table_entries[i].bg),
                        4'(table_entries[i].cmd)});
      write_word(6'(i), 2'd1, 32'(table_entries[i].addr));
      write_word(6'(i), 2'd2, 32'(table_entries[i].wait_clocks));
    end
    length = 7'(table_entries.size());
    @(posedge clk);
  endtask

  task automatic add(input eph_cmd_e c, input int bg, input int bank, input int addr,
                     input int wait_clocks);
    table_entries.push_back('{cmd: c, bg: bg, bank: bank, addr: addr, wait_clocks: wait_clocks});
  endtask

  task automatic restart();
    rst_n = 1'b0;
    release_bus();
    pwdata = '0;
    timing = EphTimingDdr5_4800;
    policy = '0;
    policy.phyupd_limit = 12'd512;
    start = 1'b0;
    length = '0;
    table_write_en = 1'b0;
    table_index = '0;
    table_word = '0;
    table_write_data = '0;
    power_active = 1'b1;
    refresh_at_limit = 1'b0;
    data_quiet = 1'b1;
    dfi_init_complete = 1'b1;
    dfi_phyupd_req = 1'b0;
    update_drained = 1'b0;
    table_entries.delete();
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // plays the loaded table and checks entries, waits, events and the flush
  task automatic play(input string name, input int stretch_allowed, input bit held = 0,
                      input longint launch_after = 0);
    longint launch;
    longint last_end;
    int expected_events;
    played.delete();
    events.delete();
    flush_cycle = -1;
    @(negedge clk);
    start = 1'b1;
    launch = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!(done && !busy && flush_cycle >= 0 && !sched_hold) && cycle - launch < 20000)
      @(posedge clk);
    check(flush_cycle >= 0, {name, ": no flush"});
    check(played.size() == table_entries.size(),
          $sformatf("%s: %0d of %0d entries played", name, played.size(), table_entries.size()));
    if (played.size() != table_entries.size()) return;

    // the first entry waits out a refresh and a write of the scheduler's
    check(played[0].clock >= 4 * (launch + launch_after) +
          longint'(timing.trfc) + longint'(timing.tcwl) + 8 + longint'(timing.twr),
          $sformatf("%s: first entry %0d clocks after launch", name, played[0].clock - 4 * launch));
    expected_events = 0;
    foreach (table_entries[i]) begin
      entry_t e = table_entries[i];
      check(played[i].cmd == e.cmd && played[i].bg == e.bg && played[i].bank == e.bank &&
            played[i].addr == e.addr, $sformatf("%s: entry %0d played as %s", name, i,
                                               played[i].cmd.name()));
      if (i > 0) begin
        longint gap = played[i].clock - played[i-1].clock;
        longint spacing = (table_entries[i-1].wait_clocks == 0) ? 1 :
            longint'(table_entries[i-1].wait_clocks);
        bit bank_change = table_entries[i-1].cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefab};
        longint stretch = bank_change ? longint'(stretch_allowed) : 0;
        check(gap >= spacing && (held || gap <= spacing + stretch),
              $sformatf("%s: entry %0d %0d clocks after the previous, wait %0d", name, i, gap,
                        spacing));
      end
      if (e.cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefab}) begin
        eph_bank_evt_t want;
        want = '{act: e.cmd == CmdAct, all: e.cmd inside {CmdPreab, CmdRefab},
                 bank: eph_bank_id(3'(e.bg), 2'(e.bank)), row: 16'(e.addr)};
        if (expected_events < events.size()) begin
          eph_bank_evt_t seen = events[expected_events];
          check(seen.act == want.act && seen.all == want.all &&
                (want.all || seen.bank == want.bank) && (!want.act || seen.row == want.row),
                $sformatf("%s: event %0d for entry %0d differs", name, expected_events, i));
        end
        expected_events++;
      end
    end
    check(events.size() == expected_events,
          $sformatf("%s: %0d bank events, %0d expected", name, events.size(), expected_events));
    last_end = played[played.size()-1].clock + ((table_entries[$].wait_clocks == 0) ? 1 :
                                                longint'(table_entries[$].wait_clocks));
    check(4 * flush_cycle >= last_end, $sformatf("%s: flush before the last wait", name));
    $display("%s: %0d entries, %0d events, flush %0d clocks after the last wait", name,
             played.size(), events.size(), 4 * flush_cycle - last_end);
  endtask

  // STATE.INIT_BUSY from the cycle after the RUN_INIT pulse to the end of the table, and the
  // cycles in which busy falls and the INIT_DONE flags rise
  bit watch_busy;
  bit busy_before;
  bit irq_done_before;
  bit state_done_before;
  longint busy_fell;
  longint irq_done_rose;
  longint state_done_rose;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_busy <= 1'b0;
    end else begin
      if (watch_busy && !state[StateInitBusy])
        fail("STATE.INIT_BUSY low after an accepted RUN_INIT");
      if (watch_busy && !waiting && !busy) watch_busy <= 1'b0;
      if (cmd_run_init) watch_busy <= 1'b1;
      if (busy_before && !busy) busy_fell <= cycle;
      if (!irq_done_before && irq_status_value[IrqInitDone]) irq_done_rose <= cycle;
      if (!state_done_before && state[StateInitDone]) state_done_rose <= cycle;
    end
    busy_before <= busy;
    irq_done_before <= irq_status_value[IrqInitDone];
    state_done_before <= state[StateInitDone];
  end

  typedef enum {
    ToCmd,
    ToStaging,
    ToTable,
    ToIrqStatus
  } target_e;

  function automatic void release_bus();
    access = 1'b0;
    write_access = 1'b0;
    addr_cmd = 1'b0;
    addr_staging = 1'b0;
    addr_table = 1'b0;
    addr_irq_status = 1'b0;
  endfunction

  // One APB write through the register control unit, with an idle cycle before the next. The
  // access phase is the cycle between the two falling edges.
  task automatic apb_write(input target_e target, input logic [31:0] data, input bit refused,
                           input string what);
    @(negedge clk);
    access = 1'b1;
    write_access = 1'b1;
    addr_cmd = target == ToCmd;
    addr_staging = target == ToStaging;
    addr_table = target == ToTable;
    addr_irq_status = target == ToIrqStatus;
    pwdata = data;
    table_write_data = data;
    #0.3;
    check(pslverr == refused, $sformatf("%s: PSLVERR %0b", what, pslverr));
    check(!(load_accept || staging_write || control_table_write) || !refused, {
          what, ": refused write taken"});
    @(negedge clk);
    release_bus();
    if (target == ToCmd)
      check(int'(cmd_error_value) == (refused ? 1 : 0), $sformatf(
            "%s: CMD_ERROR %0d", what, cmd_error_value));
  endtask

  // Every write that init running locks, while a RUN_INIT waits in power-down. The table write
  // would turn entry 0 into an MRR at another address.
  task automatic locked_in_wait(input string run);
    apb_write(ToCmd, 32'(1 << CmdArm), 1'b1, {run, ": ARM in the wait"});
    check(waiting && !busy, {run, ": RUN_INIT not waiting in power-down"});
    apb_write(ToCmd, 32'(1 << CmdLoadTiming), 1'b1, {run, ": LOAD_TIMING in the wait"});
    apb_write(ToStaging, 32'd7, 1'b1, {run, ": staging write in the wait"});
    table_index = '0;
    table_word  = 2'd0;
    apb_write(ToTable, 32'(CmdMrr), 1'b1, {run, ": table word 0 in the wait"});
    table_word = 2'd1;
    apb_write(ToTable, 32'h1F0, 1'b1, {run, ": table word 1 in the wait"});
    apb_write(ToCmd, 32'(1 << CmdRunInit), 1'b1, {run, ": second RUN_INIT in the wait"});
    check(waiting && !busy && played.size() == 0, {run, ": wait ended in power-down"});
    check(!irq_status_value[IrqInitDone], {run, ": IRQ_STATUS.INIT_DONE set in the wait"});
  endtask

  // the played entries against the table written before RUN_INIT
  task automatic check_played(input string run);
    check(played.size() == table_entries.size(), $sformatf(
          "%s: %0d of %0d entries played", run, played.size(), table_entries.size()));
    foreach (table_entries[i]) begin
      if (i < played.size())
        check(played[i].cmd == table_entries[i].cmd && played[i].addr == table_entries[i].addr,
              $sformatf(
              "%s: entry %0d played as %s at 0x%0x", run, i, played[i].cmd.name(), played[i].addr));
    end
  endtask

  // RUN_INIT through the register unit in power-down, first after reset and once more after it
  task automatic case_run_init_in_power_down();
    longint woken;
    restart();
    add(CmdMpc, 0, 0, 5, 20);
    add(CmdMrw, 0, 0, 'h0824, 30);
    add(CmdAct, 1, 1, 9, 40);
    add(CmdPreab, 0, 0, 0, 12);
    load_table();
    power_active = 1'b0;
    for (int run = 0; run < 2; run++) begin
      string name = (run == 0) ? "first RUN_INIT in power-down" : "later RUN_INIT in power-down";
      played.delete();
      flush_cycle = -1;
      apb_write(ToCmd, 32'(1 << CmdRunInit), 1'b0, name);
      locked_in_wait(name);
      check(state[StateInitDone] == (run != 0), {name, ": STATE.INIT_DONE changed in the wait"});
      wait_cycles(30);
      check(played.size() == 0 && !busy, {name, ": table started in power-down"});
      @(negedge clk);
      power_active = 1'b1;
      woken = cycle;
      while (!(done && !busy && flush_cycle >= 0 && !sched_hold) && cycle - woken < 5000)
      @(posedge clk);
      wait_cycles(2);
      check_played(name);
      check(
          irq_status_value[IrqInitDone] && irq_done_rose == busy_fell + 1, $sformatf(
          "%s: IRQ_STATUS.INIT_DONE in cycle %0d, busy fell in %0d", name, irq_done_rose, busy_fell
          ));
      if (run == 0)
        check(state_done_rose == busy_fell + 1, $sformatf(
              "%s: STATE.INIT_DONE in cycle %0d, busy fell in %0d", name, state_done_rose, busy_fell
              ));
      check(!state[StateInitBusy], {name, ": STATE.INIT_BUSY high after the table"});
      $display("%s: %0d entries played, busy fell in cycle %0d, INIT_DONE interrupt in %0d",
               name, played.size(), busy_fell, irq_done_rose);
      apb_write(ToIrqStatus, 32'(1 << IrqInitDone), 1'b0, {name, ": IRQ_STATUS.INIT_DONE cleared"});
      @(negedge clk);
      power_active = 1'b0;
    end
    power_active = 1'b1;
  endtask

  // a table of every bank command and a few others
  task automatic case_events();
    restart();
    add(CmdPreab, 0, 0, 0, 39);
    add(CmdRefab, 0, 0, 0, 384);
    add(CmdMrw, 0, 0, 'h0824, 34);
    add(CmdAct, 2, 1, 77, 8);
    add(CmdAct, 5, 3, 1234, 0);
    add(CmdMpc, 0, 0, 5, 3);
    add(CmdPre, 5, 3, 0, 1);
    add(CmdRefsb, 0, 2, 0, 4);
    load_table();
    play("bank commands", 0);
    check(done, "INIT_DONE not set");
  endtask

  // bank changes two clocks apart fill the event FIFO, which may only stretch their waits
  task automatic case_dense();
    restart();
    for (int b = 0; b < NumBanks; b++) add(CmdAct, b % BankGroups, b / BankGroups, 100 + b, 8);
    for (int b = 0; b < NumBanks; b++) add(CmdPre, b % BankGroups, b / BankGroups, 0, 2);
    load_table();
    play("dense bank changes", 16);
  endtask

  // RUN_INIT without an active bus waits for it
  task automatic case_wait_active();
    restart();
    add(CmdMpc, 0, 0, 5, 20);
    add(CmdAct, 1, 1, 9, 40);
    load_table();
    power_active = 1'b0;
    fork
      play("launch after wake", 0, 0, 60);
      begin
        wait_cycles(60);
        check(played.size() == 0 && !busy && init_active && !sched_hold,
              "table launched before the bus was active");
        power_active = 1'b1;
      end
    join
  endtask

  // requests a PHY update a few cycles after an entry has played and holds it acknowledged
  task automatic phy_update_after(input int entry, input int delay, input int hold_cycles,
                                  output longint request);
    while (played.size() <= entry) @(posedge clk);
    wait_cycles(delay);
    @(negedge clk);
    dfi_phyupd_req = 1'b1;
    request = cycle;
    #0.1;
    check(update_busy, "update_busy low with the PHY request");
    while (!dfi_phyupd_ack && cycle - request < 200) @(posedge clk);
    check(dfi_phyupd_ack, "no PHY update ack during the table");
    wait_cycles(hold_cycles);
    @(negedge clk);
    dfi_phyupd_req = 1'b0;
  endtask

  // A PHY update during the table is acknowledged once the current entry's command and data are
  // done. The wait counts on meanwhile, and the next entry plays after the wait and the update.
  task automatic case_phy_update();
    longint short_request;
    longint long_request;
    longint data_end;
    restart();
    policy.phyupd_limit = 12'd24;
    for (int i = 0; i < 10; i++) add((i == 5) ? CmdMrr : CmdMrw, 0, 0, i, 200);
    load_table();
    ack_rise.delete();
    ack_fall.delete();
    timeouts = 0;
    fork
      play("PHY updates mid-table", 0, 1);
      begin
        phy_update_after(2, 10, 20, short_request);
        phy_update_after(5, 1, 80, long_request);
      end
    join
    if (ack_rise.size() != 2 || ack_fall.size() != 2 || played.size() != 10) begin
      fail($sformatf("%0d PHY update acks, %0d entries", ack_rise.size(), played.size()));
      return;
    end
    check(timeouts == 0, $sformatf("%0d update timeouts during the table", timeouts));

    // short update: ack within the wait, and the next entry on time
    check(ack_rise[0] - short_request <= 6,
          $sformatf("ack %0d cycles after the request", ack_rise[0] - short_request));
    check(4 * ack_rise[0] < played[2].clock + 200, "ack waited for the current entry's wait");
    check(played[3].clock - played[2].clock <= 204, $sformatf(
          "wait stretched to %0d clocks by a shorter update", played[3].clock - played[2].clock));

    // long update after an MRR: ack after its data, next entry once the update has ended
    data_end = played[5].clock + longint'(timing.tcl) + 8;
    check(4 * ack_rise[1] >= data_end, "ack before the MRR's data passed");
    check(4 * ack_rise[1] <= data_end + 16 && 4 * ack_rise[1] < played[5].clock + 200,
          $sformatf("ack %0d clocks after the MRR's data", 4 * ack_rise[1] - data_end));
    check(played[6].clock > 4 * ack_fall[1] && played[6].clock <= 4 * ack_fall[1] + 16,
          $sformatf("entry after the long update at %0d clocks from its end",
                    played[6].clock - 4 * ack_fall[1]));
    $display("PHY updates: acks %0d and %0d cycles after the requests, next entries %0d and %0d",
             ack_rise[0] - short_request, ack_rise[1] - long_request,
             played[3].clock - played[2].clock, played[6].clock - played[5].clock);
  endtask

  int force_at;

  // Raises a PHY request outside a table and returns the first cycle after it with the hold. The
  // scheduler reports the drain after drain_after cycles, or never if it is negative.
  task automatic prepared_update(input int drain_after, output int hold_at, output int ack_at);
    bit prepared;
    hold_at = -1;
    ack_at = -1;
    force_at = -1;
    @(negedge clk);
    dfi_phyupd_req = 1'b1;
    #0.1;
    prepared = update_prepare;
    check(!sched_hold, "hold in the request's first cycle");
    for (int k = 1; k <= 600 && ack_at < 0; k++) begin
      if (k - 1 == drain_after) update_drained = 1'b1;
      wait_cycles(1);
      if (update_prepare && sched_hold) fail("update prepared and held at once");
      if (sched_hold && hold_at < 0) hold_at = k;
      if (update_force && force_at < 0) force_at = k;
      if (update_force && !update_prepare) fail("update forced without its preparation");
      if (hold_at < 0 && prepared && !update_prepare) fail("preparation ended without the hold");
      if (dfi_phyupd_ack) ack_at = k;
    end
    check(ack_at > 0, "no PHY update ack");
    check(prepared == (power_active && !init_active && int'(policy.phyupd_limit) >=
                       eph_sched_pkg::UpdatePhaseCycles + eph_sched_pkg::QuiesceCycles),
          $sformatf("update prepared %0b with the bus active %0b", prepared, power_active));
    @(negedge clk);
    dfi_phyupd_req = 1'b0;
    update_drained = 1'b0;
    wait_cycles(4);
    check(!sched_hold && !update_prepare && !dfi_phyupd_ack, "update did not end");
  endtask

  // Outside a table the update is prepared until the scheduler has drained, at most the limit
  // less the quiesce, with the update's phase forced UpdatePhaseCycles before that. A limit
  // below the phase and the quiesce, or a power state, quiesces at once.
  task automatic case_phy_prepare();
    int hold_at;
    int ack_at;
    restart();
    timeouts = 0;
    prepared_update(20, hold_at, ack_at);
    check(hold_at == 21, $sformatf("hold %0d cycles after the request, drained at 20", hold_at));
    $display("prepared update, drained: hold at %0d, ack at %0d", hold_at, ack_at);
    policy.phyupd_limit = 12'd400;
    prepared_update(-1, hold_at, ack_at);
    check(hold_at == 400 - eph_sched_pkg::QuiesceCycles + 1,
          $sformatf("hold %0d cycles after the request, limit 400", hold_at));
    check(force_at == hold_at - 1 - eph_sched_pkg::UpdatePhaseCycles,
          $sformatf("update phase forced %0d cycles after the request, hold at %0d", force_at,
                    hold_at));
    check(ack_at <= 400, $sformatf("ack %0d cycles after the request, limit 400", ack_at));
    $display("prepared update, not drained: forced at %0d, hold at %0d, ack at %0d", force_at,
             hold_at, ack_at);
    policy.phyupd_limit = 12'd201;
    prepared_update(-1, hold_at, ack_at);
    check(hold_at == 1 && force_at < 0,
          $sformatf("hold %0d cycles after the request, limit 201", hold_at));
    power_active = 1'b0;
    prepared_update(-1, hold_at, ack_at);
    check(hold_at == 1, $sformatf("hold %0d cycles after the request in a power state", hold_at));
    power_active = 1'b1;
    check(timeouts == 0, $sformatf("%0d update timeouts", timeouts));
  endtask

  // a one-entry table played from reset, so that INIT_DONE is set
  task automatic short_table(input string name);
    restart();
    add(CmdMpc, 0, 0, 5, 4);
    load_table();
    play(name, 0);
  endtask

  // a controller update due without an active bus waits for it
  task automatic case_ctrl_update();
    short_table("table before the controller update");
    power_active = 1'b0;
    policy.ctrlupd_interval = 16'd100;
    wait_cycles(200);
    check(ctrl_due && !dfi_ctrlupd_req && !update_busy,
          "controller update requested without an active bus");
    ctrl_ack_tail = 4;
    power_active = 1'b1;
    for (int waited = 0; waited < 20 && !dfi_ctrlupd_req; waited++) @(posedge clk);
    check(dfi_ctrlupd_req && update_busy, "controller update not requested once active");
    policy.ctrlupd_interval = '0;
    wait_cycles(20);
    check(!update_busy, "controller update did not end");
    ctrl_ack_tail = 0;
  endtask

  // a controller update that falls due while a table plays is requested after the table
  task automatic case_ctrl_during_table();
    longint table_end;
    short_table("table before the interval");
    policy.ctrlupd_interval = 16'd300;
    wait_cycles(150);
    table_entries.delete();
    for (int i = 0; i < 4; i++) add(CmdMrw, 0, 0, i, 400);
    load_table();
    ctrl_rise.delete();
    play("table across the interval", 0);
    table_end = cycle;
    for (int waited = 0; waited < 20 && ctrl_rise.size() == 0; waited++) @(posedge clk);
    policy.ctrlupd_interval = '0;
    foreach (ctrl_rise[i])
      check(4 * ctrl_rise[i] >= played[played.size()-1].clock + 400,
            "controller update requested while the table played");
    wait_cycles(20);
    check(ctrl_rise.size() == 1, $sformatf("%0d controller updates after the table",
                                           ctrl_rise.size()));
    $display("controller update during a table: requested %0d cycles after the table's end",
             (ctrl_rise.size() > 0) ? ctrl_rise[0] - table_end : -1);
  endtask

  // A controller update is quiesced like a PHY request, so its request is on time when it rises
  // within phyupd_limit cycles of the cycle the update fell due, and a late one raises the timeout.
  // The bus quiets at delays on both sides of the limit.
  task automatic case_ctrl_timeout();
    int limit = 16;
    int late_requests = 0;
    int timely_requests = 0;
    for (int delay = limit - 4; delay <= limit + 2; delay++) begin
      longint due;
      bit late;
      int counted;
      short_table("table before the timed update");
      policy.phyupd_limit = 12'(limit);
      data_quiet = 1'b0;
      ctrl_rise.delete();
      due_rise.delete();
      counted = timeouts;
      policy.ctrlupd_interval = 16'd50;
      for (int waited = 0; waited < 200 && due_rise.size() == 0; waited++) @(posedge clk);
      check(due_rise.size() == 1, "controller update never fell due");
      if (due_rise.size() == 0) return;
      due = due_rise[0];
      wait_cycles(int'(due + delay - cycle));
      data_quiet = 1'b1;
      for (int waited = 0; waited < 50 && ctrl_rise.size() == 0; waited++) @(posedge clk);
      policy.ctrlupd_interval = '0;
      wait_cycles(20);
      check(ctrl_rise.size() == 1, $sformatf("no controller update request with the bus quiet after %0d cycles",
                                             delay));
      if (ctrl_rise.size() == 0) continue;
      late = ctrl_rise[0] > due + limit;
      if (late) late_requests++;
      else timely_requests++;
      check((timeouts != counted) == late,
            $sformatf("request %0d cycles after the update fell due, limit %0d: %0d timeouts",
                      ctrl_rise[0] - due, limit, timeouts - counted));
    end
    check(late_requests > 0 && timely_requests > 0,
          $sformatf("%0d late and %0d timely requests, both sides of the limit not reached", late_requests,
                    timely_requests));
  endtask

  // At an interval of one cycle, controller updates follow each other with a cycle between. With
  // the refresh debt at the limit the update under way ends and no further one starts, and the
  // due one goes once the debt falls below the limit.
  task automatic case_ctrl_at_refresh_limit();
    longint paid;
    short_table("table before the short interval");
    policy.ctrlupd_interval = 16'd1;
    ctrl_rise.delete();
    wait_cycles(100);
    check(ctrl_rise.size() >= 10,
          $sformatf("%0d controller updates in 100 cycles at interval 1", ctrl_rise.size()));
    refresh_at_limit = 1'b1;
    for (int waited = 0; waited < 20 && update_busy; waited++) wait_cycles(1);
    check(!update_busy, "controller update under way did not end");
    ctrl_rise.delete();
    wait_cycles(300);
    check(ctrl_rise.size() == 0 && !update_busy,
          $sformatf("%0d controller updates with the refresh debt at the limit", ctrl_rise.size()));
    check(ctrl_due, "controller update no longer due with the refresh debt at the limit");
    refresh_at_limit = 1'b0;
    paid = cycle;
    for (int waited = 0; waited < 10 && ctrl_rise.size() == 0; waited++) wait_cycles(1);
    check(ctrl_rise.size() > 0 && ctrl_rise[0] - paid <= 4,
          "due controller update not requested once the refresh debt fell below the limit");
    policy.ctrlupd_interval = '0;
    wait_cycles(20);
    check(!update_busy, "controller update did not end");
    $display("controller updates at interval 1: none for 300 cycles with the refresh debt at the limit");
  endtask

  // A command placed in the launch cycle keeps the scheduler from quiet for some cycles. The
  // player takes the bus only after quiet, and its first entry still waits the full quiesce.
  int quiet_waits[3] = '{1, 3, 9};

  task automatic case_quiet_late();
    restart();
    add(CmdMrw, 0, 0, 'h1234, 8);
    add(CmdMpc, 0, 0, 'h10, 4);
    load_table();
    foreach (quiet_waits[i]) begin
      quiet_delay = quiet_waits[i];
      drive_rose = -1;
      play($sformatf("quiet %0d cycles after the hold", quiet_delay), 0, 0, longint'(quiet_delay) - 1);
      check(drive_rose >= 0, "player never drove the bus");
    end
    quiet_delay = 1;
  endtask

  initial begin
    case_quiet_late();
    case_events();
    case_dense();
    case_wait_active();
    case_run_init_in_power_down();
    case_phy_update();
    case_phy_prepare();
    case_ctrl_update();
    case_ctrl_during_table();
    case_ctrl_timeout();
    case_ctrl_at_refresh_limit();
    if (errors == 0) $display("PASS tb_eph_init_seq");
    else $display("FAIL tb_eph_init_seq: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

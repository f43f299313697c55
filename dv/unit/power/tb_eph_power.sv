`timescale 1ns / 1ps

module tb_eph_power;
  import eph_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.8335 clk = ~clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  eph_timing_t timing;
  eph_policy_t policy;

  // idle terms
  eph_cap_state_e capture_state;
  logic init_done;
  logic init_active;
  logic queues_empty;
  logic axi_idle;
  logic data_quiet;
  logic update_busy;
  logic ctrl_due;
  logic scrub_busy;

  // refresh unit
  logic refresh_enable;
  logic capturing;
  logic [BanksPerGroup-1:0] capture_index_busy;
  logic [BankIndexBits-1:0] capture_next_index;
  logic own_room_idle;
  logic own_room_phase;
  logic own_safe;
  logic own_busy;
  logic read_phase_start;
  logic read_phase;
  logic read_waiting;
  logic read_near_late;
  logic [BanksPerGroup-1:0] batch_index;
  logic [BanksPerGroup-1:0] due_index;
  logic [BanksPerGroup-1:0] read_index;
  logic [BanksPerGroup-1:0] ref_soft_index;
  logic update_prepare;
  logic refresh_owed;
  logic refresh_settled;
  logic refresh_at_limit;
  logic bus_idle;
  logic refresh_pay_only;
  logic self_refresh;
  logic ref_valid;
  eph_ref_req_t ref_req;
  logic ref_done_valid;
  eph_ref_req_t ref_done;
  logic refresh_owed_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BanksPerGroup-1:0] ref_pending_index;
  logic [BanksPerGroup-1:0] ref_urgent_index;
  logic [7:0] max_postpone;
  /* verilator lint_on UNUSEDSIGNAL */

  // scheduler side
  logic pwr_valid;
  eph_cmd_e pwr_cmd;
  logic pwr_hold;
  logic pwr_done;
  eph_dfi_cmd_t [DfiPhases-1:0] sched_cmd;
  logic active;
  logic scrub_allowed;
  logic [1:0] power_state;
  logic pd_entry_event;
  logic sr_entry_event;

  eph_refresh u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .policy(policy),
      .enable(refresh_enable),
      .capturing(capturing),
      .capture_index_busy(capture_index_busy),
      .capture_next_index(capture_next_index),
      .queues_empty(queues_empty),
      .read_phase_start(read_phase_start),
      .read_phase(read_phase),
      .read_waiting(read_waiting),
      .read_near_late(read_near_late),
      .batch_index(batch_index),
      .due_index(due_index),
      .read_index(read_index),
      .own_room_phase(own_room_phase),
      .own_room_idle(own_room_idle),
      .own_safe(own_safe),
      .own_busy(own_busy),
      .update_prepare(update_prepare),
      .bus_idle(bus_idle),
      .power_hold(pwr_hold),
      .pay_only(refresh_pay_only),
      .self_refresh(self_refresh),
      .owed(refresh_owed),
      .owed_q(refresh_owed_q),
      .settled(refresh_settled),
      .at_limit(refresh_at_limit),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_done_valid(ref_done_valid),
      .ref_done(ref_done),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .ref_soft_index(ref_soft_index),
      .sched_cmd(sched_cmd),
      .max_postpone(max_postpone)
  );

  eph_power u_power (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .policy(policy),
      .capture_state(capture_state),
      .init_done(init_done),
      .init_active(init_active),
      .queues_empty(queues_empty),
      .axi_idle(axi_idle),
      .data_quiet(data_quiet),
      .update_busy(update_busy),
      .ctrl_due(ctrl_due),
      .scrub_busy(scrub_busy),
      .refresh_owed(refresh_owed),
      .refresh_settled(refresh_settled),
      .refresh_at_limit(refresh_at_limit),
      .refresh_pay_only(refresh_pay_only),
      .self_refresh(self_refresh),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .pwr_hold(pwr_hold),
      .pwr_done(pwr_done),
      .sched_cmd(sched_cmd),
      .idle(bus_idle),
      .active(active),
      .scrub_allowed(scrub_allowed),
      .power_state(power_state),
      .pd_entry_event(pd_entry_event),
      .sr_entry_event(sr_entry_event)
  );

  // Scheduler stand-in: a power request goes out after a random delay, ahead of refresh, and
  // refresh only while the hold is low. Like the scheduler, it places in one cycle and shows
  // the command and its echo in the next.
  int power_delay;
  int gap;
  bit ref_stall = 0;
  bit power_stall = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd <= '0;
      pwr_done <= 1'b0;
      ref_done_valid <= 1'b0;
      ref_done <= '0;
      power_delay <= 0;
      gap <= 0;
    end else begin
      sched_cmd <= '0;
      pwr_done <= 1'b0;
      ref_done_valid <= 1'b0;
      if (gap > 0) gap <= gap - 1;
      if (!pwr_valid) power_delay <= 1 + $urandom_range(5);
      else if (power_delay > 0) power_delay <= power_delay - 1;
      if (gap == 0 && pwr_valid && power_delay == 0 && !power_stall) begin
        sched_cmd[$urandom_range(3)].cmd <= pwr_cmd;
        pwr_done <= 1'b1;
        gap <= 2;
      end else if (gap == 0 && ref_valid && !pwr_hold && !ref_stall) begin
        sched_cmd[0].cmd <= ref_req.all ? CmdRefab : CmdRefsb;
        sched_cmd[0].bank <= ref_req.index;
        ref_done_valid <= 1'b1;
        ref_done <= ref_req;
        gap <= 8;
      end
    end
  end

  // log of the commands the stand-in put out
  typedef struct {
    longint cycle;
    eph_cmd_e cmd;
    int index;
  } issued_t;

  issued_t issued[$];

  always @(posedge clk) begin
    for (int phase = 0; phase < DfiPhases; phase++) begin
      if (sched_cmd[phase].cmd != CmdNop) begin
        issued.push_back('{cycle: cycle, cmd: eph_cmd_e'(sched_cmd[phase].cmd),
                           index: int'(sched_cmd[phase].bank)});
      end
    end
  end

  // tREFI ticks of the refresh unit
  longint ticks[$];
  always @(posedge clk) if (rst_n && u_refresh.tick) ticks.push_back(cycle);

  // entries placed in the cycle after their withdrawal
  int late_done = 0;
  always @(posedge clk) if (rst_n && pwr_done && !pwr_valid) late_done <= late_done + 1;

  // the refresh account never passes the limit, and power events pulse with the commands
  always @(posedge clk) begin
    if (rst_n && refresh_enable && u_refresh.debt > $signed({4'd0, policy.refresh_limit}))
      fail($sformatf("refresh debt %0d above the limit", u_refresh.debt));
    if (pd_entry_event != (sched_cmd[0].cmd == CmdPde || sched_cmd[1].cmd == CmdPde ||
                           sched_cmd[2].cmd == CmdPde || sched_cmd[3].cmd == CmdPde))
      fail("pd_entry_event does not follow PDE");
    if (sr_entry_event != (sched_cmd[0].cmd == CmdSre || sched_cmd[1].cmd == CmdSre ||
                           sched_cmd[2].cmd == CmdSre || sched_cmd[3].cmd == CmdSre))
      fail("sr_entry_event does not follow SRE");
  end

`include "tb_common.svh"

  // waits for a command from the stand-in, returning its cycle
  task automatic wait_for(input eph_cmd_e cmd, input int limit, output longint at);
    int start;
    start = issued.size();
    at = -1;
    for (int waited = 0; waited < limit && at < 0; waited++) begin
      @(posedge clk);
      #0.1;
      for (int i = start; i < issued.size(); i++) begin
        if (issued[i].cmd == cmd) begin
          at = issued[i].cycle;
          break;
        end
      end
    end
    if (at < 0) fail($sformatf("no %s within %0d cycles", cmd.name(), limit));
  endtask

  function automatic int count_since(input longint from, input eph_cmd_e cmd);
    int n = 0;
    foreach (issued[i]) if (issued[i].cycle >= from && issued[i].cmd == cmd) n++;
    return n;
  endfunction

  function automatic bit issued_between(input longint from, input longint to, input eph_cmd_e cmd);
    foreach (issued[i])
      if (issued[i].cycle > from && issued[i].cycle < to && issued[i].cmd == cmd) return 1;
    return 0;
  endfunction

  task automatic make_idle();
    capture_state = CapIdle;
    init_active = 1'b0;
    queues_empty = 1'b1;
    axi_idle = 1'b1;
    data_quiet = 1'b1;
    update_busy = 1'b0;
    ctrl_due = 1'b0;
    scrub_busy = 1'b0;
    capturing = 1'b0;
    capture_index_busy = '0;
  endtask

  task automatic restart(input logic [15:0] idle_pd, input logic [15:0] idle_sr);
    rst_n = 1'b0;
    timing = EphTimingDdr5_4800;
    timing.trefi = 16'd400;
    policy = '0;
    policy.refresh_limit = 4'd2;
    policy.refsb_enable = 1'b1;
    policy.idle_pd = idle_pd;
    policy.idle_sr = idle_sr;
    make_idle();
    init_done = 1'b1;
    refresh_enable = 1'b1;
    capture_next_index = '0;
    own_room_idle = 1'b0;
    own_room_phase = 1'b0;
    own_safe = 1'b0;
    read_phase_start = 1'b0;
    read_phase = 1'b0;
    read_waiting = 1'b0;
    read_near_late = 1'b0;
    batch_index = '0;
    due_index = '0;
    read_index = '0;
    update_prepare = 1'b0;
    ref_stall = 0;
    power_stall = 0;
    wait_cycles(4);
    issued.delete();
    rst_n = 1'b1;
  endtask

  // power-down after idle_pd, woken by the refresh limit and entered again after the pull-in
  task automatic case_power_down_refresh();
    longint pde;
    longint pdx;
    longint again;
    restart(50, 0);
    wait_for(CmdPde, 200, pde);
    check(u_refresh.debt == -2,
          $sformatf("PDE with refresh debt %0d, expected -2", u_refresh.debt));
    check(pde >= 50, $sformatf("PDE at cycle %0d, before idle_pd", pde));
    wait_cycles(2);
    check(power_state == 2'd1, $sformatf("power state %0d in power-down", power_state));
    wait_for(CmdPdx, 600, pdx);
    check(!issued_between(pde, pdx, CmdRefab), "refresh between PDE and PDX");
    wait_for(CmdPde, 400, again);
    check(count_since(pdx, CmdRefab) == 4,
          $sformatf("%0d REFab between the refresh wake and power-down, expected 4",
                    count_since(pdx, CmdRefab)));
    check(issued[issued.size()-2].cmd == CmdRefab && again - issued[issued.size()-2].cycle < 12,
          "power-down not entered again at once after the pull-in");
    $display("power down: PDE %0d, PDX %0d on the limit, PDE again %0d", pde, pdx, again);
  endtask

  // an accepted AXI request wakes power-down, and the exit goes out first
  task automatic case_power_down_wake();
    longint pde;
    longint pdx;
    longint wake;
    restart(50, 0);
    wait_for(CmdPde, 200, pde);
    wait_cycles(20);
    axi_idle = 1'b0;
    wake = cycle;
    wait_for(CmdPdx, 20, pdx);
    check(pdx - wake <= 10, $sformatf("PDX %0d cycles after the wake", pdx - wake));
    wait_cycles(2);
    check(power_state == 2'd0 && !pwr_hold, "bus not active after PDX");
    check(!active, "active before tXP");
    wait_cycles(8);
    check(active, "not active after tXP");
    wait_cycles(100);
    check(count_since(pdx + 1, CmdPde) == 0, "power-down entered while the AXI port is busy");
    axi_idle = 1'b1;
    wait_for(CmdPde, 200, pde);
    $display("power down wake: PDX %0d cycles after the request, PDE again at %0d", pdx - wake,
             pde);
  endtask

  // self-refresh from power-down at idle_sr, with the account frozen and restarted at SRX
  task automatic case_self_refresh();
    longint pde;
    longint pdx;
    longint sre;
    longint srx;
    longint wake;
    restart(50, 300);
    wait_for(CmdPde, 200, pde);
    wait_for(CmdPdx, 300, pdx);
    wait_for(CmdSre, 200, sre);
    check(pdx >= 300, $sformatf("PDX for self-refresh at cycle %0d, before idle_sr", pdx));
    check(!issued_between(pdx, sre, CmdPde), "PDE between PDX and SRE");
    wait_cycles(2);
    check(power_state == 2'd2, $sformatf("power state %0d in self-refresh", power_state));
    for (int i = 0; i < 1500; i++) begin
      @(posedge clk);
      if (ref_valid || u_refresh.debt != 0) begin
        fail("refresh account moved in self-refresh");
        break;
      end
    end
    init_active = 1'b1;
    wake = cycle;
    wait_for(CmdSrx, 20, srx);
    check(srx - wake <= 10, $sformatf("SRX %0d cycles after the wake", srx - wake));
    wait_cycles(1);
    check(u_refresh.debt == 0 && u_refresh.round_done == '0 && u_refresh.interval_clocks <= 17'd8,
          "refresh account not restarted at SRX");
    wait_cycles((int'(timing.txs) + 3) / 4 - 2);
    check(!active, "active before tXS");
    wait_cycles(4);
    check(active, "not active after tXS");
    init_active = 1'b0;
    $display("self-refresh: PDE %0d, PDX %0d, SRE %0d, SRX %0d", pde, pdx, sre, srx);
  endtask

  // A round that falls due while SRE waits is still in the debt in the first self-refresh cycle,
  // and the flag the register unit takes is low there.
  task automatic case_owed_at_sre();
    bit owed_seen = 0;
    restart(0, 100);
    power_stall = 1;
    while (!u_power.sre_requested) wait_cycles(1);
    while (u_refresh.debt <= 0) wait_cycles(1);
    power_stall = 0;
    for (int i = 0; i < 40; i++) begin
      wait_cycles(1);
      if (self_refresh) begin
        check(!refresh_owed_q, "owed flag high in self-refresh");
        owed_seen |= refresh_owed;
      end else begin
        check(refresh_owed_q == refresh_owed, "owed flag differs from the debt outside self-refresh");
      end
    end
    check(self_refresh && owed_seen, "no round owed in the first self-refresh cycle");
  endtask

  // LOAD_TIMING keeps the interval count. A tREFI lowered to at most the count gives one tick and
  // a whole interval after it, and a raised one lets the running interval end at the old value.
  task automatic case_trefi_change();
    int seen;
    longint changed;
    longint last;
    longint after[$];
    restart(0, 0);
    ticks.delete();
    while (ticks.size() == 0) wait_cycles(1);
    wait_cycles(75);
    timing.trefi = 16'd100;
    changed = cycle;
    wait_cycles(40);
    after = ticks.find(t) with (t >= changed);
    check(after.size() == 2 && after[0] == changed && after[1] - after[0] == 25,
          $sformatf("ticks at %p after tREFI 400 was lowered to 100 at cycle %0d", after, changed));

    seen = ticks.size();
    while (ticks.size() == seen) wait_cycles(1);
    last = ticks[$];
    wait_cycles(10);
    timing.trefi = 16'd400;
    changed = cycle;
    wait_cycles(150);
    after = ticks.find(t) with (t >= changed);
    check(after.size() == 2 && after[0] == last + 25 && after[1] - after[0] == 100,
          $sformatf("ticks at %p after tREFI 100 was raised to 400 at cycle %0d, last tick %0d",
                    after, changed, last));
    $display("tREFI change: one tick on lowering, the running interval kept on raising");
  endtask

  // owed rounds are paid before SRE, and a request meanwhile cancels the entry
  task automatic case_self_refresh_cancel();
    longint sre;
    restart(0, 100);
    axi_idle = 1'b0;
    ref_stall = 1;
    wait_cycles(150);
    axi_idle = 1'b1;
    wait_cycles(105);
    check(refresh_pay_only && refresh_owed, "not paying owed refresh before SRE");
    check(power_state == 2'd3, "not entering self-refresh");
    axi_idle = 1'b0;
    wait_cycles(2);
    check(power_state == 2'd0 && !pwr_valid, "request did not cancel the self-refresh entry");
    ref_stall = 0;
    wait_cycles(20);
    axi_idle = 1'b1;
    wait_for(CmdSre, 300, sre);
    check(count_since(0, CmdSre) == 1, "more than one SRE");
    $display("self-refresh cancel: SRE at cycle %0d", sre);
  endtask

  // a PHY update in power-down is served without an exit, and a wake waits for it
  task automatic case_update_in_power_down();
    longint pde;
    longint pdx;
    longint update_end;
    restart(50, 0);
    wait_for(CmdPde, 200, pde);
    wait_cycles(10);
    update_busy = 1'b1;
    wait_cycles(20);
    axi_idle = 1'b0;
    wait_cycles(30);
    check(power_state == 2'd1, "power-down left during a PHY update");
    update_busy = 1'b0;
    update_end = cycle;
    wait_for(CmdPdx, 20, pdx);
    check(pdx > update_end && pdx > pde, "PDX before the update ended");
    axi_idle = 1'b1;
    $display("update in power-down: PDX %0d cycles after the update", pdx - update_end);
  endtask

  // runs a controller update once the bus is active, as the update unit does
  task automatic ctrl_update(output longint update_end);
    wait_for_active(400);
    wait_cycles(2);
    ctrl_due = 1'b0;
    update_busy = 1'b1;
    wait_cycles(20);
    update_busy = 1'b0;
    update_end = cycle;
  endtask

  // A controller update due wakes self-refresh or power-down, and the state is entered again
  // after it with the idle count kept.
  task automatic ctrl_wake(input eph_cmd_e entry, input eph_cmd_e exit_cmd);
    longint entered;
    longint left;
    longint again;
    longint update_end;
    wait_for(entry, 400, entered);
    wait_cycles(30);
    ctrl_due = 1'b1;
    wait_for(exit_cmd, 20, left);
    ctrl_update(update_end);
    wait_for(entry, 20, again);
    check(again - update_end <= 20, $sformatf("%s %0d cycles after the controller update",
                                              entry.name(), again - update_end));
    $display("controller update wake: %s %0d cycles after %s, %s again %0d after the update",
             exit_cmd.name(), left - entered, entry.name(), entry.name(), again - update_end);
  endtask

  task automatic case_ctrl_update_wake();
    restart(0, 200);
    ctrl_wake(CmdSre, CmdSrx);
    restart(50, 0);
    ctrl_wake(CmdPde, CmdPdx);
  endtask

  task automatic wait_for_active(input int limit);
    int waited = 0;
    while (!active && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(active, "bus never active");
  endtask

  // zero fields disable their states
  task automatic case_disabled();
    restart(0, 0);
    wait_cycles(2000);
    check(issued.size() > 0 && count_since(0, CmdPde) == 0 && count_since(0, CmdSre) == 0,
          "power command with both idle fields zero");
    check(power_state == 2'd0, "power state not active with both idle fields zero");
  endtask

  // capture armed in index 1, from reset
  task automatic start_capture();
    restart(0, 0);
    capture_state = CapArmed;
    capturing = 1'b1;
    queues_empty = 1'b0;
    capture_next_index = 2'd1;
    capture_index_busy = 4'b0010;
  endtask

  // REFsb steering under capture: the index capture leaves goes first, the one after capture's
  // index next, and capture's own index waits while the write queue is above wm_low
  task automatic case_capture_steering();
    int order[$];
    int start;
    start_capture();
    start = issued.size();
    wait_cycles(150);
    for (int i = start; i < issued.size(); i++)
      if (issued[i].cmd == CmdRefsb) order.push_back(issued[i].index);
    check(order.size() == 3 && order[0] == 2, $sformatf("REFsb order %p before the dwell boundary",
                                                        order));
    foreach (order[i]) check(order[i] != 1, "REFsb to capture's index");
    capture_next_index = 2'd2;
    capture_index_busy = 4'b0110;
    wait_cycles(20);
    check(u_refresh.round_done == 4'b1101, "capture's old index refreshed while still busy");
    start = issued.size();
    capture_index_busy = 4'b0100;
    wait_cycles(6);
    check(issued.size() > start && issued[start].cmd == CmdRefsb && issued[start].index == 1,
          "index capture left not refreshed at once");
    check(u_refresh.round_done == '0 && u_refresh.debt <= 0, "round not closed at the boundary");
    $display("capture steering: REFsb order %p then 1", order);
  endtask

  // Dwell boundary from index 2 to 3 with the round still empty. The index capture left holds
  // queued writes for a few cycles, so index 0, the one after capture's, goes first, then index 2
  // at once, ahead of the free index 1.
  task automatic case_dwell_boundary();
    int order[$];
    int start;
    restart(0, 0);
    queues_empty = 1'b0;
    capture_next_index = 2'd2;
    capture_index_busy = '1;
    ref_stall = 1;
    wait_cycles(3);
    capture_state = CapArmed;
    capturing = 1'b1;
    wait_cycles(20);
    check(!ref_valid, "REFsb requested with every index busy");

    capture_next_index = 2'd3;
    capture_index_busy = 4'b1100;
    wait_cycles(4);
    check(ref_valid && !ref_req.all && ref_req.index == 2'd0,
          $sformatf("request %0d to index %0d while capture's old index is busy, expected 0",
                    ref_valid, ref_req.index));

    capture_index_busy = 4'b1000;
    start = issued.size();
    ref_stall = 0;
    wait_cycles(40);
    for (int i = start; i < issued.size(); i++)
      if (issued[i].cmd == CmdRefsb) order.push_back(issued[i].index);
    check(order.size() == 3 && order[0] == 0 && order[1] == 2 && order[2] == 1,
          $sformatf("REFsb order %p after the dwell boundary, expected '{0, 2, 1}", order));
    check(u_refresh.round_done == 4'b0111, "capture's new index refreshed before the limit");
    $display("dwell boundary: REFsb order %p", order);
  endtask

  // With the room for it, an owed round that lacks only capture's index takes it urgent before
  // the limit. Without it, the index waits for the limit, and a pull-in round never takes it.
  task automatic case_own_index_at_low();
    int own_debt[$];
    bit pulled_in = 0;
    bit was_valid = 0;
    start_capture();
    own_room_idle = 1'b1;
    for (int i = 0; i < 600; i++) begin
      @(posedge clk);
      #0.1;
      if (i == 300) own_room_idle = 1'b0;
      if (u_refresh.round_done == 4'b1101 && u_refresh.debt <= 0) pulled_in = 1;
      if (ref_valid && !was_valid && !ref_req.all && ref_req.index == 2'd1) begin
        own_debt.push_back(int'(u_refresh.debt));
        check(ref_req.urgent, "REFsb of capture's index not urgent");
        if (i < 300) check(u_refresh.debt > 0 && u_refresh.debt < 2,
                           $sformatf("REFsb of capture's index with room at debt %0d",
                                     u_refresh.debt));
        else if (i > 302) check(u_refresh.debt >= 2, $sformatf(
                   "REFsb of capture's index without room at debt %0d", u_refresh.debt));
      end
      was_valid = ref_valid;
    end
    check(pulled_in, "no pulled-in round waited for capture's index");
    check(own_debt.size() >= 3, $sformatf("%0d REFsb of capture's index", own_debt.size()));
    $display("own index with room: REFsb of capture's index at debts %p", own_debt);
  endtask

  // waits for a request of capture's index, index 1 here
  task automatic own_wait(input int limit, input string what);
    int waited = 0;
    while (!(own_busy && ref_valid && ref_req.index == 2'd1) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(waited < limit, $sformatf("no REFsb of capture's index on %s", what));
  endtask

  // At the tREFI of the device, with no safe moment, capture's index waits through Window for
  // Forced, ForceLead cycles before the tick that would take the debt past the limit. A safe
  // moment in Window takes it at once, but during an update's preparation only at the limit.
  task automatic case_own_forced();
    int lead;
    int forced = 0;
    bit was_valid = 0;
    start_capture();
    timing.trefi = EphTimingDdr5_4800.trefi;
    for (int i = 0; i < 6 * int'(timing.trefi) / DfiPhases && forced < 2; i++) begin
      @(posedge clk);
      #0.1;
      if (u_refresh.own_state == eph_sched_pkg::OwnWindow && u_refresh.at_limit && own_busy)
        fail("own_busy in Window");
      if (ref_valid && !was_valid && !ref_req.all && ref_req.index == 2'd1) begin
        lead = (int'(timing.trefi) - int'(u_refresh.interval_clocks)) / DfiPhases;
        check(u_refresh.debt == $signed({4'd0, policy.refresh_limit}),
              $sformatf("forced REFsb of capture's index at debt %0d", u_refresh.debt));
        check(lead <= eph_sched_pkg::ForceLead && lead >= eph_sched_pkg::ForceLead - 4,
              $sformatf("forced REFsb of capture's index %0d cycles before the tick", lead));
        check(own_busy && ref_req.urgent && u_refresh.ref_limit,
              "forced REFsb of capture's index not busy, urgent and held at the limit");
        forced++;
      end
      was_valid = ref_valid;
    end
    check(forced == 2, $sformatf("%0d forced REFsb of capture's index", forced));

    // Window with a safe moment, and an update's preparation at limit - 1 then at the limit
    while (!(u_refresh.own_left && u_refresh.debt == 1)) wait_cycles(1);
    wait_cycles(2);
    check(u_refresh.own_state == eph_sched_pkg::OwnWindow, "no Window at limit - 1");
    update_prepare = 1'b1;
    own_safe = 1'b1;
    while (u_refresh.debt < 2) begin
      wait_cycles(1);
      if (own_busy) fail("REFsb of capture's index on a safe moment of an update below the limit");
    end
    own_wait(8, "a safe moment of an update at the limit");
    check(!u_refresh.ref_limit, "REFsb of capture's index on a safe moment taken as forced");
    update_prepare = 1'b0;
    own_safe = 1'b0;
    while (own_busy) wait_cycles(1);
    while (!(u_refresh.own_left && u_refresh.debt == 1)) wait_cycles(1);
    wait_cycles(2);
    own_safe = 1'b1;
    own_wait(8, "a safe moment in Window");
    own_safe = 1'b0;

    // Forced is a level: with another index still missing it is entered from Wait, and that
    // index goes first, then capture's, both before the tick
    while (own_busy) wait_cycles(1);
    ref_stall = 1;
    while (!(u_refresh.at_limit && u_refresh.force_near)) wait_cycles(1);
    wait_cycles(1);
    check(!u_refresh.own_left && u_refresh.own_state == eph_sched_pkg::OwnForced,
          $sformatf("state %s with another index missing at the force lead",
                    u_refresh.own_state.name()));
    ref_stall = 0;
    own_wait(60, "Forced entered from Wait");
    check(u_refresh.debt == $signed({4'd0, policy.refresh_limit}) && u_refresh.ref_limit,
          $sformatf("capture's index forced from Wait at debt %0d, held at the limit %0b",
                    u_refresh.debt, u_refresh.ref_limit));
    $display("own index forced %0d times, %0d to %0d cycles before the tick", forced,
             eph_sched_pkg::ForceLead - 4, eph_sched_pkg::ForceLead);
  endtask

  // capture in index 1 at the device's tREFI, with the round waiting only for it at limit - 1
  task automatic window_at_low();
    start_capture();
    timing.trefi = EphTimingDdr5_4800.trefi;
    while (!(u_refresh.own_left && u_refresh.debt == 1)) wait_cycles(1);
    wait_cycles(2);
    check(u_refresh.own_state == eph_sched_pkg::OwnWindow, "no Window at limit - 1");
  endtask

  task automatic safe_moment();
    own_safe = 1'b1;
    wait_cycles(1);
    own_safe = 1'b0;
  endtask

  // A safe moment in Window first claims, with own_busy high and no request. A mode that has
  // left Write in the claim cycle sends the state back to Window without a request; a claim whose
  // mode stays in Write requests in the next cycle.
  task automatic case_own_claim();
    window_at_low();

    // mode leaves Write in the claim cycle
    safe_moment();
    check(u_refresh.own_state == eph_sched_pkg::OwnClaim && own_busy && !ref_valid,
          $sformatf("safe moment: state %s, own_busy %0b, request %0b",
                    u_refresh.own_state.name(), own_busy, ref_valid));
    read_phase = 1'b1;
    wait_cycles(1);
    check(u_refresh.own_state == eph_sched_pkg::OwnWindow && !own_busy && !ref_valid,
          $sformatf("claim with the mode out of Write: state %s, own_busy %0b, request %0b",
                    u_refresh.own_state.name(), own_busy, ref_valid));
    wait_cycles(4);
    check(!ref_valid, "REFsb of capture's index in a read phase below the limit");
    read_phase = 1'b0;

    // mode stays in Write
    safe_moment();
    check(u_refresh.own_state == eph_sched_pkg::OwnClaim && own_busy && !ref_valid,
          "second safe moment not claimed");
    wait_cycles(1);
    check(u_refresh.own_state == eph_sched_pkg::OwnBusy && own_busy && ref_valid &&
          !ref_req.all && ref_req.index == 2'd1 && ref_req.urgent && !u_refresh.ref_limit,
          $sformatf("claim in Write: state %s, request %0b index %0d",
                    u_refresh.own_state.name(), ref_valid, ref_req.index));
    while (own_busy) wait_cycles(1);
    $display("own claim: no request after a claim out of Write, request a cycle after one in Write");
  endtask

  // An update whose preparation begins in the claim cycle sends the state back to Window without a
  // request below the limit. At the limit the claim requests during the preparation.
  task automatic case_own_claim_update();
    window_at_low();

    // preparation from the claim cycle, below the limit
    safe_moment();
    update_prepare = 1'b1;
    check(u_refresh.own_state == eph_sched_pkg::OwnClaim && !ref_valid, "safe moment not claimed");
    wait_cycles(1);
    check(u_refresh.own_state == eph_sched_pkg::OwnWindow && !own_busy && !ref_valid,
          $sformatf("claim with an update prepared below the limit: state %s, request %0b",
                    u_refresh.own_state.name(), ref_valid));
    while (u_refresh.debt < 2) begin
      wait_cycles(1);
      if (ref_valid) fail("REFsb of capture's index while an update is prepared below the limit");
    end

    // the same at the limit
    safe_moment();
    check(u_refresh.own_state == eph_sched_pkg::OwnClaim, "safe moment at the limit not claimed");
    wait_cycles(1);
    check(u_refresh.own_state == eph_sched_pkg::OwnBusy && ref_valid && ref_req.index == 2'd1 &&
          ref_req.urgent, "no REFsb of capture's index claimed at the limit during an update");
    update_prepare = 1'b0;
    while (own_busy) wait_cycles(1);
    $display("own claim during an update: back to Window below the limit, request at the limit");
  endtask

  // Capture leaves its index at the limit and that index closes the round after Forced was
  // entered, so Forced lingers a cycle at debt limit - 1. A near-late read still keeps every
  // other index waiting then.
  task automatic case_forced_near_late();
    int below = 0;
    bit lingered = 0;
    bit was_valid = 0;
    start_capture();
    timing.trefi = EphTimingDdr5_4800.trefi;
    read_near_late = 1'b1;
    while (!(u_refresh.at_limit && u_refresh.own_left)) wait_cycles(1);
    ref_stall = 1;
    capture_next_index = 2'd2;
    capture_index_busy = 4'b0100;
    while (u_refresh.own_state != eph_sched_pkg::OwnForced) wait_cycles(1);
    check(ref_valid && ref_req.index == 2'd1, "index capture left not requested at the limit");
    ref_stall = 0;
    was_valid = ref_valid;
    for (int i = 0; i < 40; i++) begin
      wait_cycles(1);
      if (u_refresh.own_state == eph_sched_pkg::OwnForced && !u_refresh.at_limit) lingered = 1;
      if (ref_valid && !was_valid && !ref_req.all &&
          u_refresh.debt < $signed({4'd0, policy.refresh_limit}))
        below++;
      was_valid = ref_valid;
    end
    check(lingered, "Forced did not outlast the round closed by another index");
    check(below == 0, $sformatf("%0d REFsb below the limit near a late read after Forced", below));
    read_near_late = 1'b0;
    $display("near-late read after Forced: %0d REFsb below the limit", below);
  endtask

  task automatic pulse_read_phase();
    read_phase_start = 1'b1;
    wait_cycles(1);
    read_phase_start = 1'b0;
  endtask

  // While a read waits, the idle room no longer takes capture's index. A read phase whose room
  // covers it does two cycles after P1, unless the batch holds a read of that index or an update
  // is prepared.
  task automatic case_own_index_at_read_phase();
    int waited = 0;
    start_capture();
    own_room_idle = 1'b1;
    own_room_phase = 1'b1;
    read_waiting = 1'b1;
    while (!(u_refresh.own_left && u_refresh.debt == 1) && waited < 600) begin
      wait_cycles(1);
      waited++;
    end
    check(u_refresh.own_left && u_refresh.debt == 1, "round never waited for capture's index");
    wait_cycles(20);
    check(!ref_valid, "REFsb of capture's index on idle room while a read waits");
    read_waiting = 1'b0;
    update_prepare = 1'b1;
    wait_cycles(5);
    check(!ref_valid, "REFsb of capture's index on idle room during an update's preparation");
    read_waiting = 1'b1;
    pulse_read_phase();
    wait_cycles(4);
    check(!ref_valid, "REFsb of capture's index at a read phase during an update's preparation");
    update_prepare = 1'b0;
    batch_index = 4'b0010;
    pulse_read_phase();
    wait_cycles(4);
    check(!ref_valid, "REFsb of capture's index at a read phase whose batch holds that index");
    batch_index = '0;
    own_room_phase = 1'b0;
    pulse_read_phase();
    wait_cycles(4);
    check(!ref_valid, "REFsb of capture's index at a read phase without its room");
    own_room_phase = 1'b1;
    read_phase = 1'b1;
    pulse_read_phase();
    wait_cycles(1);
    read_phase = 1'b0;
    check(ref_valid && !ref_req.all && ref_req.index == 2'd1 && ref_req.urgent,
          "no urgent REFsb of capture's index at the read phase start");
    check(u_refresh.debt == 1, $sformatf("read phase REFsb at debt %0d", u_refresh.debt));
    $display("own index at a read phase: taken %0d cycles after the round waited for it",
             waited + 39);
  endtask

  // While a host read is near LateAge no REFsb goes below the limit, capture's own early one
  // included. At the limit the urgent REFsb still goes.
  task automatic case_refsb_near_late();
    int below = 0;
    int at_limit_seen = 0;
    bit was_valid = 0;
    start_capture();
    own_room_idle = 1'b1;
    own_room_phase = 1'b1;
    read_near_late = 1'b1;
    for (int i = 0; i < 1200; i++) begin
      @(posedge clk);
      #0.1;
      if (i == 400) pulse_read_phase();
      if (ref_valid && !was_valid && !ref_req.all) begin
        if (u_refresh.debt < $signed({4'd0, policy.refresh_limit}) || !ref_req.urgent) below++;
        else at_limit_seen++;
      end
      was_valid = ref_valid;
    end
    check(below == 0, $sformatf("%0d REFsb below the limit while a read was near late", below));
    check(at_limit_seen > 0, "no REFsb at the limit while a read was near late");
    read_near_late = 1'b0;
    wait_cycles(400);
    $display("near-late read: %0d REFsb at the limit, %0d below it", at_limit_seen, below);
  endtask

  // Indices of due reads get no REFsb before the limit, and while an update is prepared neither
  // do indices holding any read. A request below the limit shows in ref_soft_index.
  task automatic case_due_and_read_index();
    int refreshed[$];
    bit soft_ok = 1;
    bit was_valid = 0;
    start_capture();
    due_index = 4'b0100;
    for (int i = 0; i < 300; i++) begin
      wait_cycles(1);
      if (ref_valid && !was_valid && !ref_req.all && !ref_req.urgent)
        refreshed.push_back(ref_req.index);
      if (ref_valid && !ref_req.all && !u_refresh.ref_limit &&
          ref_soft_index != (4'b0001 << ref_req.index))
        soft_ok = 0;
      if (ref_valid && u_refresh.ref_limit && ref_soft_index != '0) soft_ok = 0;
      was_valid = ref_valid;
    end
    check(refreshed.size() > 0 && !(2 inside {refreshed}),
          $sformatf("REFsb below the limit to %p with index 2 due", refreshed));
    check(soft_ok, "ref_soft_index does not follow the request below the limit");
    due_index = '0;
    read_index = 4'b1101;
    update_prepare = 1'b1;
    refreshed.delete();
    for (int i = 0; i < 300; i++) begin
      wait_cycles(1);
      if (ref_valid && !was_valid && !ref_req.all && !ref_req.urgent)
        refreshed.push_back(ref_req.index);
      was_valid = ref_valid;
    end
    check(!(0 inside {refreshed}) && !(2 inside {refreshed}) && !(3 inside {refreshed}),
          $sformatf("REFsb below the limit to %p with reads in 0, 2 and 3 during an update",
                    refreshed));
    update_prepare = 1'b0;
    read_index = '0;
    $display("due and read indices: below-limit REFsb to %p during the update", refreshed);

    // a read phase gets no REFsb below the limit
    read_phase = 1'b1;
    was_valid = ref_valid;
    for (int i = 0; i < 300; i++) begin
      wait_cycles(1);
      if (ref_valid && !was_valid && !ref_req.all && !ref_req.urgent)
        fail($sformatf("REFsb below the limit to index %0d in a read phase", ref_req.index));
      was_valid = ref_valid;
    end
    read_phase = 1'b0;
  endtask

  // Indices of the read batch get no REFsb before the limit, but a REFsb requested before the
  // batch formed goes ahead.
  task automatic case_batch_index();
    int order[$];
    int start;
    int urgent_requests = 0;
    int other_requests = 0;
    bit was_valid = 0;
    start_capture();
    batch_index = 4'b0100;
    start = issued.size();
    wait_cycles(150);
    for (int i = start; i < issued.size(); i++)
      if (issued[i].cmd == CmdRefsb) order.push_back(issued[i].index);
    check(order.size() == 2 && !(2 inside {order}) && !(1 inside {order}),
          $sformatf("REFsb order %p with index 2 in the batch", order));
    ref_stall = 1;
    batch_index = '0;
    wait_cycles(3);
    check(ref_valid && !ref_req.all && ref_req.index == 2'd2 && !ref_req.urgent,
          "no REFsb of index 2 once the batch left it");
    batch_index = 4'b0100;
    wait_cycles(5);
    check(ref_valid && ref_req.index == 2'd2, "REFsb withdrawn when the batch formed");
    start = issued.size();
    ref_stall = 0;
    wait_cycles(3);
    check(issued.size() > start && issued[start].cmd == CmdRefsb && issued[start].index == 2,
          "requested REFsb held by the batch");

    // with every index in the batch only the limit refreshes
    batch_index = '1;
    for (int i = 0; i < 800; i++) begin
      wait_cycles(1);
      if (ref_valid && !was_valid) begin
        if (ref_req.urgent) urgent_requests++;
        else other_requests++;
      end
      was_valid = ref_valid;
    end
    check(other_requests == 0 && urgent_requests >= 2,
          $sformatf("%0d urgent and %0d other requests with every index in the batch",
                    urgent_requests, other_requests));
    $display("batch indices: REFsb order %p, then 2, then %0d urgent at the limit", order,
             urgent_requests);
  endtask

  // Work in PdEntry withdraws the request. A PDE placed in the cycle of the withdrawal
  // completes, and PDX follows.
  task automatic entry_race(input eph_cmd_e entry, input eph_cmd_e exit_cmd);
    longint placed;
    longint left;
    int late_before;
    power_stall = 1;
    while (!(pwr_valid && pwr_cmd == entry)) @(posedge clk);
    wait_cycles(2);
    axi_idle = 1'b0;
    wait_cycles(1);
    check(power_state == 2'd0 && !pwr_valid, {"work did not withdraw ", entry.name()});
    wait_cycles(20);
    check(count_since(0, entry) == 0, {entry.name(), " placed after the withdrawal"});
    axi_idle = 1'b1;
    while (!(pwr_valid && pwr_cmd == entry)) @(posedge clk);
    wait_cycles(12);
    late_before = late_done;
    power_stall = 0;
    axi_idle = 1'b0;
    wait_for(entry, 3, placed);
    check(late_done == late_before + 1, {entry.name(), " not placed in the cycle of the withdrawal"});
    wait_for(exit_cmd, 20, left);
    wait_for_active(300);
    check(power_state == 2'd0, "not active after the late entry's exit");
    axi_idle = 1'b1;
    $display("%s withdrawn, then placed late: %s %0d cycles after it", entry.name(),
             exit_cmd.name(), left - placed);
  endtask

  task automatic case_entry_withdrawn();
    restart(50, 0);
    entry_race(CmdPde, CmdPdx);
    restart(0, 60);
    entry_race(CmdSre, CmdSrx);
  endtask

  // Updates every few hundred cycles neither clear the idle count nor end power-down, and no
  // entry is placed during one. The long tREFI keeps refresh from waking power-down here.
  task automatic case_power_phyupd();
    longint sre;
    longint start;
    int updates = 0;
    restart(50, 1000);
    timing.trefi = 16'hffff;
    start = cycle;
    fork
      wait_for(CmdSre, 1600, sre);
      while (count_since(0, CmdSre) == 0 && updates < 8) begin
        wait_cycles(200);
        update_busy = 1'b1;
        updates++;
        for (int i = 0; i < 50; i++) begin
          wait_cycles(1);
          if (pwr_valid && pwr_cmd inside {CmdPde, CmdSre}) fail("entry requested in an update");
        end
        update_busy = 1'b0;
      end
    join
    check(count_since(0, CmdPde) == 1, "power-down not entered before the updates");
    check(count_since(0, CmdPdx) == 1, $sformatf("%0d PDX before SRE", count_since(0, CmdPdx)));
    check(sre - start <= 1000 + 50 * updates + 40,
          $sformatf("SRE %0d cycles after reset, with %0d updates", sre - start, updates));
    $display("updates and idle count: SRE %0d cycles after reset, with %0d updates", sre - start,
             updates);
  endtask

  // A scrub line and its data neither clear the idle count nor let power-down begin. Entry
  // follows once the line has ended and its data has passed, and no line starts from the count
  // that makes entry due.
  task automatic case_scrub_line();
    longint pde;
    longint quiet_at;
    restart(50, 0);
    wait_cycles(10);
    check(scrub_allowed == active, "scrub lines held below idle_pd");
    scrub_busy = 1'b1;
    data_quiet = 1'b0;
    wait_cycles(100);
    check(count_since(0, CmdPde) == 0, "PDE with a scrub line outstanding");
    check(!scrub_allowed || !refresh_settled, "scrub lines allowed with the idle count at idle_pd");
    scrub_busy = 1'b0;
    wait_cycles(10);
    check(count_since(0, CmdPde) == 0, "PDE with the scrub line's data in flight");
    check(u_power.idle_count >= 100,
          $sformatf("idle count %0d after the scrub line", u_power.idle_count));
    data_quiet = 1'b1;
    quiet_at = cycle;
    wait_for(CmdPde, 40, pde);
    $display("scrub line: idle count kept, PDE %0d cycles after its data passed", pde - quiet_at);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    case_power_down_refresh();
    case_power_down_wake();
    case_self_refresh();
    case_self_refresh_cancel();
    case_owed_at_sre();
    case_trefi_change();
    case_update_in_power_down();
    case_ctrl_update_wake();
    case_disabled();
    case_capture_steering();
    case_dwell_boundary();
    case_own_index_at_low();
    case_own_forced();
    case_own_claim();
    case_own_claim_update();
    case_forced_near_late();
    case_own_index_at_read_phase();
    case_refsb_near_late();
    case_batch_index();
    case_due_and_read_index();
    case_entry_withdrawn();
    case_power_phyupd();
    case_scrub_line();
    if (errors == 0) $display("PASS tb_eph_power");
    else $display("FAIL tb_eph_power: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

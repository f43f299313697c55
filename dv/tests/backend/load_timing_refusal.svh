  // read queue and refresh account as the testbench sees them, per cycle
  localparam longint LfHistory = 32;
  // cycles either side of a LOAD_TIMING access phase in which the block's registered flags may still
  // show an older state, or the device model's tick may lie a cycle away from the block's
  localparam longint LfBefore = 6;
  localparam longint LfAfter = 2;
  // The interface does not say when a read enters the read queue after its AR handshake, or leaves it
  // before its RD reaches the DFI, so the check that an accepted changed set found the queue empty allows
  // this much of each.
  localparam longint LfQueueIn = 2;
  localparam longint LfQueueOut = 4;

  int unsigned lf_ar_total = 0;
  int unsigned lf_r_last_total = 0;
  longint lf_stamp[LfHistory];
  int unsigned lf_ar_at[LfHistory];
  int unsigned lf_rd_at[LfHistory];
  bit lf_outstanding_at[LfHistory];
  bit lf_owed_at[LfHistory];

  // cleared where the device model's refresh account is known to run ahead of the block's
  bit lf_account_exact = 1;

  eph_timing_t lf_staged;
  logic [3:0] lf_staged_limit;
  int unsigned lf_accepted = 0;
  int unsigned lf_accepted_changed = 0;
  int unsigned lf_refused = 0;
  int unsigned lf_refused_read = 0;
  int unsigned lf_refused_owed = 0;

  function automatic bit lf_owed();
    foreach (u_phy.u_device.debt[k]) if (u_phy.u_device.debt[k] > 0) return 1;
    return 0;
  endfunction

  // a read is queued from its AR handshake until its RD reaches the device, which holds while only
  // single-line reads run
  function automatic bit lf_queued();
    return lf_ar_total > u_phy.u_device.count_rd;
  endfunction

  function automatic logic [4:0] lf_slot(input longint c);
    return 5'(c % LfHistory);
  endfunction

  always @(posedge clk) begin
    if (rst_n && s_axi_arvalid && s_axi_arready) lf_ar_total++;
    if (rst_n && s_axi_rvalid && s_axi_rready && s_axi_rlast) lf_r_last_total++;
    lf_stamp[lf_slot(cycle)] = cycle;
    lf_ar_at[lf_slot(cycle)] = lf_ar_total;
    lf_rd_at[lf_slot(cycle)] = u_phy.u_device.count_rd;
    lf_outstanding_at[lf_slot(cycle)] = lf_ar_total > lf_r_last_total;
    lf_owed_at[lf_slot(cycle)] = lf_owed();
  end

  // whether cycle c had a read accepted LfQueueIn cycles before it whose RD was still to come LfQueueOut
  // cycles after it; unknown cycles count as queued
  function automatic bit lf_queued_at(input longint c);
    logic [4:0] before_slot = lf_slot(c - LfQueueIn);
    logic [4:0] after_slot = lf_slot(c + LfQueueOut);
    if (lf_stamp[before_slot] != c - LfQueueIn || lf_stamp[after_slot] != c + LfQueueOut) return 1;
    return lf_ar_at[before_slot] > lf_rd_at[after_slot];
  endfunction

  // whether the flag took the value in some cycle of the window around access phase a
  function automatic bit lf_seen(input int flag, input bit value, input longint a);
    for (longint c = a - LfBefore; c <= a + LfAfter; c++) begin
      logic [4:0] i = lf_slot(c);
      bit seen;
      if (lf_stamp[i] != c) continue;
      case (flag)
        0: seen = lf_queued_at(c);
        1: seen = lf_outstanding_at[i];
        default: seen = lf_owed_at[i];
      endcase
      if (seen == value) return 1;
    end
    return 0;
  endfunction

  function automatic bit lf_spacing_change(input eph_timing_t staged, input eph_timing_t working);
    staged.trefi = working.trefi;
    staged.fgr_mode = working.fgr_mode;
    return staged != working;
  endfunction

  function automatic bit lf_refresh_change(input eph_timing_t staged, input logic [3:0] limit);
    return staged.trefi != cfg_timing.trefi || staged.fgr_mode != cfg_timing.fgr_mode ||
           limit != cfg_policy.refresh_limit;
  endfunction

  function automatic logic [31:0] lf_word(input eph_timing_t t, input int i);
    case (i)
      0: return {t.trp, t.trcd, t.tcwl, t.tcl};
      1: return {t.trrd_l, t.trrd_s, t.trc, t.tras};
      2: return {t.tfaw, t.tccd_l_wr, t.tccd_l, t.tccd_s};
      3: return {t.trtp, t.twtr_l, t.twtr_s, t.twr};
      4: return {6'd0, t.trfcsb, 6'd0, t.trfc};
      5: return {8'd0, t.trefsbrd, t.trefi};
      6: return {6'd0, t.txs, 8'd0, t.txp};
      default: return {8'd0, t.tcpded, t.tcsr, t.tpd};
    endcase
  endfunction

  function automatic logic [11:0] lf_register(input int i);
    case (i)
      0: return RegTClCwl;
      1: return RegTRasRc;
      2: return RegTCcdFaw;
      3: return RegTWrRtp;
      4: return RegTRfc;
      5: return RegTRefi;
      6: return RegTPd;
      default: return RegTPower;
    endcase
  endfunction

  // staging writes, every timing register or only those that differ from what is staged
  task automatic lf_stage(input eph_timing_t set, input logic [3:0] limit, input bit every);
    for (int i = 0; i < 8; i++)
      if (every || lf_word(set, i) != lf_word(lf_staged, i)) u_apb.write_ok(lf_register(i), lf_word(set, i));
    if (every || limit != lf_staged_limit)
      u_apb.write_ok(RegRefCtrl, {24'd0, limit, 2'd0, cfg_policy.refsb_enable, set.fgr_mode});
    lf_staged = set;
    lf_staged_limit = limit;
  endtask

  // A refusal with code 1 needs a read between its AR handshake and its R data, or a round owed, near the
  // access phase, where the command's row allows it. An accepted command needs a cycle near it with no read
  // queued where a queued read would refuse it, and one with no round owed where that would.
  function automatic void lf_weak_check(input string what, input longint access, input logic [31:0] reason,
                                        input bit read_refuses, input bit owed_refuses);
    bit read = lf_seen(1, 1, access);
    bit owed = lf_seen(2, 1, access) || !lf_account_exact;
    if (reason == ErrNone) begin
      tb_check(!read_refuses || lf_seen(0, 0, access),
               $sformatf("%s: accepted in cycle %0d with a read queued", what, access));
      tb_check(!owed_refuses || !lf_account_exact || lf_seen(2, 0, access),
               $sformatf("%s: accepted in cycle %0d with a round owed", what, access));
      return;
    end
    lf_refused++;
    if (read) lf_refused_read++;
    if (owed) lf_refused_owed++;
    tb_check(reason == ErrLocked && ((read_refuses && read) || (owed_refuses && owed)),
             $sformatf("%s: refused in cycle %0d with code %0d, a queued read refuses %0d, an owed round %0d, read %0d, round owed %0d",
                       what, access, reason, read_refuses, owed_refuses, read, owed));
  endfunction

  // LOAD_TIMING of the timing set and refresh_limit, with the other staging registers as loaded
  task automatic lf_load(input eph_timing_t set, input logic [3:0] limit, input bit every, input string what,
                         output logic [31:0] reason);
    bit spacing = lf_spacing_change(set, cfg_timing);
    bit refresh = lf_refresh_change(set, limit);
    logic [31:0] value;
    longint access;

    lf_stage(set, limit, every);
    dmc_command(CmdLoadTiming, reason);
    access = pw_cmd_cycle;
    while (cycle < access + LfAfter + LfQueueOut + 1) @(posedge clk);
    lf_weak_check(what, access, reason, spacing, spacing || refresh);
    if (reason != ErrNone) return;

    u_apb.read_ok(RegCmdError, value);
    tb_check(value == 0, $sformatf("%s: CMD_ERROR %0d after an accepted LOAD_TIMING", what, value));
    cfg_timing = set;
    cfg_policy.refresh_limit = limit;
    u_phy.u_device.set_timing(cfg_timing, int'(limit));
    lf_accepted++;
    if (spacing) lf_accepted_changed++;
  endtask

  task automatic lf_refusal_state(input string what, input logic [31:0] reason, input logic [31:0] state_before);
    logic [31:0] code;
    logic [31:0] state_after;
    u_apb.read_ok(RegCmdError, code);
    u_apb.read_ok(RegState, state_after);
    tb_check(code == reason, $sformatf("%s: CMD_ERROR %0d after a refusal with code %0d", what, code, reason));
    tb_check((state_after & 32'h3f) == (state_before & 32'h3f),
             $sformatf("%s: STATE 0x%03x before the refusal, 0x%03x after it", what, state_before, state_after));
  endtask

  // a refusal leaves CMD_ERROR with its code and STATE as it was
  task automatic lf_expect(input eph_timing_t set, input logic [3:0] limit, input string what,
                           input logic [31:0] expected);
    logic [31:0] reason;
    logic [31:0] state_before;
    u_apb.read_ok(RegState, state_before);
    lf_load(set, limit, 0, what, reason);
    tb_check(reason == expected, $sformatf("%s: LOAD_TIMING code %0d, expected %0d", what, reason, expected));
    if (reason != ErrNone) lf_refusal_state(what, reason, state_before);
  endtask

  // RUN_INIT of the written table; an accepted one is played to its end
  task automatic lf_run_init(input string what, input logic [31:0] expected);
    logic [31:0] reason;
    logic [31:0] state;
    longint access;
    u_apb.read_ok(RegState, state);
    pw_start_table(reason);
    access = pw_cmd_cycle;
    while (cycle < access + LfAfter + LfQueueOut + 1) @(posedge clk);
    lf_weak_check(what, access, reason, 1, 1);
    tb_check(reason == expected, $sformatf("%s: RUN_INIT code %0d, expected %0d", what, reason, expected));
    if (reason != ErrNone) begin
      lf_refusal_state(what, reason, state);
      return;
    end
    while (!u_phy.u_device.initialized && cycle - access < 5000) @(posedge clk);
    do u_apb.read_ok(RegState, state);
    while ((state & StateInitBusy) != 0 && cycle - access < 5000);
    tb_check(u_phy.u_device.initialized && (state & StateInitBusy) == 0,
             $sformatf("%s: table not played within 5000 cycles, STATE 0x%08x", what, state));
  endtask

  // until neither a read nor a round holds a changed set off
  task automatic lf_wait_clear(input string what);
    longint start = cycle;
    while ((lf_queued() || lf_owed()) && cycle - start < 2000) @(posedge clk);
    tb_check(!lf_queued() && !lf_owed(), $sformatf("%s: read queued %0d, round owed %0d after 2000 cycles", what,
                                                   lf_queued(), lf_owed()));
    wait_cycles(int'(LfBefore));
  endtask

  // the spacing set of the load_timing_churn issue, with the working tREFI
  function automatic eph_timing_t lf_short_set(input eph_timing_t base);
    eph_timing_t t = base;
    t.trp = 8'd21;
    t.trcd = 8'd26;
    t.tras = 8'd43;
    t.trc = 8'd65;
    t.tcl = 8'd55;
    t.tcwl = 8'd54;
    t.twr = 8'd46;
    return t;
  endfunction

  function automatic eph_timing_t lf_toggled(input eph_timing_t reset_set);
    eph_timing_t t = cfg_timing.trcd == reset_set.trcd ? lf_short_set(reset_set) : reset_set;
    t.trefi = cfg_timing.trefi;
    return t;
  endfunction

  // Refused sets are 4 clocks shorter in tRP and tRCD than the working set, so that the device model, which
  // keeps the working set, flags the next ACT or RD if the block took one anyway.
  function automatic eph_timing_t lf_refused_set();
    eph_timing_t t = cfg_timing;
    t.trp -= 8'd4;
    t.trcd -= 8'd4;
    return t;
  endfunction

  // the device model times the interval in which tREFI changes with the old value, so tREFI only grows
  function automatic eph_timing_t lf_longer_refi();
    eph_timing_t t = cfg_timing;
    t.trefi += 16'd8;
    return t;
  endfunction

  function automatic logic [3:0] lf_other_limit();
    return cfg_policy.refresh_limit == 4'd4 ? 4'd5 : 4'd4;
  endfunction

  // The changed set goes first, while most of the hold is left. RUN_INIT is left out in a PHY update, whose
  // own row refuses it.
  task automatic lf_situation(input string situation, input bit owed, input bit with_init);
    logic [3:0] limit = cfg_policy.refresh_limit;
    lf_expect(lf_refused_set(), limit, {"changed spacing, ", situation}, ErrLocked);
    if (with_init) lf_run_init({"RUN_INIT, ", situation}, ErrLocked);
    lf_expect(cfg_timing, limit, {"unchanged set, ", situation}, ErrNone);
    lf_expect(lf_longer_refi(), limit, {"longer tREFI alone, ", situation}, owed ? ErrLocked : ErrNone);
    lf_expect(cfg_timing, lf_other_limit(), {"refresh_limit alone, ", situation}, owed ? ErrLocked : ErrNone);
  endtask

  task automatic lf_queued_read(input int row, output eph_axi_txn t);
    eph_burst_addr_t b = burst_of(1, 2, row, 3, cfg_hash);
    t = u_axi.new_read(2, byte_of(b), 1);
    u_axi.start_read(t);
    wait_accepted(t);
    wait_cycles(int'(LfBefore));
  endtask

  task automatic lf_finish_read(input eph_axi_txn t, input string what);
    wait_done(t, 2000);
    if (t.done) check_read_line(t, be_expected(t.addr[AddrWidth-1:6]), what);
    $display("%s: %s, first R beat %0d cycles after the AR", test_name, what, t.first_data_cycle - t.accept_cycle);
  endtask

  // LOAD_TIMING and RUN_INIT while a round is owed and while a read is queued, and once neither holds
  task automatic test_load_timing_refusal();
    eph_timing_t reset_set = cfg_timing;
    eph_axi_txn t;
    logic [31:0] reason;
    int unsigned rd_before;
    int unsigned refresh_before;
    longint start;

    set_watchdog(40_000);
    pw_bring_up(0, 0);
    lf_staged = cfg_timing;
    lf_staged_limit = cfg_policy.refresh_limit;
    init_table.delete();
    pw_table_entry(CmdMrw, 0, 0, 32'({8'd13, 8'h04}), 34);
    pw_write_table();

    // Changed sets every 80 cycles from the end of init hold the bus, so the block can neither pay nor pull in
    // a round, until a tick leaves one owed. Each hold outlasts its 80 cycles by about 108.
    start = cycle;
    while (!lf_owed() && cycle - start < 4000) begin
      longint next = cycle + 80;
      lf_load(lf_toggled(reset_set), cfg_policy.refresh_limit, 0, "changed spacing while no round is owed", reason);
      if (reason != ErrNone) break;
      while (cycle < next && !lf_owed()) @(posedge clk);
    end
    tb_check(lf_owed(), "no round owed after 4000 cycles of changed sets");
    $display("%s: %0d changed sets accepted before the tick at clock %0d, debt %0d %0d %0d %0d", test_name,
             lf_accepted_changed, u_phy.u_device.last_tick, u_phy.u_device.debt[0], u_phy.u_device.debt[1],
             u_phy.u_device.debt[2], u_phy.u_device.debt[3]);
    refresh_before = u_phy.u_device.count_refab + u_phy.u_device.count_refsb;
    wait_cycles(int'(LfBefore));
    lf_situation("round owed", 1, 1);
    tb_check(lf_owed() && u_phy.u_device.count_refab + u_phy.u_device.count_refsb == refresh_before,
             "the round was paid before the commands with a round owed ended");

    lf_wait_clear("round owed");
    lf_expect(lf_toggled(reset_set), cfg_policy.refresh_limit, "changed spacing once the round is paid", ErrNone);

    // a read behind the hold of that load
    rd_before = u_phy.u_device.count_rd;
    lf_queued_read(60, t);
    lf_situation("read queued behind a hold", 0, 1);
    tb_check(u_phy.u_device.count_rd == rd_before && !lf_owed(),
             "the read left the queue, or a round fell owed, before the commands behind a hold ended");
    lf_finish_read(t, "read queued behind a hold");
    tb_check(t.first_data_cycle - t.accept_cycle <= lc_read_bound(reset_set, lf_short_set(reset_set)),
             $sformatf("read behind a hold: first R beat %0d cycles after the AR, bound %0d",
                       t.first_data_cycle - t.accept_cycle, lc_read_bound(reset_set, lf_short_set(reset_set))));
    lf_wait_clear("read behind a hold");
    lf_expect(lf_toggled(reset_set), cfg_policy.refresh_limit, "changed spacing once the read behind a hold is served",
              ErrNone);

    // a read that arrives while a PHY update holds the scheduler
    rd_before = u_phy.u_device.count_rd;
    hold_scheduler();
    lf_queued_read(61, t);
    lf_situation("read queued in a PHY update", 0, 0);
    tb_check(u_phy.u_device.count_rd == rd_before && !lf_owed(),
             "the read left the queue, or a round fell owed, before the commands in the update ended");
    release_scheduler();
    lf_finish_read(t, "read queued in a PHY update");
    lf_wait_clear("read in a PHY update");
    lf_expect(lf_toggled(reset_set), cfg_policy.refresh_limit, "changed spacing once the read of the update is served",
              ErrNone);

    // RUN_INIT once neither holds, and a read after its table
    lf_wait_clear("before RUN_INIT");
    lf_run_init("RUN_INIT once neither a read nor a round holds", ErrNone);
    lf_queued_read(62, t);
    lf_finish_read(t, "read after the table");

    wait_quiet(400);
    $display("%s: %0d loads accepted (%0d changed), %0d commands refused (%0d with a read, %0d with a round owed), device max debt %0d",
             test_name, lf_accepted, lf_accepted_changed, lf_refused, lf_refused_read, lf_refused_owed,
             u_phy.u_device.max_debt);
  endtask

  // read queue and refresh account as the testbench sees them, per cycle
  localparam longint LfHistory = 32;
  // cycles either side of a LOAD_TIMING access phase in which the block's registered flags may still
  // show an older state, or the device model's tick may lie a cycle away from the block's
  localparam longint LfBefore = 6;
  localparam longint LfAfter = 2;

  int unsigned lf_ar_total = 0;
  int unsigned lf_r_last_total = 0;
  longint lf_stamp[LfHistory];
  bit lf_queued_at[LfHistory];
  bit lf_outstanding_at[LfHistory];
  bit lf_owed_at[LfHistory];

  eph_timing_t lf_staged;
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
    lf_queued_at[lf_slot(cycle)] = lf_queued();
    lf_outstanding_at[lf_slot(cycle)] = lf_ar_total > lf_r_last_total;
    lf_owed_at[lf_slot(cycle)] = lf_owed();
  end

  // whether the flag took the value in some cycle of the window around access phase a
  function automatic bit lf_seen(input int flag, input bit value, input longint a);
    for (longint c = a - LfBefore; c <= a + LfAfter; c++) begin
      logic [4:0] i = lf_slot(c);
      bit seen;
      if (lf_stamp[i] != c) continue;
      case (flag)
        0: seen = lf_queued_at[i];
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
  task automatic lf_stage(input eph_timing_t set, input bit every);
    for (int i = 0; i < 8; i++)
      if (every || lf_word(set, i) != lf_word(lf_staged, i)) u_apb.write_ok(lf_register(i), lf_word(set, i));
    lf_staged = set;
  endtask

  // A LOAD_TIMING of the set, checked against the refusal rows as far as the testbench can see them: a
  // refusal needs a changed set and a queued or unanswered read or an owed round near the access phase, and
  // an accepted changed set needs a cycle near it with no read queued and one with no round owed.
  task automatic lf_load(input eph_timing_t set, input bit every, input string what, output logic [31:0] reason);
    bit changed = lf_spacing_change(set, cfg_timing);
    logic [31:0] value;
    longint access;

    lf_stage(set, every);
    dmc_command(CmdLoadTiming, reason);
    access = pw_cmd_cycle;
    while (cycle < access + LfAfter + 1) @(posedge clk);

    if (reason == ErrNone) begin
      u_apb.read_ok(RegCmdError, value);
      tb_check(value == 0, $sformatf("%s: CMD_ERROR %0d after an accepted LOAD_TIMING", what, value));
      cfg_timing = set;
      u_phy.u_device.set_timing(cfg_timing, int'(cfg_policy.refresh_limit));
      lf_accepted++;
      if (changed) begin
        lf_accepted_changed++;
        tb_check(lf_seen(0, 0, access), $sformatf("%s: changed set accepted in cycle %0d with a read queued",
                                                  what, access));
        tb_check(lf_seen(2, 0, access), $sformatf("%s: changed set accepted in cycle %0d with a round owed",
                                                  what, access));
      end
    end else begin
      bit read = lf_seen(1, 1, access);
      bit owed = lf_seen(2, 1, access);
      lf_refused++;
      if (read) lf_refused_read++;
      if (owed) lf_refused_owed++;
      tb_check(reason == ErrLocked && changed && (read || owed),
               $sformatf("%s: LOAD_TIMING refused in cycle %0d with code %0d, set %s, read %0d, round owed %0d",
                         what, access, reason, changed ? "changed" : "unchanged but for tREFI", read, owed));
    end
  endtask

  // a refusal leaves CMD_ERROR with its code and STATE as it was
  task automatic lf_expect(input eph_timing_t set, input string what, input logic [31:0] expected);
    logic [31:0] reason;
    logic [31:0] state_before;
    logic [31:0] state_after;
    logic [31:0] code;
    u_apb.read_ok(RegState, state_before);
    lf_load(set, 0, what, reason);
    tb_check(reason == expected, $sformatf("%s: LOAD_TIMING code %0d, expected %0d", what, reason, expected));
    if (reason == ErrNone) return;
    u_apb.read_ok(RegCmdError, code);
    u_apb.read_ok(RegState, state_after);
    tb_check(code == reason, $sformatf("%s: CMD_ERROR %0d after a refusal with code %0d", what, code, reason));
    tb_check((state_after & 32'h3f) == (state_before & 32'h3f),
             $sformatf("%s: STATE 0x%03x before the refused load, 0x%03x after it", what, state_before,
                       state_after));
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

  task automatic lf_neighbours(input string situation);
    lf_expect(lf_refused_set(), {"changed set, ", situation}, ErrLocked);
    lf_expect(cfg_timing, {"unchanged set, ", situation}, ErrNone);
    lf_expect(lf_longer_refi(), {"tREFI-only set, ", situation}, ErrNone);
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

  // LOAD_TIMING while a round is owed and while a read is queued, and once neither holds
  task automatic test_load_timing_refusal();
    eph_timing_t reset_set = cfg_timing;
    eph_axi_txn t;
    logic [31:0] reason;
    int unsigned rd_before;
    int unsigned refresh_before;
    longint start;

    set_watchdog(30_000);
    pw_bring_up(0, 0);
    lf_staged = cfg_timing;

    // Changed sets every 80 cycles from the end of init hold the bus, so the block can neither pay nor pull in
    // a round, until a tick leaves one owed. Each hold outlasts its 80 cycles by about 108.
    start = cycle;
    while (!lf_owed() && cycle - start < 4000) begin
      longint next = cycle + 80;
      lf_load(lf_toggled(reset_set), 0, "changed set while no round is owed", reason);
      if (reason != ErrNone) break;
      while (cycle < next && !lf_owed()) @(posedge clk);
    end
    tb_check(lf_owed(), "no round owed after 4000 cycles of changed sets");
    $display("%s: %0d changed sets accepted before the tick at clock %0d, debt %0d %0d %0d %0d", test_name,
             lf_accepted_changed, u_phy.u_device.last_tick, u_phy.u_device.debt[0], u_phy.u_device.debt[1],
             u_phy.u_device.debt[2], u_phy.u_device.debt[3]);
    refresh_before = u_phy.u_device.count_refab + u_phy.u_device.count_refsb;
    wait_cycles(int'(LfBefore));
    lf_neighbours("round owed");
    tb_check(lf_owed() && u_phy.u_device.count_refab + u_phy.u_device.count_refsb == refresh_before,
             "the round was paid before the loads with a round owed ended");

    lf_wait_clear("round owed");
    lf_expect(lf_toggled(reset_set), "changed set once the round is paid", ErrNone);

    // a read behind the hold of that load
    rd_before = u_phy.u_device.count_rd;
    lf_queued_read(60, t);
    lf_neighbours("read queued behind a hold");
    tb_check(u_phy.u_device.count_rd == rd_before && !lf_owed(),
             "the read left the queue, or a round fell owed, before the loads behind a hold ended");
    lf_finish_read(t, "read queued behind a hold");
    lf_wait_clear("read behind a hold");
    lf_expect(lf_toggled(reset_set), "changed set once the read behind a hold is served", ErrNone);

    // a read that arrives while a PHY update holds the scheduler
    lf_wait_clear("hold before the update");
    rd_before = u_phy.u_device.count_rd;
    hold_scheduler();
    lf_queued_read(61, t);
    lf_neighbours("read queued in a PHY update");
    tb_check(u_phy.u_device.count_rd == rd_before && !lf_owed(),
             "the read left the queue, or a round fell owed, before the loads in the update ended");
    release_scheduler();
    lf_finish_read(t, "read queued in a PHY update");
    lf_wait_clear("read in a PHY update");
    lf_expect(lf_toggled(reset_set), "changed set once the read of the update is served", ErrNone);

    wait_quiet(400);
    $display("%s: %0d loads accepted (%0d changed), %0d refused (%0d with a read, %0d with a round owed), device max debt %0d",
             test_name, lf_accepted, lf_accepted_changed, lf_refused, lf_refused_read, lf_refused_owed,
             u_phy.u_device.max_debt);
  endtask

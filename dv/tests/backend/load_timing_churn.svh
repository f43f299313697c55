  // LOAD_TIMING of changed sets in quick succession on an idle block
  localparam int LcLoads = 48;
  localparam int LcRows = 8;

  int unsigned lc_reads = 0;
  int unsigned lc_over_bound = 0;
  longint lc_latency_max = 0;
  longint lc_bound = 0;

  // A read that arrives after an accepted changed set waits for its hold, which ends up to tXS + 3 clocks
  // after cycle A + 4 (LOAD_TIMING). At most one round can then be owed, paid with a PREab and a REFab ahead
  // of the read's ACT and RD. The last 24 cycles are the pipeline allowance of the power-state read bounds.
  function automatic longint lc_read_bound(input eph_timing_t a, input eph_timing_t b);
    int hold = (a.txs > b.txs ? int'(a.txs) : int'(b.txs)) + 3;
    int trp = a.trp > b.trp ? int'(a.trp) : int'(b.trp);
    int trfc = a.trfc > b.trfc ? int'(a.trfc) : int'(b.trfc);
    int trcd = a.trcd > b.trcd ? int'(a.trcd) : int'(b.trcd);
    int tcl = a.tcl > b.tcl ? int'(a.tcl) : int'(b.tcl);
    int bound = 4 + pw_cycles(hold) + pw_cycles(trp + trfc + trcd + tcl + 8) + 24;
    return longint'(bound);
  endfunction

  task automatic lc_read(input eph_burst_addr_t b);
    eph_axi_txn t = u_axi.new_read($urandom_range(15), byte_of(b), 1);
    longint latency;
    u_axi.start_read(t);
    wait_done(t, 20_000);
    if (!t.done) return;
    check_read_line(t, be_expected(b), "read between loads");
    latency = t.first_data_cycle - t.accept_cycle;
    if (latency > lc_latency_max) lc_latency_max = latency;
    if (latency > lc_bound) begin
      lc_over_bound++;
      if (lc_over_bound <= 10)
        tb_error($sformatf("read at 0x%09x accepted in cycle %0d: first R beat after %0d cycles, bound %0d", t.addr,
                           t.accept_cycle, latency, lc_bound));
    end
    lc_reads++;
  endtask

  // longest stretch without a DFI command from clock from_t on, in clocks
  function automatic longint lc_longest_gap(input longint from_t, output longint gap_start);
    longint last = from_t;
    longint longest = 0;
    gap_start = from_t;
    foreach (u_phy.u_device.log[i]) begin
      longint t = u_phy.u_device.log[i].t;
      if (t < from_t) continue;
      if (t - last > longest) begin
        longest = t - last;
        gap_start = last;
      end
      last = t;
    end
    return longest;
  endfunction

  // Every period the staging registers are written, alternately with the reset set and the short set, and
  // LOAD_TIMING follows; a refused load is retried at the next period with the same set. A host read follows
  // every second attempt, accepted or not.
  task automatic lc_churn(input int period_min, input int period_max);
    eph_timing_t reset_set = cfg_timing;
    eph_timing_t short_set = lf_short_set(cfg_timing);
    eph_axi_txn t;
    logic [31:0] reason;
    logic [31:0] postponed;
    longint init_end;
    longint gap;
    longint gap_start;
    int limit;
    int floor;

    set_watchdog(80_000);
    pw_bring_up(0, 0);
    init_end = u_phy.u_device.init_prev_t + longint'(u_phy.u_device.init_prev_wait);
    limit = int'(cfg_policy.refresh_limit);
    lf_staged = cfg_timing;
    lf_staged_limit = cfg_policy.refresh_limit;
    lc_bound = lc_read_bound(reset_set, short_set);

    for (int i = 0; i < LcLoads; i++) begin
      longint next = cycle + longint'($urandom_range(period_min, period_max));
      eph_timing_t set = cfg_timing.trcd == reset_set.trcd ? short_set : reset_set;
      lf_load(set, cfg_policy.refresh_limit, 1, $sformatf("load %0d", i), reason);
      if (i % 2 == 1)
        fork
          lc_read(burst_of($urandom_range(7), $urandom_range(3), 40 + $urandom_range(LcRows - 1),
                           $urandom_range(7), cfg_hash));
        join_none
      while (cycle < next) @(posedge clk);
    end
    wait fork;
    wait_quiet(400);

    u_apb.read_ok(RegRefMaxPostpone, postponed);
    gap = lc_longest_gap(init_end, gap_start);
    $display("%s: periods %0d to %0d, %0d loads accepted, %0d refused (%0d with a read, %0d with a round owed)",
             test_name, period_min, period_max, lf_accepted, lf_refused, lf_refused_read, lf_refused_owed);
    $display("%s: %0d reads, largest latency %0d cycles, bound %0d; device max debt %0d, REF_MAX_POSTPONE %0d, limit %0d",
             test_name, lc_reads, lc_latency_max, lc_bound, u_phy.u_device.max_debt, postponed, limit);
    $display("%s: longest DFI silence after init %0d clocks from clock %0d; device REFab %0d REFsb %0d", test_name,
             gap, gap_start, u_phy.u_device.count_refab, u_phy.u_device.count_refsb);

    // a queued read refuses the loads of at most one bound and an owed round those until it is paid
    floor = LcLoads / 5;
    tb_check(lf_accepted >= floor, $sformatf("%0d of %0d loads accepted, at least %0d expected", lf_accepted,
                                             LcLoads, floor));
    tb_check(lc_reads == LcLoads / 2, $sformatf("%0d of %0d reads returned", lc_reads, LcLoads / 2));
    tb_check(u_phy.u_device.max_debt <= limit, $sformatf("device model debt reached %0d, limit %0d",
                                                         u_phy.u_device.max_debt, limit));
    tb_check(int'(postponed) <= limit, $sformatf("REF_MAX_POSTPONE %0d, limit %0d", postponed, limit));
  endtask

  task automatic test_load_timing_churn();
    lc_churn(177, 177);
  endtask

  task automatic test_load_timing_churn_varied();
    lc_churn(100, 180);
  endtask

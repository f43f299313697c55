  // host traffic while firmware repeats LOAD_TIMING of an unchanged set
  localparam int SsRows = 6;
  localparam longint SsPhaseCycles = 10_000;
  // the load is lighter than the zero-loss load (a host read every 16 cycles beside capture at 1/3
  // burst a cycle), so the host read bound of that load applies
  localparam longint SsReadBound = 1024;
  // the block counts the interval in controller cycles, so a tick may fall a cycle either side
  localparam longint SsTickSlack = 8;

  int ss_line_busy[eph_burst_addr_t];
  int unsigned ss_reads = 0;
  int unsigned ss_writes = 0;
  int unsigned ss_loads = 0;
  int unsigned ss_over_bound = 0;
  longint ss_latency_max = 0;
  bit ss_traffic_on = 0;
  bit ss_write_window = 0;
  int unsigned ss_locked = 0;
  int unsigned ss_changed = 0;

  function automatic eph_burst_addr_t ss_address();
    return burst_of($urandom_range(7), $urandom_range(3), 40 + $urandom_range(SsRows - 1), $urandom_range(7),
                    cfg_hash);
  endfunction

  // reads share a line, a write takes it alone until its B
  task automatic ss_request(input bit write);
    eph_burst_addr_t b;
    eph_axi_txn t;
    int tries = 0;
    do begin
      b = ss_address();
      tries++;
    end while (ss_line_busy.exists(b) && (write || ss_line_busy[b] < 0) && tries < 50);
    if (ss_line_busy.exists(b) && (write || ss_line_busy[b] < 0)) return;

    if (write) begin
      logic [LineBits-1:0] line = random_line();
      ss_line_busy[b] = -1;
      start_line_write($urandom_range(15), b, line, '1, t);
      wait_done(t);
      tb_check(t.bresp == RespOkay, $sformatf("write at 0x%09x got response %0d", t.addr, t.bresp));
      be_image[b] = line;
      ss_writes++;
      ss_line_busy.delete(b);
    end else begin
      longint latency;
      ss_line_busy[b] = ss_line_busy.exists(b) ? ss_line_busy[b] + 1 : 1;
      t = u_axi.new_read($urandom_range(15), byte_of(b), 1);
      u_axi.start_read(t);
      wait_done(t, 20_000);
      if (t.done) begin
        check_read_line(t, be_expected(b), "read");
        latency = t.first_data_cycle - t.accept_cycle;
        if (latency > ss_latency_max) ss_latency_max = latency;
        if (latency > SsReadBound) begin
          ss_over_bound++;
          if (ss_over_bound <= 10)
            tb_error($sformatf("read at 0x%09x accepted in cycle %0d: first R beat after %0d cycles, bound %0d",
                               t.addr, t.accept_cycle, latency, SsReadBound));
        end
        ss_reads++;
      end
      ss_line_busy[b]--;
      if (ss_line_busy[b] == 0) ss_line_busy.delete(b);
    end
  endtask

  // a request every 8 to 24 cycles, one in three a write while writes are let in
  task automatic ss_traffic();
    while (ss_traffic_on) begin
      automatic bit write = ss_write_window && ($urandom_range(2) == 0);
      fork
        ss_request(write);
      join_none
      wait_cycles($urandom_range(8, 24));
    end
    wait fork;
  endtask

  // LOAD_TIMING is refused while a write is queued, so the load waits for WRITES_BUSY to fall
  task automatic ss_load(input string what);
    logic [31:0] reason;
    logic [31:0] state;
    int polls = 0;
    do begin
      do begin
        u_apb.read_ok(RegState, state);
        polls++;
      end while ((state & StateWritesBusy) != 0 && polls < 1000);
      dmc_command(CmdLoadTiming, reason);
      if (reason == ErrLocked) ss_locked++;
    end while (reason == ErrLocked && polls < 1000);
    tb_check(reason == ErrNone, $sformatf("%s: LOAD_TIMING refused, reason %0d", what, reason));
    if (reason == ErrNone) u_phy.u_device.set_timing(cfg_timing, int'(cfg_policy.refresh_limit));
    ss_loads++;
  endtask

  // LOAD_TIMING of the staged set from start to start + cycles, each gap drawn from the range. Writes are let
  // in only after every second load of the first 2,000 cycles, and kept out for the last 40 cycles of its gap.
  // A write that a re-time holds keeps the next load waiting and frees the bus, so the rest of the run has none.
  task automatic ss_repeat(input longint cycles, input int gap_min, input int gap_max, input string what,
                           output longint first_accept);
    longint start = cycle;
    first_accept = -1;
    while (cycle - start < cycles) begin
      longint next = cycle + longint'($urandom_range(gap_min, gap_max));
      ss_load(what);
      if (first_accept < 0) first_accept = pw_cmd_cycle;
      ss_write_window = ss_loads % 2 == 0 && cycle - start < 2000;
      while (cycle < next - 40) @(posedge clk);
      ss_write_window = 0;
      while (cycle < next) @(posedge clk);
    end
  endtask

  // ticks up to DRAM clock t, from the interval start, with the interval count kept across the tREFI change
  function automatic longint ss_ticks(input longint anchor, input longint change, input longint trefi_old,
                                      input longint trefi_new, input longint t);
    longint earlier = (change - anchor) / trefi_old;
    longint last_tick = anchor + earlier * trefi_old;
    if (t < change) return (t - anchor) / trefi_old;
    return earlier + (t - last_tick) / trefi_new;
  endfunction

  task automatic test_load_timing_same_set();
    int trefi_reset;
    int trefi_longer;
    int trfc_reset;
    longint anchor;
    longint change;
    longint finish;
    longint unused;
    longint ticks_low;
    longint ticks_high;
    int unsigned reads_before;
    longint refab;
    longint limit;
    eph_axi_txn t;

    set_watchdog(60_000);
    pw_bring_up(0, 0);
    anchor = u_phy.u_device.init_prev_t + longint'(u_phy.u_device.init_prev_wait);
    trefi_reset = int'(cfg_timing.trefi);
    trfc_reset = int'(cfg_timing.trfc);
    limit = longint'(cfg_policy.refresh_limit);
    trefi_longer = trefi_reset + 8 * $urandom_range(1, 120);
    ss_load("reset set");

    // the unchanged set under traffic
    ss_traffic_on = 1;
    fork
      ss_traffic();
      begin
        ss_repeat(SsPhaseCycles, 100, 170, "unchanged set", unused);
        ss_traffic_on = 0;
      end
    join

    // A longer tREFI is refused while a round is owed, and under this traffic one is owed throughout, so the
    // traffic stops until it is taken. The set is then repeated, unchanged, under traffic again.
    begin
      eph_timing_t set = cfg_timing;
      logic [31:0] reason;
      longint start = cycle;
      set.trefi = 16'(trefi_longer);
      lf_staged = cfg_timing;
      lf_staged_limit = cfg_policy.refresh_limit;
      lf_wait_clear("longer tREFI");
      do lf_load(set, cfg_policy.refresh_limit, 0, "longer tREFI", reason);
      while (reason == ErrLocked && cycle - start < 6000);
      tb_check(reason == ErrNone, $sformatf("longer tREFI refused with code %0d", reason));
      change = pw_cmd_cycle;
      ss_loads++;
    end
    ss_traffic_on = 1;
    fork
      ss_traffic();
      begin
        ss_repeat(SsPhaseCycles, 100, 170, "tREFI-only set", unused);
        ss_traffic_on = 0;
        finish = 4 * cycle;
      end
    join
    wait_quiet(50);

    // rounds paid against ticks at the last load, per bank index
    ticks_low = ss_ticks(anchor, 4 * change, trefi_reset, trefi_longer, finish - SsTickSlack);
    ticks_high = ss_ticks(anchor, 4 * change, trefi_reset, trefi_longer, finish + SsTickSlack);
    refab = count_commands(anchor, finish, CmdRefab, -1, -1);
    for (int k = 0; k < BanksPerGroup; k++) begin
      longint paid = refab + count_commands(anchor, finish, CmdRefsb, -1, k);
      $display("%s: bank index %0d paid %0d rounds, %0d to %0d ticks", test_name, k, paid, ticks_low, ticks_high);
      tb_check(paid >= ticks_low - limit && paid <= ticks_high + limit,
               $sformatf("bank index %0d: %0d rounds paid over %0d to %0d tREFI ticks, limit %0d", k, paid,
                         ticks_low, ticks_high, limit));
    end
    $display("%s: %0d LOAD_TIMING (%0d refused while writes were queued), %0d reads, %0d writes, largest read latency %0d cycles, device max debt %0d",
             test_name, ss_loads, ss_locked, ss_reads, ss_writes, ss_latency_max, u_phy.u_device.max_debt);
    tb_check(ss_reads > 500, $sformatf("only %0d reads completed", ss_reads));

    // A changed set every 170 cycles is refused while a read is queued or a round is owed, so within each period
    // it is written again until it is taken or the period ends. Under this traffic a round is owed nearly
    // throughout, so few or none are taken. A read that arrives during a hold is served after it, so the read
    // bound holds here too. The device model timed the interval of the tREFI change with the old value, so its
    // account now runs ahead of the block's and the refusal checks leave the owed round out.
    begin
      longint start = cycle;
      int owed;
      do begin
        @(posedge clk);
        owed = 0;
        foreach (u_phy.u_device.debt[k]) if (u_phy.u_device.debt[k] > owed) owed = u_phy.u_device.debt[k];
      end while (owed > 1 && cycle - start < 4000);
      $display("%s: changed set from cycle %0d, %0d rounds owed", test_name, cycle, owed);
    end
    ss_latency_max = 0;
    reads_before = ss_reads;
    lf_staged = cfg_timing;
    lf_staged_limit = cfg_policy.refresh_limit;
    lf_account_exact = 0;
    ss_traffic_on = 1;
    fork
      ss_traffic();
      begin
        for (int i = 0; i < 8; i++) begin
          longint next = cycle + 170;
          eph_timing_t set = cfg_timing;
          logic [31:0] reason;
          set.trfc = 10'(int'(cfg_timing.trfc) == trfc_reset ? trfc_reset + 16 : trfc_reset);
          do lf_load(set, cfg_policy.refresh_limit, 0, "changed tRFC", reason);
          while (reason != ErrNone && cycle < next - 8);
          if (reason == ErrNone) ss_changed++;
          while (cycle < next) @(posedge clk);
        end
        ss_traffic_on = 0;
      end
    join
    wait_quiet(50);
    $display("%s: changed set, %0d of 8 taken after %0d refusals, %0d reads, largest read latency %0d cycles",
             test_name, ss_changed, lf_refused, ss_reads - reads_before, ss_latency_max);

    // the bus still serves a lone read
    t = u_axi.new_read(0, byte_of(ss_address()), 1);
    u_axi.start_read(t);
    wait_done(t, 2000);
    if (t.done) check_read_line(t, be_expected(t.addr[AddrWidth-1:6]), "read after the loads");
  endtask

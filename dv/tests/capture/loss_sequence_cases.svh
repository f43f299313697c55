  // mode switches by their exit, and urgent REFsb requests of capture's index with what stood then
  typedef struct {
    longint cycle;
    int index;
    int debt;
    longint backlog;
    longint w5_switch;
    longint w5_return;
    bit in_w5;
    longint r3_switch;
    longint r3_after;
    longint seen;
    longint backlog_max;
    int stall_max;
    int fill_max;
  } ls_request_t;

  localparam int LsWatch = 400;
  localparam int LsCutWindow = 200;
  localparam int LateAge = 866;
  localparam int LateLead = 64;

  // four reads to four rows of one bank, sent as a W5 phase is steered
  eph_axi_txn chain_reads[$];

  // a W5 switch or an R3 cut while the REFsb of capture's index is owed at refresh_limit - 1 or more and the
  // round lacks only that index, with the own-index state that then raised the REFsb
  typedef struct {
    longint cycle;
    bit r3;
    int index;
    int debt;
    eph_sched_pkg::eph_own_state_e state;
    longint request;
    eph_sched_pkg::eph_own_state_e raised_by;
  } ls_case_t;

  ls_case_t ls_cases[$];
  eph_sched_pkg::eph_own_state_e ls_own_before = eph_sched_pkg::OwnWait;
  eph_sched_pkg::eph_own_state_e ls_busy_from = eph_sched_pkg::OwnWait;
  longint ls_busy_cycle = -1;

  ls_request_t ls_requests[$];
  rs_window_t ls_w5_phases[$];
  longint ls_w5_switch = -1;
  longint ls_w5_return = -1;
  longint ls_r3_switch = -1;
  longint ls_last_limit = -1;
  longint ls_p1_count = 0;
  int ls_w5_count = 0;
  int ls_r3_count = 0;
  bit ls_in_w5 = 0;
  bit ls_ref_before = 0;
  eph_ref_req_t ls_req_before;

  // by the device model's debts: capture's index owes limit - 1 or more, and every other index less
  function automatic bit ls_owed();
    int debt;
    if (capture_index < 0) return 0;
    debt = u_phy.u_device.debt[capture_index];
    if (debt < int'(cfg_policy.refresh_limit) - 1) return 0;
    for (int k = 0; k < 4; k++)
      if (k != capture_index && u_phy.u_device.debt[k] >= debt) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (probe_mode != probe_mode_next && ls_owed() &&
          (probe_exit == eph_sched_pkg::ExitW5 ||
           (probe_exit == eph_sched_pkg::ExitR3 && probe_mode == eph_sched_pkg::ModeRead &&
            probe_mode_next == eph_sched_pkg::ModeWrite)))
        ls_cases.push_back('{cycle, probe_exit == eph_sched_pkg::ExitR3, capture_index,
                             u_phy.u_device.debt[capture_index], probe_own_state,
                             probe_own_state == eph_sched_pkg::OwnBusy ? ls_busy_cycle : -1,
                             probe_own_state == eph_sched_pkg::OwnBusy ? ls_busy_from : eph_sched_pkg::OwnWait});
      // a case whose index capture leaves before the REFsb is not the own-index state's any more
      foreach (ls_cases[i])
        if (ls_cases[i].request == -1 && ls_cases[i].index != capture_index) ls_cases[i].request = -2;
      if (probe_own_state == eph_sched_pkg::OwnBusy && ls_own_before != eph_sched_pkg::OwnBusy) begin
        ls_busy_from = ls_own_before;
        ls_busy_cycle = cycle;
        foreach (ls_cases[i])
          if (ls_cases[i].request == -1) begin
            ls_cases[i].request = cycle;
            ls_cases[i].raised_by = ls_own_before;
          end
      end
      ls_own_before = probe_own_state;

      if (probe_mode != probe_mode_next) begin
        if (probe_exit == eph_sched_pkg::ExitW5) begin
          ls_w5_phases.push_back('{cycle, -1});
          ls_w5_switch = cycle;
          ls_w5_count++;
          ls_in_w5 = 1;
        end
        if (probe_exit == eph_sched_pkg::ExitP1) ls_p1_count++;
        if (probe_mode == eph_sched_pkg::ModeRead && probe_mode_next == eph_sched_pkg::ModeWrite) begin
          if (ls_in_w5) begin
            ls_w5_return = cycle;
            ls_w5_phases[$].stop = cycle;
          end
          ls_in_w5 = 0;
          if (probe_exit == eph_sched_pkg::ExitR3) begin
            ls_r3_switch = cycle;
            ls_r3_count++;
            foreach (ls_requests[i])
              if (ls_requests[i].r3_after < 0 && cycle - ls_requests[i].cycle <= LsCutWindow)
                ls_requests[i].r3_after = cycle;
          end
        end
      end

      if (probe_ref_valid && !probe_ref_req.all && probe_ref_req.urgent &&
          int'(probe_ref_req.index) == capture_index && (!ls_ref_before || probe_ref_req != ls_req_before)) begin
        if (u_phy.u_device.debt[probe_ref_req.index] >= int'(cfg_policy.refresh_limit)) ls_last_limit = cycle;

        // the fullest FIFO is counted again from each request
        lane_fill_max = 0;
        ls_requests.push_back('{cycle, capture_index, u_phy.u_device.debt[probe_ref_req.index], rs_backlog(),
                                ls_w5_switch, ls_w5_return, ls_in_w5, ls_r3_switch, -1, -1, rs_backlog(), merger_stall_run,
                                0});
      end
      ls_ref_before = probe_ref_valid;
      ls_req_before = probe_ref_req;

      // what each request is followed by, until the refresh and its backlog are long gone
      foreach (ls_requests[i]) begin
        if (cycle - ls_requests[i].cycle > LsWatch) continue;
        if (rs_backlog() > ls_requests[i].backlog_max) ls_requests[i].backlog_max = rs_backlog();
        if (merger_stall_run > ls_requests[i].stall_max) ls_requests[i].stall_max = merger_stall_run;
        if (lane_fill_max > ls_requests[i].fill_max) ls_requests[i].fill_max = lane_fill_max;
        if (ls_requests[i].seen < 0)
          for (int p = 0; p < DfiPhases; p++)
            if (eph_cmd_e'(dut_cmd[p]) == CmdRefsb && int'(dut_bank[p]) == ls_requests[i].index)
              ls_requests[i].seen = cycle;
      end
    end
  end

  // the controller's next refresh interval boundary, from the device model's own count
  function automatic longint ls_next_tick(input longint after);
    longint tick = u_phy.u_device.next_tick / 4;
    longint period = longint'(cfg_timing.trefi) / 4;
    while (tick <= after) tick += period;
    return tick;
  endfunction

  // By the device model's debts, whether the next boundary brings the REFsb of capture's index to target,
  // with the indices in others still missing from the round as well and every other index refreshed. Capture must stay in the index until then, at 24 cycles a column.
  function automatic bit ls_capture_due(input int others, input int target, output longint tick,
                                        output int missing);
    int found = 0;
    tick = ls_next_tick(cycle);
    missing = -1;
    if (capture_index < 0 || u_phy.u_device.debt[capture_index] != target - 1) return 0;
    if ((63 - rs_capture_col) * 24 < tick - cycle + 200) return 0;
    for (int k = 0; k < 4; k++) begin
      if (k == capture_index) continue;
      if (u_phy.u_device.debt[k] >= target - 1) begin
        found++;
        missing = k;
      end
    end
    return found == others;
  endfunction

  function automatic bit ls_at_limit(input ls_request_t q);
    return q.debt >= int'(cfg_policy.refresh_limit);
  endfunction

  // requested within 64 cycles after an R3 cut, or in a read phase that R3 cuts within LsCutWindow cycles
  function automatic bit ls_around_r3(input ls_request_t q);
    if (q.seen < 0) return 0;
    return (q.r3_switch >= 0 && q.cycle - q.r3_switch <= 64) || q.r3_after >= 0;
  endfunction

  // requested in a W5 phase, or within 32 cycles of its return to Write, and placed
  function automatic bit ls_after_w5(input ls_request_t q);
    if (q.w5_switch < 0 || q.seen < 0) return 0;
    return q.in_w5 || (q.w5_return >= q.w5_switch && q.cycle <= q.w5_return + 32);
  endfunction

  // the cases since first, each with the state that raised its REFsb, and the count of those of one kind
  function automatic int ls_count_cases(input string label, input int first, input bit r3, inout int by_state[8]);
    int count = 0;
    for (int i = first; i < ls_cases.size(); i++) begin
      ls_case_t c = ls_cases[i];
      if (c.request == -2)
        $display("%s: %0s at %0d with capture's index %0d owing %0d rounds in %0s, left by capture before its REFsb",
                 label, c.r3 ? "R3 cut" : "W5 switch", c.cycle, c.index, c.debt, c.state.name());
      else
        $display("%s: %0s at %0d with capture's index %0d owing %0d rounds in %0s, its REFsb requested at %0d from %0s",
                 label, c.r3 ? "R3 cut" : "W5 switch", c.cycle, c.index, c.debt, c.state.name(), c.request,
                 c.request < 0 ? "none" : c.raised_by.name());
      if (c.r3 != r3) continue;
      count++;
      if (c.request >= 0) by_state[c.raised_by]++;
    end
    return count;
  endfunction

  function automatic string ls_states(input int by_state[8]);
    return $sformatf("Early %0d, Window %0d, Forced %0d", by_state[eph_sched_pkg::OwnEarly],
                     by_state[eph_sched_pkg::OwnWindow], by_state[eph_sched_pkg::OwnForced]);
  endfunction

  task automatic ls_print_request(input string label, input ls_request_t q);
    $display("%s: REFsb of capture's index %0d requested urgent in cycle %0d (device debt %0d), last W5 %0d, last R3 %0d, next R3 %0d, on the DFI at %0d, backlog %0d then and up to %0d bursts, merger stall up to %0d cycles, fullest stream FIFO %0d records",
             label, q.index, q.cycle, q.debt, q.w5_switch, q.r3_switch, q.r3_after, q.seen, q.backlog, q.backlog_max,
             q.stall_max, q.fill_max);
  endtask

  // every read over the limit with its terms
  task automatic ls_print_misses(input string label);
    eph_axi_txn slow[$];
    foreach (rs_reads[i])
      if (rs_reads[i].first_data_cycle - rs_reads[i].accept_cycle > LatencyLimit) slow.push_back(rs_reads[i]);
    if (slow.size() != 0) rs_print_slowest($sformatf("%s: over the limit", label), slow, slow.size());
    rs_print_slowest(label, rs_reads, 3);
  endtask

  // reads of the request's index that had waited LateLead cycles short of LateAge when it came, and issued
  // after it
  function automatic int ls_late_reads(input ls_request_t q);
    int count = 0;
    foreach (rs_reads[i]) begin
      longint rd;
      if (rs_reads[i].accept_cycle < 0 || rs_index_of(rs_reads[i]) != q.index) continue;
      if (q.cycle - rs_reads[i].accept_cycle < LateAge - LateLead) continue;
      rd = rs_rd_of(rs_reads[i]);
      if (rd > q.cycle) count++;
    end
    return count;
  endfunction

  // the zero-loss streams with one at skew 512 and the zero-loss host load, with a read_headroom that no
  // stream FIFO has under that skew, so that no ordinary phase is admitted. A PHY update of the zero-loss
  // model leaves a backlog that keeps writes pending, and the host reads pause from its request until its
  // phase is formed and they resume so that W5 comes just before the refresh interval boundary at which the
  // REFsb of capture's index next reaches refresh_limit.
  task automatic ls_late_phase(input string label, input bit own_index, input bit chain = 0);
    localparam int Trials = 6;
    localparam int UpdateDelay = 150;
    // W5 came about 1,090 cycles after the reads resumed on seed 1, later than LateAge because the first
    // reads after the update's phase still find the write queue empty for a moment and go by W3 or W4
    localparam int LateResume = 1090;
    localparam longint Span = 90_000;
    int met = 0;
    int trials = 0;
    int seen_urgent = 0;
    longint worst;
    longint start;
    logic [31:0] word;
    int first_case = ls_cases.size();
    int cases;
    int by_state[8] = '{default: 0};

    set_watchdog(400_000);
    cfg_policy.read_headroom = 7'd64;
    capture_load_start($urandom_range(CFG.num_streams - 1));
    rs_background();
    wait_cycles(2000);
    start = cycle;

    while (trials < Trials && cycle - start < Span) begin
      int lead = 20 + 20 * (trials % 4);
      longint tick;
      longint request;
      longint resume;
      longint formed = -1;
      int w5_before;
      int first;

      // once the debt stands at the limit, the REFsb of capture's index reaches it every fourth boundary
      while (ls_last_limit < 0) @(posedge clk);
      tick = ls_last_limit - 1;
      do tick += 4 * (longint'(cfg_timing.trefi) / 4);
      while (tick - LateResume - lead - UpdateDelay - 16 < cycle);
      resume = tick - LateResume - lead;
      request = resume - UpdateDelay;
      trials++;

      // chains of three rows in every bank of capture's index make the update's own phase long, so that
      // its stop leaves writes pending until the reads that follow it turn late
      while (cycle < request - 16) @(posedge clk);
      first = ls_requests.size();
      rs_background_paused = 1;
      for (int i = 0; i < 3 * BankGroups; i++) begin
        eph_axi_txn t;
        rs_read(i % BankGroups, capture_index, 64 + 200 * trials + i / BankGroups, $urandom_range(63), t);
      end
      while (cycle < request) @(posedge clk);
      fork
        phy_update(RsUpdateHold, int'(cfg_policy.phyupd_limit));
        begin
          while (!dfi_phyupd_req) @(posedge clk);
          while (probe_update_step < 2 && probe_update_prepare) @(posedge clk);
          formed = cycle;
          while (cycle < resume) @(posedge clk);
          rs_background_index = capture_index;
          if (own_index) rs_background_index_reads = 1 << 30;
          rs_background_paused = 0;

          // the reads of the first moments after the resume still go by W3 or W4, so the chain is sent where
          // the late read of W5 comes from
          if (chain) wait_cycles(LateResume - LateAge - 8);
          if (chain) begin
            chain_reads.delete();
            for (int i = 0; i < 4; i++) begin
              eph_axi_txn t;
              rs_read(0, (capture_index + 2) % 4, 64 + 200 * trials + 50 + i, $urandom_range(63), t);
              chain_reads.push_back(t);
            end
          end
        end
      join
      w5_before = ls_w5_count;
      while (ls_w5_count == w5_before && cycle < tick + 400) @(posedge clk);
      while (ls_in_w5) @(posedge clk);
      rs_background_index_reads = 0;
      wait_cycles(LsWatch);

      // the fourth read of the chain, left out of a W5 batch by the chain limit
      if (chain) begin
        int terms[TermCount];
        longint rd;
        longint left_out = -1;
        cap_wait_all(chain_reads);
        rs_terms(chain_reads[3], terms, rd);
        foreach (ls_w5_phases[i])
          if (ls_w5_phases[i].start > chain_reads[3].accept_cycle && ls_w5_phases[i].stop >= 0 &&
              ls_w5_phases[i].stop < rd && left_out < 0)
            left_out = ls_w5_phases[i].start;
        if (left_out >= 0) met++;
        $display("%s: trial %0d: fourth chain read AR %0d, RD %0d, latency %0d (wait %0d, refresh %0d, Prep %0d, Read %0d, update %0d), left out of the W5 phase of %0d at age %0d",
                 label, trials - 1, chain_reads[3].accept_cycle, rd,
                 chain_reads[3].first_data_cycle - chain_reads[3].accept_cycle, terms[TermWait], terms[TermRefresh],
                 terms[TermPrep], terms[TermRead], terms[TermUpdate], left_out,
                 left_out < 0 ? 0 : left_out - chain_reads[3].accept_cycle);
      end

      for (int i = first; i < ls_requests.size() && !chain; i++) begin
        ls_request_t q = ls_requests[i];
        ls_print_request($sformatf("%s: trial %0d", label, trials - 1), q);
        if (!ls_at_limit(q)) continue;
        seen_urgent++;
        if (ls_after_w5(q) && (!own_index || ls_late_reads(q) != 0)) met++;
      end
      $display("%s: trial %0d: update at %0d, its phase formed at %0d, reads resumed at %0d, boundary at %0d, last W5 at %0d, %0d W5 phases so far",
               label, trials - 1, request, formed, resume, tick, ls_w5_switch, ls_w5_count);
    end

    rs_finish(label, worst);
    ls_print_misses(label);
    u_apb.read_ok(RegRefMaxPostpone, word);
    cases = ls_count_cases(label, first_case, 0, by_state);
    $display("%s: %0d W5 phases while capture's index owed refresh_limit - 1 or more with the round lacking only it, their REFsb raised from %s",
             label, cases, ls_states(by_state));
    if (chain) begin
      $display("%s: %0d trials, %0d W5 phases, %0d P1, a fourth chain read left out of a W5 batch in %0d trials, largest postponement %0d",
               label, trials, ls_w5_count, ls_p1_count, met, word);
      cap_expect(met >= 1, $sformatf("no fourth chain read was left out of a W5 batch in %0d trials", trials));
    end else begin
      $display("%s: %0d trials, %0d W5 phases, %0d P1, %0d urgent REFsb of capture's index at the limit, %0d of them in or right after a W5 phase%s, largest postponement %0d",
               label, trials, ls_w5_count, ls_p1_count, seen_urgent, met,
               own_index ? string'(" with a late read of that index waiting") : string'(""), word);
      if (own_index)
        cap_expect(met >= 1, $sformatf("no urgent REFsb of capture's index at the limit met a W5 phase with a late read of the index in %0d trials",
                                       trials));
      else begin
        $display("%s: the earlier case, an urgent REFsb at the limit meeting a W5 phase, %0s", label,
                 met != 0 ? "occurred" : "did not occur");
        cap_expect(cases >= 1, $sformatf("no W5 phase came while capture's index owed refresh_limit - 1 with the round lacking only it, in %0d trials",
                                         trials));
      end
    end
  endtask

  task automatic test_late_phase_capture_refresh();
    ls_late_phase("late_phase_capture_refresh", 0);
  endtask

  // the same, with every host read from the resume until W5 sent to capture's index, so that the late reads
  // meet the REFsb of their own index at the limit. With eight banks to the index many of them are also
  // held by the chain limit.
  task automatic test_late_read_index_refresh();
    ls_late_phase("late_read_index_refresh", 1);
  endtask

  // the same, with four reads to four rows of one bank of another index sent where the late read of the W5
  // phase comes from, so that the fourth is left out of its batch by the chain limit after an update
  task automatic test_late_read_chain_limit();
    ls_late_phase("late_read_chain_limit", 0, 1);
  endtask

  // the same streams under the zero-loss host load and the reset register values. At a boundary that brings
  // capture's index to refresh_limit - 1 with the rest of the round refreshed, a PHY update of the zero-loss
  // model is requested 300 to 600 cycles ahead, and chains of four rows in every bank of another index are
  // sent so that their phase runs past its cost at the boundary, where R3 cuts it. An update ended long
  // before the chains are sent leaves room for the early REFsb of capture's index, which then pays the
  // index before the boundary, so the update's lead is stepped down toward the chains.
  task automatic test_cut_phase_capture_refresh();
    localparam int Trials = 8;
    localparam longint Span = 90_000;
    int met = 0;
    int trials = 0;
    int seen_urgent = 0;
    longint worst;
    longint start;
    logic [31:0] word;
    int first_case = ls_cases.size();
    int cases;
    int by_state[8] = '{default: 0};

    set_watchdog(400_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    rs_background();
    wait_cycles(2000);
    start = cycle;

    while (trials < Trials && cycle - start < Span) begin
      int lead = 90 + 15 * (trials % 4);
      int update_lead = 600 - 100 * ((trials + trials / 4) % 4);
      longint tick;
      longint request;
      int other;
      int r3_before;
      int first = ls_requests.size();
      eph_axi_txn batch[$];

      wait_cycles(16);
      if (!ls_capture_due(0, int'(cfg_policy.refresh_limit) - 1, tick, other)) continue;
      other = (capture_index + 1 + trials % 3) % 4;
      request = tick - lead - update_lead;
      if (request < cycle) continue;
      trials++;

      // the update's stop leaves a backlog that the batch's phase is admitted against just before the
      // boundary, with no phase in between
      while (cycle < request) @(posedge clk);
      fork
        phy_update(RsUpdateHold, int'(cfg_policy.phyupd_limit));
        begin
          while (!dfi_phyupd_req) @(posedge clk);
          while (probe_update_step < 2 && probe_update_prepare) @(posedge clk);
          rs_background_paused = 1;
        end
      join
      while (cycle < tick - lead) @(posedge clk);
      r3_before = ls_r3_count;
      for (int i = 0; i < CFG.rq_depth; i++) begin
        eph_axi_txn t;
        rs_read(i % 8, other, 64 + 100 * trials + i / 8, $urandom_range(63), t);
        batch.push_back(t);
      end
      rs_background_paused = 0;
      cap_wait_all(batch);
      wait_cycles(LsWatch);

      for (int i = first; i < ls_requests.size(); i++) begin
        ls_request_t q = ls_requests[i];
        ls_print_request($sformatf("cut_phase_capture_refresh: trial %0d", trials - 1), q);
        if (!ls_at_limit(q)) continue;
        seen_urgent++;
        if (ls_around_r3(q)) met++;
      end
      $display("cut_phase_capture_refresh: trial %0d: update requested at %0d, %0d reads to index %0d sent %0d cycles before the boundary at %0d, %0d R3 cuts since, last at %0d",
               trials - 1, request, batch.size(), other, lead, tick, ls_r3_count - r3_before, ls_r3_switch);
    end

    rs_finish("cut_phase_capture_refresh", worst);
    ls_print_misses("cut_phase_capture_refresh");
    u_apb.read_ok(RegRefMaxPostpone, word);
    $display("cut_phase_capture_refresh: %0d trials, %0d R3 cuts, %0d urgent REFsb of capture's index at the limit, %0d of them in a phase that R3 cut or within 64 cycles after the cut, largest postponement %0d",
             trials, ls_r3_count, seen_urgent, met, word);
    cases = ls_count_cases("cut_phase_capture_refresh", first_case, 1, by_state);
    $display("cut_phase_capture_refresh: %0d R3 cuts while capture's index owed refresh_limit - 1 or more with the round lacking only it, their REFsb raised from %s",
             cases, ls_states(by_state));
    $display("cut_phase_capture_refresh: the earlier case, an urgent REFsb at the limit meeting an R3 cut, %0s",
             met != 0 ? "occurred" : "did not occur");
    cap_expect(cases >= 1, $sformatf("no R3 cut came while capture's index owed refresh_limit - 1 with the round lacking only it, in %0d trials",
                                     trials));
  endtask

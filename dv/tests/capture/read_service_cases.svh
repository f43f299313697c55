  // host reads of the read service cases, all outside the trace buffer's rows
  localparam int RsUpdateHold = 128;

  eph_axi_txn rs_reads[$];
  bit rs_background_on = 0;
  bit rs_background_paused = 0;
  int rs_background_index = -1;
  int rs_background_index_reads = 0;

  task automatic rs_read(input int bg, input int bank, input int row, input int col, output eph_axi_txn t);
    eph_burst_addr_t at = burst_of(bg, bank, row, col, cfg_hash);
    t = u_axi.new_read($urandom_range(15), byte_of(at), 1);
    cap_preset_lines(longint'(at), 1);
    u_axi.start_read(t);
    rs_reads.push_back(t);
  endtask

  // count reads to random lines, one a bank index given, the rest to any index but capture's
  task automatic rs_batch(input int count, input int index, input int index_reads, output eph_axi_txn batch[$]);
    batch.delete();
    for (int i = 0; i < count; i++) begin
      eph_axi_txn t;
      int bank = (i < index_reads) ? index : (capture_index + 1 + $urandom_range(2)) % 4;
      rs_read($urandom_range(7), bank, 64 + $urandom_range(4000), $urandom_range(63), t);
      batch.push_back(t);
    end
  endtask

  // the zero-loss host load: 64 bytes at a random address every 16 cycles
  task automatic rs_background();
    rs_background_on = 1;
    fork
      while (rs_background_on) begin
        eph_axi_txn t;
        // reads to the given index go to each bank group in turn
        if (!rs_background_paused && rs_background_index_reads > 0) begin
          rs_background_index_reads--;
          rs_read(rs_background_index_reads % BankGroups, rs_background_index, 64 + $urandom_range(60000),
                  $urandom_range(63), t);
        end else if (!rs_background_paused)
          rs_read($urandom_range(7), $urandom_range(3), 64 + $urandom_range(60000), $urandom_range(63), t);
        wait_cycles(HostReadInterval);
      end
    join_none
  endtask

  task automatic rs_wait_accepted(input eph_axi_txn batch[$]);
    foreach (batch[i]) while (batch[i].accept_cycle < 0) @(posedge clk);
  endtask

  // waits until every read of a set has its RD on the DFI, and gives the last one
  task automatic rs_wait_rds(input eph_axi_txn batch[$], output longint last_rd);
    bit found[int];
    last_rd = -1;
    while (found.num() < batch.size()) begin
      @(posedge clk);
      foreach (batch[i]) begin
        longint rd;
        if (found.exists(i) || batch[i].accept_cycle < 0) continue;
        rd = rs_rd_of(batch[i]);
        if (rd < 0) continue;
        found[i] = 1;
        if (rd > last_rd) last_rd = rd;
      end
    end
  endtask

  // read phases that carry a set's RDs: how many, and how many RDs they hold in all
  function automatic void rs_phases(input eph_axi_txn batch[$], output int phases, output int rds);
    longint first_rd = -1;
    longint last_rd = -1;
    longint phase_end = -1;
    phases = 0;
    rds = 0;
    foreach (batch[i]) begin
      longint rd = rs_rd_of(batch[i]);
      if (rd >= 0 && (first_rd < 0 || rd < first_rd)) first_rd = rd;
      if (rd > last_rd) last_rd = rd;
    end
    if (first_rd < 0) return;
    for (int i = rs_first_at(rs_rd_cycle, first_rd); i < rs_rd.size() && rs_rd_cycle[i] <= last_rd; i++) begin
      rds++;
      if (rs_rd_cycle[i] > phase_end) begin
        phases++;
        phase_end = rs_phase_end(rs_rd_cycle[i]);
      end
    end
  endfunction

  // first REFsb of an index, or REFab, in [from, to)
  function automatic longint rs_refresh_between(input longint from, input longint to, input int index);
    foreach (rs_refresh[i])
      if (rs_refresh[i].cycle >= from && rs_refresh[i].cycle < to &&
          (rs_refresh[i].all_banks || rs_refresh[i].bank == index))
        return rs_refresh[i].cycle;
    return -1;
  endfunction

  // the idle check of a read that meets a refresh: one tRP + tRFCsb + tRCD of DFI idle at most, and no
  // longer run
  function automatic void rs_check_idle(input string what, input longint from, input longint to);
    longint longest;
    longint total;
    int allowed = (cfg_timing.trp + cfg_timing.trfcsb + cfg_timing.trcd + 3) / 4;
    rs_idle(from, to, longest, total);
    cap_expect(total <= allowed, $sformatf("%s: DFI idle %0d cycles in runs over %0d while the read waited (longest %0d), limit %0d",
                                           what, total, IdleBound, longest, allowed));
  endfunction

  task automatic rs_wait_dwell(output int left);
    int seen = rs_dwell.size();
    while (rs_dwell.size() <= seen) @(posedge clk);
    left = (rs_dwell.size() > 1) ? rs_dwell[$-1].bank : -1;
  endtask

  // every read back and checked, capture stopped and checked
  task automatic rs_finish(input string label, output longint worst);
    eph_ref_pkg::eph_ref_capture capture;
    rs_background_on = 0;
    cap_wait_all(rs_reads);
    capture_load_stop(capture);
    cap_check_reads(rs_reads);
    worst = rs_check_latency(label, rs_reads);
    $display("%s: %0d records stored, %0d host reads, latency maximum %0d cycles, PHY ack wait maximum %0d cycles",
             label, capture.stored, rs_reads.size(), worst, u_phy.phyupd_wait_max);
  endtask

  // a read to a closed row of the index that capture has just left, whose REFsb is then requested, with a
  // batch made due by count at once
  task automatic test_refresh_requested_read();
    int trials = 8;
    int met = 0;
    int breaches = 0;
    longint worst;
    logic [31:0] postponed;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    wait_cycles(2000);
    for (int trial = 0; trial < trials; trial++) begin
      eph_axi_txn read;
      eph_axi_txn others[$];
      int left;
      int terms[TermCount];
      int own;
      longint rd;
      longint refresh;

      rs_wait_dwell(left);
      rs_read($urandom_range(7), left, 64 + 7 * trial, $urandom_range(63), read);
      rs_batch(int'(cfg_policy.batch_count) - 1, (left + 2) % 4, 0, others);
      while (!read.done) @(posedge clk);
      rs_terms(read, terms, rd);
      refresh = rs_refresh_between(read.accept_cycle, rd < 0 ? cycle : rd, left);
      own = count_commands(4 * read.accept_cycle, 4 * rd, CmdRefsb, -1, left);
      if (refresh >= 0) met++;
      foreach (rs_refresh[i]) begin
        longint requested = rs_request_start(rs_refresh[i].cycle);
        if (rs_refresh[i].cycle <= read.accept_cycle || rs_refresh[i].cycle >= rd || rs_refresh[i].bank != left)
          continue;
        if (rs_in_batch(requested, rs_key_of(read)) ||
            requested - read.accept_cycle >= longint'(cfg_policy.batch_time))
          breaches++;
      end
      $display("refresh_requested_read: trial %0d index %0d: AR %0d, REFsb %0d, %0d REFsb of the index before RD %0d, latency %0d (refresh %0d, Read %0d)",
               trial, left, read.accept_cycle, refresh, own, rd, read.first_data_cycle - read.accept_cycle,
               terms[TermRefresh], terms[TermRead]);
      rs_check_idle($sformatf("trial %0d", trial), read.accept_cycle, rd < 0 ? cycle : rd);
      wait_cycles(200);
    end
    rs_finish("refresh_requested_read", worst);
    cap_expect(met >= 3, $sformatf("only %0d of %0d reads met the REFsb of their index", met, trials));

    // no REFsb of a read's index is requested while the read is due or in the batch, unless a refresh reached
    // the limit
    u_apb.read_ok(RegRefMaxPostpone, postponed);
    cap_expect(breaches == 0 || postponed >= cfg_policy.refresh_limit,
               $sformatf("%0d REFsb requested for the index of a due or batch read, largest postponement %0d", breaches,
                         postponed));
  endtask

  // a batch with reads to capture's index formed just before capture leaves it, so that the index's REFsb
  // falls due while they wait
  task automatic test_refresh_due_in_phase();
    int trials = 8;
    int met = 0;
    int held = 0;
    longint worst;
    logic [31:0] postponed;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    wait_cycles(2000);
    for (int trial = 0; trial < trials; trial++) begin
      eph_axi_txn batch[$];
      eph_axi_txn own[$];
      int index;
      int seen;
      int in_batch = 0;
      longint due = -1;
      longint last_rd = -1;
      longint refresh;
      longint requested;

      while (rs_capture_col != 63) @(posedge clk);
      index = capture_index;
      seen = rs_dwell.size();
      rs_batch(int'(cfg_policy.batch_count), index, 8, batch);
      for (int i = 0; i < 8; i++) own.push_back(batch[i]);
      cap_wait_all(batch);
      foreach (own[i]) if (rs_rd_of(own[i]) > last_rd) last_rd = rs_rd_of(own[i]);
      if (rs_dwell.size() > seen) due = rs_dwell[seen].cycle;
      if (due > batch[0].accept_cycle && due < last_rd) met++;
      refresh = rs_refresh_between(batch[0].accept_cycle, cycle, index);
      requested = rs_request_start(refresh);
      if (refresh >= 0 && refresh < last_rd)
        foreach (own[i]) if (rs_in_batch(requested, rs_key_of(own[i])) && rs_rd_of(own[i]) > refresh) in_batch++;
      if (in_batch > 0) held++;
      $display("refresh_due_in_phase: trial %0d index %0d: AR %0d, capture left the index %0d, last RD to it %0d, its REFsb %0d requested %0d with %0d of its reads in the batch",
               trial, index, batch[0].accept_cycle, due, last_rd, refresh, requested, in_batch);
      rs_check_idle($sformatf("trial %0d", trial), batch[0].accept_cycle, last_rd);
      wait_cycles(200);
    end
    rs_finish("refresh_due_in_phase", worst);

    // a REFsb is not requested for an index that holds a batch read, unless a refresh reached the limit
    u_apb.read_ok(RegRefMaxPostpone, postponed);
    cap_expect(held == 0 || postponed >= cfg_policy.refresh_limit,
               $sformatf("in %0d trials a REFsb was requested for an index holding batch reads that issued after it, largest postponement %0d",
                         held, postponed));
    cap_expect(met >= 3, $sformatf("capture left the batch's index before its reads issued in only %0d of %0d trials",
                                   met, trials));
  endtask

  // a full read queue's phase, then a PHY update of the zero-loss model with a second full read queue
  // arriving after its ack, so that the batch waits with the write queue near full; reads per turnaround
  // reported
  task automatic test_read_phase_near_full();
    int trials = 4;
    int met = 0;
    int phases_all = 0;
    int rds_all = 0;
    longint worst;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    wait_cycles(2000);
    for (int trial = 0; trial < trials; trial++) begin
      eph_axi_txn batch[$];
      longint backlog = 0;
      longint last_rd;
      int phases;
      int rds;
      rs_batch(CFG.rq_depth, 0, 0, batch);
      rs_wait_rds(batch, last_rd);
      while (rs_wr_cycle.size() == 0 || rs_wr_cycle[$] <= last_rd) @(posedge clk);
      fork
        phy_update(RsUpdateHold, int'(cfg_policy.phyupd_limit));
        begin
          while (!dfi_phyupd_ack) @(posedge clk);
          rs_batch(CFG.rq_depth, 0, 0, batch);
        end
      join
      rs_wait_accepted(batch);
      while (rs_rd_of(batch[0]) < 0) begin
        if (rs_backlog() > backlog) backlog = rs_backlog();
        @(posedge clk);
      end
      cap_wait_all(batch);
      rs_phases(batch, phases, rds);
      phases_all += phases;
      rds_all += rds;
      if (backlog >= CFG.wq_depth - 8) met++;
      $display("read_phase_near_full: trial %0d: capture backlog up to %0d bursts before the first RD, %0d RDs in %0d read phases, %.1f reads per turnaround",
               trial, backlog, rds, phases, real'(rds) / real'(phases));
      wait_cycles(3000);
    end
    rs_finish("read_phase_near_full", worst);
    $display("read_phase_near_full: %.1f reads per turnaround over %0d phases", real'(rds_all) / real'(phases_all),
             phases_all);
    cap_expect(met >= trials / 2, $sformatf("the backlog reached %0d bursts in only %0d of %0d trials",
                                            CFG.wq_depth - 8, met, trials));
    cap_expect(rds_all >= 4 * phases_all, $sformatf("%0d RDs in %0d read phases, under four a turnaround", rds_all,
                                                    phases_all));
  endtask

  // the PHY update of the zero-loss model requested as a full read queue's phase ends, with a read accepted
  // at the same moment, under the zero-loss host load
  task automatic test_update_after_full_phase();
    int trials = 4;
    int met = 0;
    longint worst;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    rs_background();
    wait_cycles(2000);
    for (int trial = 0; trial < trials; trial++) begin
      eph_axi_txn batch[$];
      eph_axi_txn late;
      longint last_rd;
      longint request;
      int phases;
      int rds;

      rs_batch(CFG.rq_depth, 0, 0, batch);
      rs_wait_rds(batch, last_rd);
      while (rs_wr_cycle.size() == 0 || rs_wr_cycle[$] <= last_rd) @(posedge clk);
      request = cycle;
      fork
        phy_update(RsUpdateHold, int'(cfg_policy.phyupd_limit));
        rs_read($urandom_range(7), (capture_index + 2) % 4, 64 + $urandom_range(4000), $urandom_range(63), late);
      join
      while (!late.done) @(posedge clk);
      rs_phases(batch, phases, rds);
      if (request - rs_phase_end(last_rd) <= 8 && rds >= CFG.rq_depth / 2) met++;
      $display("update_after_full_phase: trial %0d: %0d RDs in %0d phases, update requested %0d cycles after the last, late read latency %0d",
               trial, rds, phases, request - rs_phase_end(last_rd), late.first_data_cycle - late.accept_cycle);
      wait_cycles(2500);
    end
    rs_finish("update_after_full_phase", worst);
    rs_print_slowest("update_after_full_phase", rs_reads, 5);
    cap_expect(met >= trials / 2, $sformatf("an update followed a full phase in only %0d of %0d trials", met, trials));
  endtask

  // REFsb requests of capture's index, with the own-index state that raised each
  typedef struct {
    longint cycle;
    int index;
    eph_sched_pkg::eph_own_state_e raised_by;
  } rs_own_request_t;

  rs_own_request_t rs_own_requests[$];
  eph_sched_pkg::eph_own_state_e rs_own_before = eph_sched_pkg::OwnWait;

  always @(posedge clk) begin
    if (rst_n) begin
      if (probe_own_state == eph_sched_pkg::OwnBusy && rs_own_before != eph_sched_pkg::OwnBusy)
        rs_own_requests.push_back('{cycle, capture_index, rs_own_before});
      rs_own_before = probe_own_state;
    end
  end

  // the read's batch bit in some cycle of [from, to]
  function automatic bit rs_batched_between(input longint from, input longint to, input longint key);
    int first = rs_first_at(rs_batch_cycle, from + 1) - 1;
    if (first < 0) first = 0;
    for (int i = first; i < rs_batch_cycle.size() && rs_batch_cycle[i] <= to; i++)
      foreach (rs_batch_keys[i][k]) if (rs_batch_keys[i][k] == key) return 1;
    return 0;
  endfunction

  // batches with reads to capture's index, so that the REFsb of that index is requested while some of them
  // wait. Each REFsb of capture's index is classed by the reads of the index outstanding at its request.
  task automatic test_refsb_at_phase_start();
    int batches = 40;
    int index_reads = 4;
    int cases = 0;
    int breaches = 0;
    int met_reads = 0;
    longint start;
    longint worst;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    wait_cycles(2000);
    start = cycle;

    // the zero-loss host load keeps reads waiting between the batches, so that the REFsb of capture's index
    // comes from Window rather than from Early on an idle queue
    rs_background();
    for (int n = 0; n < batches; n++) begin
      eph_axi_txn batch[$];
      rs_batch(int'(cfg_policy.batch_count), capture_index, index_reads, batch);
      cap_wait_all(batch);
      wait_cycles(150 + $urandom_range(100));
    end
    rs_finish("refsb_at_phase_start", worst);

    foreach (rs_own_requests[r]) begin
      longint request = rs_own_requests[r].cycle;
      int index = rs_own_requests[r].index;
      eph_sched_pkg::eph_own_state_e raised_by = rs_own_requests[r].raised_by;
      longint refresh;
      int pending = 0;
      int outstanding = 0;
      int due = 0;
      int due_by_count = 0;
      int batched = 0;
      if (request < start) continue;
      refresh = rs_refresh_between(request, cycle, index);

      // host reads waiting at the request, by the read_due rule
      foreach (rs_reads[i]) begin
        longint rd = rs_rd_of(rs_reads[i]);
        if (rs_reads[i].accept_cycle >= 0 && rs_reads[i].accept_cycle < request - 1 && (rd < 0 || rd > request))
          pending++;
      end

      foreach (rs_reads[i]) begin
        eph_axi_txn t = rs_reads[i];
        longint key = rs_key_of(t);
        longint rd = rs_rd_of(t);
        longint last;
        if (t.accept_cycle < 0 || t.accept_cycle > request || rs_index_of(t) != index) continue;
        if (rd >= 0 && rd <= request) continue;
        outstanding++;
        if (request - t.accept_cycle >= longint'(cfg_policy.batch_time) ||
            rs_batched_between(t.accept_cycle, request - 1, key))
          due++;
        else if (pending >= int'(cfg_policy.batch_count)) due_by_count++;
        if (rs_in_batch(request, key)) batched++;

        // a batch read of the index meets only a forced REFsb of it
        last = (refresh < 0) ? cycle : refresh;
        if (rd >= 0 && rd < last) last = rd;
        if (raised_by != eph_sched_pkg::OwnForced && last > request + 2 &&
            rs_batched_between(request + 2, last - 1, key)) begin
          breaches++;
          cap_fail($sformatf("refsb_at_phase_start: read of index %0d accepted in cycle %0d holds its batch bit after the REFsb request of cycle %0d from %0s",
                             index, t.accept_cycle, request, raised_by.name()));
        end

        // a read that waits through the REFsb
        if (refresh >= 0 && rd > refresh) begin
          int terms[TermCount];
          longint latency = t.first_data_cycle - t.accept_cycle;
          rs_terms(t, terms, rd);
          met_reads++;
          $display("refsb_at_phase_start: read AR %0d index %0d met the REFsb of cycle %0d, RD %0d, latency %0d (refresh %0d)",
                   t.accept_cycle, index, refresh, rd, latency, terms[TermRefresh]);
          cap_expect(latency <= LatencyLimit, $sformatf("read AR %0d met a REFsb of its index and waited %0d cycles",
                                                        t.accept_cycle, latency));
        end
      end

      if (outstanding > 0 && due == 0 && due_by_count == 0 && batched == 0) cases++;
      $display("refsb_at_phase_start: REFsb of index %0d requested %0d from %0s, placed %0d, %0d reads of the index outstanding (%0d due by age or cut, %0d due by count, %0d batched), %0d host reads pending",
               index, request, raised_by.name(), refresh, outstanding, due, due_by_count, batched, pending);
    end
    $display("refsb_at_phase_start: %0d REFsb of capture's index taken with its reads waiting, none due or batched, %0d reads met one",
             cases, met_reads);
    cap_expect(breaches == 0, $sformatf("%0d batch reads met a REFsb of their index that was not forced", breaches));
    cap_expect(cases >= 2, $sformatf("only %0d REFsb of capture's index were taken with reads of the index waiting and none due or batched",
                                     cases));
  endtask

  // a full read queue of row chains after a PHY update, so that capture pressure ends the phase early
  task automatic test_phase_cut();
    int trials = 4;
    int met = 0;
    longint worst;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    wait_cycles(2000);
    for (int trial = 0; trial < trials; trial++) begin
      eph_axi_txn batch[$];
      int index = 0;
      int phases;
      int rds;
      int cut = 0;
      longint first_rd = -1;
      longint phase_end;
      longint last_wr;
      longint start_rd;
      fork
        phy_update(RsUpdateHold, int'(cfg_policy.phyupd_limit));
        begin
          while (!dfi_phyupd_ack) @(posedge clk);
          index = (capture_index + 2) % 4;
          for (int i = 0; i < CFG.rq_depth; i++) begin
            eph_axi_txn t;
            rs_read(i % 8, index, 64 + 100 * trial + i / 8, $urandom_range(63), t);
            batch.push_back(t);
          end
        end
      join
      cap_wait_all(batch);
      foreach (batch[i]) if (first_rd < 0 || rs_rd_of(batch[i]) < first_rd) first_rd = rs_rd_of(batch[i]);
      phase_end = rs_phase_end(first_rd);
      rs_phase_of(first_rd, last_wr, start_rd);
      foreach (batch[i]) if (rs_rd_of(batch[i]) > phase_end && batch[i].accept_cycle < last_wr - 64) cut++;
      rs_phases(batch, phases, rds);
      if (cut > 0) met++;
      $display("phase_cut: trial %0d: first phase %0d cycles, %0d batch reads left for later phases, %0d RDs in %0d phases, latency maximum %0d",
               trial, phase_end - first_rd + 1, cut, rds, phases, rs_check_latency("phase_cut", batch));
      wait_cycles(3000);
    end
    rs_finish("phase_cut", worst);
    cap_expect(met >= 1, $sformatf("capture pressure cut no read phase in %0d trials", trials));
  endtask

  // mode, batch and batch size in the cycle in which an update starts to be prepared
  eph_sched_pkg::eph_mode_e rs_prepare_mode;
  int rs_prepare_batch = 0;
  int rs_prepare_size = 0;
  longint rs_prepare_cycle = -1;
  logic rs_prepare_before = 1'b0;
  longint rs_prep_exits[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (probe_mode == eph_sched_pkg::ModePrep && probe_mode_next != eph_sched_pkg::ModePrep)
        rs_prep_exits.push_back(cycle);
      if (probe_update_prepare && !rs_prepare_before) begin
        rs_prepare_mode = probe_mode;
        rs_prepare_batch = rs_batch_reads();
        rs_prepare_size = int'(probe_batch_size);
        rs_prepare_cycle = cycle;
      end
      rs_prepare_before = probe_update_prepare;
    end
  end

  // a PHY update requested while a full read batch is formed and its rows opened, so that the quiesce falls
  // in its read phase, with one stream at the largest skew and the zero-loss host load. The reads arrive in
  // a read phase, so that the next P1 takes a full read queue, and the request follows that P1's admission
  // pulse by a delay swept across Prep. The batch's rows are mostly opened in Write before P1, so Prep lasts
  // a few cycles and the delay steps by one cycle.
  task automatic test_update_in_batch();
    int trials = 8;
    int met = 0;
    longint worst;

    set_watchdog(200_000);
    capture_load_start($urandom_range(CFG.num_streams - 1));
    rs_background();
    wait_cycles(2000);
    for (int trial = 0; trial < trials; trial++) begin
      eph_axi_txn batch[$];
      longint formed;
      longint request;
      longint first_rd = -1;
      longint last_rd;
      int phases;
      int rds;
      bit in_prep;
      longint prep_exit = -1;

      while (rs_rd_cycle.size() == 0 || rs_rd_cycle[$] < cycle - 1) @(posedge clk);
      rs_batch(CFG.rq_depth, 0, 0, batch);
      while (rs_wr_cycle[$] < rs_rd_cycle[$]) @(posedge clk);
      formed = cycle;
      do @(posedge clk);
      while (!(probe_batch_form && probe_mode == eph_sched_pkg::ModeWrite &&
               probe_mode_next == eph_sched_pkg::ModePrep) && cycle - formed < 4000);
      cap_expect(cycle - formed < 4000, $sformatf("trial %0d: no P1 within 4000 cycles of the reads", trial));
      formed = cycle;
      repeat (trial % 4) begin
        @(posedge clk);
        if (probe_mode != eph_sched_pkg::ModePrep) break;
      end
      request = cycle;
      phy_update(RsUpdateHold, int'(cfg_policy.phyupd_limit));
      rs_wait_rds(batch, last_rd);
      foreach (batch[i]) if (first_rd < 0 || rs_rd_of(batch[i]) < first_rd) first_rd = rs_rd_of(batch[i]);
      rs_phases(batch, phases, rds);
      in_prep = rs_prepare_cycle >= request && rs_prepare_batch != 0 &&
                rs_prepare_mode inside {eph_sched_pkg::ModeWrite, eph_sched_pkg::ModePrep};
      if (in_prep) met++;
      foreach (rs_prep_exits[i])
        if (prep_exit < 0 && rs_prep_exits[i] > formed) prep_exit = rs_prep_exits[i];
      $display("update_in_batch: trial %0d: last AR %0d, P1 %0d (batch_size %0d), Prep left at %0d, update requested at %0d and prepared from %0d in %0s with %0d batch reads, first batch RD %0d, last %0d, %0d RDs in %0d phases",
               trial, batch[$].accept_cycle, formed, rs_prepare_size, prep_exit, request, rs_prepare_cycle,
               rs_prepare_mode.name(), rs_prepare_batch, first_rd, last_rd, rds, phases);
      wait_cycles(4000);
    end
    rs_finish("update_in_batch", worst);
    rs_print_slowest("update_in_batch", rs_reads, 5);
    cap_expect(met >= 2, $sformatf("the update met a batch in Write or Prep in only %0d of %0d trials", met, trials));
  endtask

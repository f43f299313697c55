  // scrub read cases, on the ECC build only

  // keeps writes pending, hits to index 2 below the admission level
  task automatic write_stream(int cycles, ref int count, input int stop_id = -1);
    int id;
    for (int i = 0; i < cycles; i++) begin
      if (stop_id >= 0 && issue_time.exists(stop_id)) break;
      if (wq_count < AdmitLevel - 8) begin
        push(1, 16 + count % BankGroups, 1, (count / BankGroups) % 64, id);
        count++;
      end
      step();
    end
  endtask

  task automatic no_read_phase(int after, string name);
    if (took_exit(eph_sched_pkg::ExitP1, after) || took_exit(eph_sched_pkg::ExitW3, after) ||
        took_exit(eph_sched_pkg::ExitW4, after) || took_exit(eph_sched_pkg::ExitU, after))
      $fatal(1, "%s: the mode left Write, switches%s", name, switch_list(after));
  endtask

  // The scrub read ages past age_cap without becoming urgent and makes no phase until scrub_due.
  // Its own phase then holds it alone, and ends by R2 only after its RD.
  task automatic test_scrub_own_phase();
    int s;
    int count;
    int start;
    int due_at;
    int r2_at;
    policy.age_cap = 12'd300;
    restart("scrub read: its own phase once due");
    count = 0;
    write_stream(40, count);
    wait_mode(1, 200, "scrub phase");
    start = cycle;
    push_scrub(9, 3, 5, s);
    write_stream(int'(policy.age_cap) + 200, count);
    no_read_phase(start, "scrub phase");
    if (issue_time.exists(s)) $fatal(1, "scrub phase: scrub read issued before it was due");
    if (!queues_empty && wq_count == 0) $fatal(1, "scrub phase: queues_empty counts the scrub");
    if (read_waiting) $fatal(1, "scrub phase: the scrub read counts as waiting");
    due_at = cycle;
    scrub_due = 1'b1;
    write_stream(400, count, s);
    if (!issue_time.exists(s)) $fatal(1, "scrub phase: scrub read never issued");
    scrub_due = 1'b0;
    expect_exit(eph_sched_pkg::ExitP1, due_at, 10, "scrub phase");
    expect_exit(eph_sched_pkg::ExitR2, due_at, 100, "scrub phase");
    r2_at = -1;
    foreach (switches[i])
    if (switches[i].cycle >= due_at && switches[i].exit_ == eph_sched_pkg::ExitR2 && r2_at < 0)
      r2_at = switches[i].cycle;
    if (r2_at < issue_cycle[s]) $fatal(1, "scrub phase: R2 at %0d before the RD at %0d", r2_at,
                                       issue_cycle[s]);
    $display("  scrub RD %0d cycles after scrub_due, R2 at +%0d", issue_cycle[s] - due_at,
             r2_at - due_at);
    drain(3000, "scrub phase");
    policy.age_cap = 12'd1000;
  endtask

  // No phase of the scrub's own while a host read waits or while its index is capture's.
  task automatic test_scrub_phase_rules();
    int s;
    int r;
    int count;
    int start;
    restart("scrub read: no phase of its own beside a host read or capture");
    count = 0;
    write_stream(40, count);
    push_scrub(9, 3, 5, s);
    push(0, 12, 2, 1, r);
    step(4);
    start = cycle;
    scrub_due = 1'b1;
    write_stream(int'(policy.batch_time) - 40, count);
    no_read_phase(start, "scrub beside a host read");
    write_stream(600, count, r);
    if (!issue_time.exists(r)) $fatal(1, "scrub rules: host read never issued");
    write_stream(200, count, s);
    if (!issue_time.exists(s)) $fatal(1, "scrub rules: scrub read never issued");
    $display("  host read after %0d cycles, scrub read %0d cycles after it",
             issue_cycle[r] - insert_cycle[r], issue_cycle[s] - issue_cycle[r]);
    scrub_due = 1'b0;
    drain(3000, "scrub rules");

    restart("scrub read: no phase of its own in capture's index");
    count = 0;
    write_stream(40, count);
    push_scrub(9, 3, 5, s);
    capture_index_busy = 4'b0010;
    step(4);
    start = cycle;
    scrub_due = 1'b1;
    write_stream(200, count);
    no_read_phase(start, "scrub in a busy index");
    capture_index_busy = '0;
    capturing = 1'b1;
    capture_next_index = 2'd1;
    write_stream(200, count);
    no_read_phase(start, "scrub in the next index");
    capturing = 1'b0;
    write_stream(400, count, s);
    if (!issue_time.exists(s)) $fatal(1, "scrub index: scrub read never issued");
    expect_exit(eph_sched_pkg::ExitP1, start, 10, "scrub index");
    scrub_due = 1'b0;
    drain(3000, "scrub index");
  endtask

  // A scrub read in the bank of a host batch read stays out of the batch, and R2 does not wait
  // for it.
  task automatic test_scrub_bank_rule();
    int s;
    int count;
    int start;
    int r[4];
    restart("scrub read: out of a batch that holds its bank");
    count = 0;
    write_stream(40, count);
    push_scrub(9, 5, 1, s);
    for (int i = 0; i < 4; i++) push(0, 9 + (i % 2) * 2, 3, 10 + i, r[i]);
    start = cycle;
    while (!dut.u_mode.batch_form && cycle - start < 600) begin
      int id;
      if (wq_count < AdmitLevel - 8) begin
        push(1, 16 + count % BankGroups, 1, (count / BankGroups) % 64, id);
        count++;
      end
      step();
    end
    step();
    if (batch_reads() != 4 || dut.u_candidates.batch[ScrubEntry])
      $fatal(1, "scrub bank rule: batch of %0d host reads, scrub %0b", batch_reads(),
             dut.u_candidates.batch[ScrubEntry]);
    write_stream(400, count, r[3]);
    foreach (r[i]) if (!issue_time.exists(r[i])) $fatal(1, "scrub bank rule: host read left");
    expect_exit(eph_sched_pkg::ExitR2, start, 100, "scrub bank rule");
    if (issue_time.exists(s) && issue_time[s] < issue_time[r[0]])
      $fatal(1, "scrub bank rule: scrub RD ahead of the host read of its bank");
    drain(3000, "scrub bank rule");
  endtask

  // Host batch reads that hit go first, even when the scrub read is older and hits too.
  task automatic test_scrub_last();
    int s;
    int w;
    int r[4];
    int latest;
    restart("scrub read: last among batch reads");
    open_row(1, 2);
    open_row(2, 4);
    push(1, 2, 4, 1, w);
    wait_issue(w, 300, "scrub last");
    push_scrub(2, 4, 9, s);
    for (int i = 0; i < 4; i++) push(0, 1, 2, 10 + i, r[i]);
    wait_issue(s, 400, "scrub last");
    latest = Never;
    foreach (r[i]) begin
      if (!issue_time.exists(r[i]) || issue_time[r[i]] > issue_time[s])
        $fatal(1, "scrub last: host read %0d not ahead of the scrub RD", i);
      if (issue_time[r[i]] > latest) latest = issue_time[r[i]];
    end
    $display("  scrub RD %0d clocks after the last host RD", issue_time[s] - latest);
    drain(3000, "scrub last");
  endtask

  // The scrub read joins a batch of host hits but needs an ACT, so R2 drops the batch before its
  // RD. It loses its batch bit without becoming a cut read, and makes no phase due on its own.
  task automatic test_scrub_drop();
    int s;
    int w;
    int r[4];
    int start;
    int drop_at;
    restart("scrub read: dropped at R2 without a cut");
    open_row(1, 2);
    open_row(2, 4);
    push(1, 2, 4, 1, w);
    wait_issue(w, 300, "scrub drop");
    push_scrub(3, 7, 9, s);
    for (int i = 0; i < 4; i++) push(0, 1, 2, 10 + i, r[i]);
    start = cycle;
    while (!dut.u_mode.batch_form && cycle - start < 600) step();
    step();
    if (!dut.u_candidates.batch[ScrubEntry]) $fatal(1, "scrub drop: scrub read not in the batch");
    while (!issue_time.exists(r[3]) && cycle - start < 600) step();
    push(1, 2, 4, 2, w);
    drop_at = NoSwitch;
    while (drop_at == NoSwitch && cycle - start < 900) begin
      step();
      if (dut.u_mode.batch_drop) drop_at = cycle;
    end
    if (drop_at == NoSwitch) $fatal(1, "scrub drop: batch never dropped");
    if (issue_time.exists(s) && issue_cycle[s] <= drop_at)
      $fatal(1, "scrub drop: scrub RD came before the drop, case not reached");
    step(2);
    if (dut.u_candidates.batch[ScrubEntry] || dut.u_candidates.u_batch.cut[ScrubEntry] ||
        dut.u_candidates.read_cut)
      $fatal(1, "scrub drop: scrub read kept as batch %0b, cut %0b, read_cut %0b",
             dut.u_candidates.batch[ScrubEntry], dut.u_candidates.u_batch.cut[ScrubEntry],
             dut.u_candidates.read_cut);
    step(200);
    if (took_exit(eph_sched_pkg::ExitP1, drop_at))
      $fatal(1, "scrub drop: the dropped scrub read made a phase due, switches%s",
             switch_list(start));
    $display("  dropped %0d cycles after the batch formed, switches%s", drop_at - start,
             switch_list(start));
    scrub_due = 1'b1;
    wait_issue(s, 600, "scrub drop");
    scrub_due = 1'b0;
    drain(3000, "scrub drop");
  endtask

  // a queued scrub write-back and the scrub read are not work for power or refresh
  task automatic test_scrub_not_work();
    int w;
    int s;
    restart("scrub write-back and read: queues count as empty");
    hold = 1'b1;
    wq_writeback[0] = 1'b1;
    push(1, 3, 3, 3, w);
    push_scrub(4, 3, 3, s);
    step(4);
    if (wq_count != 1 || !queues_empty || read_waiting)
      $fatal(1, "not work: queues_empty %0b, read_waiting %0b with a write-back and a scrub read",
             queues_empty, read_waiting);
    push(1, 5, 3, 3, w);
    step(4);
    if (queues_empty) $fatal(1, "not work: a host write counts as empty");
    hold = 1'b0;
    wq_writeback = '0;
    drain(3000, "not work");
  endtask

  task automatic test_scrub();
    test_scrub_own_phase();
    test_scrub_phase_rules();
    test_scrub_bank_rule();
    test_scrub_last();
    test_scrub_not_work();
    test_scrub_drop();
  endtask

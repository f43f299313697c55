  // A soft REFsb of the only bank index of the batch's reads, just after P1, leaves the batch
  // empty in Prep. Prep returns to Write by P3 in the next cycle instead of holding the bus
  // until PrepLimit.
  task automatic test_prep_empty();
    int id;
    int start;
    int empty_at;
    int left;
    restart("Prep with an empty batch returns to Write at once");
    enter_write();
    hold = 1'b1;
    step(2);
    for (int i = 0; i < 10; i++) push(1, i % BankGroups, 3, i, id);
    for (int i = 0; i < 24; i++) push(0, BankGroups + i % BankGroups, 9, i, id);
    step(6);
    start = cycle;
    hold = 1'b0;
    while (!dut.u_mode.batch_form && cycle - start < 10) step();
    step();
    if (dut.u_mode.mode != eph_sched_pkg::ModePrep || !dut.batch_any)
      $fatal(1, "prep empty: mode %s, batch %0b after the forming, switches%s",
             dut.u_mode.mode.name(), dut.batch_any, switch_list(start));
    ref_soft_index = 4'b0010;
    while (dut.batch_any && cycle - start < 20) step();
    empty_at = cycle;
    while (dut.u_mode.mode == eph_sched_pkg::ModePrep &&
           cycle - empty_at < eph_sched_pkg::PrepLimit + 4)
      step();
    left = cycle - empty_at;
    step();
    if (left > 1 || !took_exit(eph_sched_pkg::ExitP3, start))
      $fatal(1, "prep empty: Prep left %0d cycles after its batch emptied, switches%s", left,
             switch_list(start));
    $display("  Prep left %0d cycle after the batch emptied, switches%s", left, switch_list(start));
    ref_soft_index = '0;
    drain(4000, "prep empty");
  endtask

  // With tRCD at 120 clocks, a Read phase's last batch read waits 30 cycles after its ACT while
  // write hits wait. The idle bound is not claimed until the read's column timers are met.
  task automatic test_batch_trcd_wait();
    int id;
    int w;
    int miss;
    logic [7:0] trcd_reset;
    trcd_reset = timing.trcd;
    timing.trcd = 8'd120;
    restart("batch read waiting for tRCD beside write hits");
    open_row(1, 2);
    open_row(2, 4);
    push(1, 2, 4, 1, w);
    wait_issue(w, 300, "trcd wait");
    step(20);
    hold = 1'b1;
    step(2);
    push(0, 1, 2, 10, id);
    push(0, 5, 7, 11, miss);
    step(4);
    hold = 1'b0;
    wait_mode(0, 300, "trcd wait");
    for (int i = 0; i < 4; i++) push(1, 2, 4, 20 + i, id);
    wait_issue(miss, 400, "trcd wait");
    if (issue_time[miss] - find_log(CmdAct, 5, 0) < 120)
      $fatal(1, "trcd wait: RD %0d clocks after its ACT", issue_time[miss] - find_log(CmdAct, 5, 0));
    $display("  RD %0d clocks after its ACT, switches%s", issue_time[miss] - find_log(CmdAct, 5, 0),
             switch_list(0));
    drain(2000, "trcd wait");
    timing.trcd = trcd_reset;
  endtask

  // With tCCD_L at 255 clocks, a Read phase's second batch read to an open row waits 64 cycles
  // after the first RD of its bank group while write hits to another group wait. The idle bound
  // is not claimed until that read's column timers are met.
  task automatic test_batch_spacing_wait();
    int w;
    int first;
    int second;
    int gap;
    int write_at;
    logic [7:0] tccd_l_reset;
    tccd_l_reset = timing.tccd_l;
    timing.tccd_l = 8'd255;
    restart("batch read waiting for tCCD_L beside write hits");
    open_row(1, 2);
    open_row(2, 4);
    push(1, 2, 4, 1, w);
    wait_issue(w, 300, "spacing wait");
    step(70);
    hold = 1'b1;
    step(2);
    push(0, 1, 2, 10, first);
    push(0, 1, 2, 11, second);
    step(4);
    hold = 1'b0;
    wait_mode(0, 300, "spacing wait");
    for (int i = 0; i < 4; i++) push(1, 2, 4, 20 + i, w);
    wait_issue(second, 400, "spacing wait");
    gap = issue_time[second] - issue_time[first];
    write_at = find_log(CmdWr, 2, issue_time[first]);
    if (gap < 255 || (write_at != Never && write_at < issue_time[second]))
      $fatal(1, "spacing wait: second RD %0d clocks after the first, switches%s", gap,
             switch_list(0));
    $display("  second RD %0d clocks after the first, switches%s", gap, switch_list(0));
    drain(2000, "spacing wait");
    timing.tccd_l = tccd_l_reset;
  endtask

  // With tCCD_L_WR at 255 clocks, an urgent write waits 64 cycles after the WR before it in its
  // bank group while a read hit waits. The owner holds Write, so W4 does not fire, and the idle
  // bound is not claimed until the owner's timers are met.
  task automatic test_urgent_spacing_wait();
    int first;
    int owner;
    int read;
    int read_at;
    logic [7:0] tccd_l_wr_reset;
    logic [11:0] age_cap_reset;
    tccd_l_wr_reset = timing.tccd_l_wr;
    age_cap_reset = policy.age_cap;
    timing.tccd_l_wr = 8'd255;
    restart("urgent write waiting for tCCD_L_WR beside a read hit");
    open_row(1, 2);
    open_row(2, 4);
    step(40);
    policy.age_cap = 12'd4;
    push(1, 2, 4, 1, first);
    push(1, 2, 4, 2, owner);
    wait_issue(first, 300, "urgent spacing");
    push(0, 1, 2, 10, read);
    wait_issue(owner, 400, "urgent spacing");
    read_at = issue_time.exists(read) ? issue_time[read] : Never;
    if (issue_time[owner] - issue_time[first] < 255 || (read_at != Never && read_at < issue_time[owner]))
      $fatal(1, "urgent spacing: WR %0d clocks after the first, read at %0d, switches%s",
             issue_time[owner] - issue_time[first], read_at, switch_list(0));
    $display("  owner's WR %0d clocks after the first, switches%s",
             issue_time[owner] - issue_time[first], switch_list(0));
    policy.age_cap = age_cap_reset;
    drain(2000, "urgent spacing");
    timing.tccd_l_wr = tccd_l_wr_reset;
  endtask

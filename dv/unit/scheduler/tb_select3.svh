  // the urgent owner's PRE or ACT in select 3, offered to the engine outside a retiming
  function automatic bit owner_row_offered();
    eph_dram_addr_t addr;
    eph_sched_pkg::eph_row_pick_t row;
    addr = dut.owner_read ? rq_addr[dut.owner_entry[RqIndexWidth-1:0]] :
        wq_addr[dut.owner_entry[WqIndexWidth-1:0]];
    row = dut.s3_row;
    return dut.owner_valid && row.valid && row.src == eph_sched_pkg::SrcQueue &&
        row.cmd inside {CmdAct, CmdPre} && row.write == !dut.owner_read &&
        row.bank == eph_bank_id(addr.bg, addr.bank) && dut.engine_row_valid &&
        !dut.engine_retiming;
  endfunction

  function automatic logic [DfiPhases-1:0] first_free(logic [DfiPhases-1:0] legal);
    first_free = legal;
    if (dut.u_timing_engine.block_first) first_free[0] = 1'b0;
  endfunction

  // whether the row command would find no slot with the column command placed ahead of it
  function automatic bit column_takes_row_slots();
    logic [DfiPhases-1:0] col_free;
    logic [DfiPhases-1:0] taken;
    logic [DfiPhases-1:0] row_free;
    col_free = first_free(dut.u_timing_engine.col_legal);
    if (!dut.engine_col_valid || col_free == '0) return 0;
    taken = '0;
    for (int slot = DfiPhases - 1; slot >= 0; slot--) begin
      if (col_free[slot]) begin
        taken = '0;
        taken[slot] = 1'b1;
        if (slot < DfiPhases - 1) taken[slot+1] = 1'b1;
      end
    end
    row_free = first_free(dut.u_timing_engine.row_legal) & ~taken;
    if (eph_two_clock(dut.s3_row.cmd))
      for (int slot = 0; slot < DfiPhases - 1; slot++) if (taken[slot+1]) row_free[slot] = 1'b0;
    return row_free == '0;
  endfunction

  // Select 3 places the urgent owner's PRE or ACT whenever the engine has a legal slot for it,
  // ahead of the column command of its cycle.
  int owner_slot_clashes;

  always @(negedge clk) begin
    if (rst_n && owner_row_offered() && first_free(dut.u_timing_engine.row_legal) != '0) begin
      if (column_takes_row_slots()) owner_slot_clashes++;
      if (!dut.row_ok)
        violation($sformatf("urgent owner's %s to bank %0d not placed, legal slots %b",
                            dut.s3_row.cmd.name(), dut.s3_row.bank,
                            first_free(dut.u_timing_engine.row_legal)));
    end
  end

  // A hold that drops for one cycle at a time, as between back-to-back controller updates.
  // Each gap's pick is placed in the next cycle, under the hold, and every request is served.
  task automatic test_hold_gaps();
    int ids[$];
    int gaps;
    int passed;
    int start;
    restart("one-cycle gaps between holds");
    hold = 1'b1;
    step(4);
    for (int i = 0; i < 24; i++) begin
      int id;
      push(1, (5 * i) % NumBanks, 2 + i % 2, i, id);
      ids.push_back(id);
    end
    for (int i = 0; i < 8; i++) begin
      int id;
      push(0, (3 * i + 1) % NumBanks, 4, i, id);
      ids.push_back(id);
    end
    step(20);
    start = cycle;
    gaps = 0;
    passed = 0;
    while (!idle()) begin
      bit col_passed;
      bit row_passed;
      if (cycle - start > 4000) $fatal(1, "hold gaps: requests left after %0d gaps", gaps);
      hold = 1'b0;
      #0.01;
      col_passed = dut.u_pick.col_choice.valid;
      row_passed = dut.u_pick.row_choice.valid;
      step();
      hold = 1'b1;
      #0.01;
      if ((col_passed && !dut.col_ok) || (row_passed && !dut.row_ok))
        violation($sformatf("hold gaps: pick of the gap (column %0b, row %0b) placed as %0b, %0b",
                            col_passed, row_passed, dut.col_ok, dut.row_ok));
      gaps++;
      passed += int'(col_passed) + int'(row_passed);
      step(6);
    end
    foreach (ids[i]) wait_issue(ids[i], 1, "hold gaps");
    $display("  %0d requests served in %0d gaps, %0d picks placed under the hold", ids.size(),
             gaps, passed);
    hold = 1'b0;
    drain(2000, "hold gaps");
  endtask

  // Urgent writes to closed and conflicting rows beside urgent write hits, under long ACT and
  // column spacings, so that the owner's ACT or PRE and another write's WR often meet in select
  // 3 with the row command's only legal slots after the WR's. The owner's command goes first.
  task automatic test_owner_row_first(int seed);
    int id;
    eph_timing_t saved;
    saved = timing;
    timing = long_spacing_set();
    policy.age_cap = 12'd20;
    restart($sformatf("urgent owner's row command beside a column command, seed %0d", seed));
    void'($urandom(seed));
    owner_slot_clashes = 0;
    for (int i = 0; i < 6000; i++) begin
      if (($urandom % 100) < 60 && write_free() > 4)
        push(1, $urandom % NumBanks, $urandom % 4, $urandom % 64, id);
      step();
    end
    drain(10000, "owner row first");
    $display("  %0d cycles with the owner's row command behind a column command's slots",
             owner_slot_clashes);
    if (owner_slot_clashes == 0)
      $fatal(1, "owner row first: the owner's row command never met a column command's slots");
    timing = saved;
    policy.age_cap = 12'd1000;
  endtask

  // the set of the long column and activate spacings, as loaded over APB
  function automatic eph_timing_t long_spacing_set();
    eph_timing_t set;
    set = EphTimingDdr5_4800;
    set.tcl = 8'd27;
    set.tcwl = 8'd16;
    set.trcd = 8'd22;
    set.trp = 8'd14;
    set.tras = 8'd37;
    set.trc = 8'd57;
    set.trrd_s = 8'd11;
    set.trrd_l = 8'd15;
    set.tccd_s = 8'd9;
    set.tccd_l = 8'd9;
    set.tccd_l_wr = 8'd13;
    set.tfaw = 8'd45;
    set.twr = 8'd79;
    set.twtr_s = 8'd2;
    set.twtr_l = 8'd21;
    set.trtp = 8'd10;
    set.trfc = 10'd330;
    set.trfcsb = 10'd156;
    set.trefi = 16'd2715;
    return set;
  endfunction

  // Urgent reads, one per bank in round-robin order over the bank groups, age under hold and are
  // then served with tCCD_S 9 and tRRD_S 11. Every read is urgent and no group spacing binds,
  // so each ACT and each RD goes in age order: a pick that a spacing from the command on the DFI
  // outputs keeps out of its slot must not let a younger read past the owner.
  task automatic urgent_order_case(bit closed, bit held, int reads);
    int ids[$];
    int worst;
    eph_timing_t saved;
    saved = timing;
    timing = long_spacing_set();
    policy.age_cap = held ? 12'd40 : 12'd0;
    restart(closed ? "urgent reads to closed banks under tRRD_S 11" :
            held ? "urgent read hits under tCCD_S 9, released from a hold" :
                   "urgent read hits under tCCD_S 9");
    if (!closed) for (int bank = 0; bank < reads; bank++) open_row(bank, 6);
    hold = held;
    step(4);
    for (int i = 0; i < reads; i++) begin
      int id;
      push(0, i, 6, i, id);
      ids.push_back(id);
    end
    if (held) begin
      step(int'(policy.age_cap) + 10);
      hold = 1'b0;
    end
    foreach (ids[i]) wait_issue(ids[i], 600, "urgent order");
    worst = 0;
    for (int i = 1; i < reads; i++) begin
      if (issue_time[ids[i]] < issue_time[ids[i-1]])
        $fatal(1, "urgent order: read of bank %0d at %0d before the older read of bank %0d at %0d",
               i, issue_time[ids[i]], i - 1, issue_time[ids[i-1]]);
      if (closed && find_log(CmdAct, i, 0) < find_log(CmdAct, i - 1, 0))
        $fatal(1, "urgent order: ACT of bank %0d at %0d before the older read's ACT at %0d", i,
               find_log(CmdAct, i, 0), find_log(CmdAct, i - 1, 0));
      if (issue_time[ids[i]] - issue_time[ids[i-1]] > worst)
        worst = issue_time[ids[i]] - issue_time[ids[i-1]];
    end
    $display("  %0d reads in age order, RDs at most %0d clocks apart", reads, worst);
    drain(1000, "urgent order");
    timing = saved;
    policy.age_cap = 12'd1000;
  endtask

  task automatic test_urgent_order();
    urgent_order_case(0, 0, 24);
    urgent_order_case(1, 0, 16);
    urgent_order_case(0, 1, 24);
  endtask

  // Select 2 passes no column choice that select 3 then finds without a legal slot, except one
  // whose slots the urgent owner's row command takes first.
  always @(negedge clk) begin
    if (rst_n && dut.engine_col_valid && !dut.u_timing_engine.retiming && !dut.col_ok &&
        !(owner_row_offered() && dut.row_ok))
      violation($sformatf("column choice of bank %0d not placed", dut.engine_col_bank));
  end

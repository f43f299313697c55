  // W1 partial to X, R to X, W2 to X from another ID, all queued behind a held scheduler
  task automatic pwo_directed(input int round);
    eph_burst_addr_t x = burst_of(round % 8, 1, 300 + round, 7, cfg_hash);
    eph_burst_addr_t y = burst_of((round + 3) % 8, 2, 310 + round, 9, cfg_hash);
    logic [LineBits-1:0] base_line = be_expected(x);
    logic [LineBits-1:0] w1_line = random_line();
    logic [LineBits-1:0] w2_line = random_line();
    logic [LineBits-1:0] w3_line = random_line();
    logic [LineBytes-1:0] w1_mask = 64'h0000_01ff_ffff_ffff;
    logic [LineBytes-1:0] w2_mask = 64'hffff_ffff_fff0_0000;
    logic [LineBits-1:0] after_w1;
    logic [LineBits-1:0] after_w2;
    logic [LineBits-1:0] seen;
    eph_axi_txn w1;
    eph_axi_txn w2;
    eph_axi_txn w3;
    eph_axi_txn r;
    eph_axi_txn r3;

    after_w1 = merge_line(base_line, w1_line, w1_mask);
    after_w2 = merge_line(after_w1, w2_line, w2_mask);

    // a full line is forwarded while the scheduler is held
    hold_scheduler();
    start_line_write(4, y, w3_line, '1, w3);
    wait_done(w3);
    r3 = u_axi.new_read(5, byte_of(y), 1);
    u_axi.start_read(r3);
    wait_done(r3, 400);
    tb_check(r3.done, "forwarded read did not complete while DRAM was held");
    if (r3.done) begin
      check_read_line(r3, w3_line, "forwarded read");
      tb_check(dram_read_line(y) !== w3_line, "the forwarded write reached DRAM during the hold");
    end
    release_scheduler();

    hold_scheduler();
    start_line_write(1, x, w1_line, w1_mask, w1);
    wait_done(w1);
    r = u_axi.new_read(2, byte_of(x), 1);
    u_axi.start_read(r);
    wait_accepted(r);
    wait_cycles(8);
    start_line_write(3, x, w2_line, w2_mask, w2);
    wait_done(w2);

    tb_check(!r.done, "read behind the partial write completed while DRAM was held");
    release_scheduler();

    wait_done(r);
    seen = read_line_of(r);
    be_checks++;
    if (seen !== after_w1 && seen !== after_w2)
      tb_error($sformatf("round %0d: read behind W1 returned\n  %0128x\n  expected W1 applied\n  %0128x\n  or W1 and W2\n  %0128x",
                         round, seen, after_w1, after_w2));
    wait_quiet(100);
    tb_check(dram_read_line(x) === after_w2, $sformatf("round %0d: W1 and W2 reached DRAM out of order", round));
    tb_check(dram_read_line(y) === w3_line, $sformatf("round %0d: forwarded write never reached DRAM", round));
    be_image[x] = after_w2;
    be_image[y] = w3_line;
  endtask

  // random mix on a few lines: a read returns a write whose B came before its AR, or a later one
  task automatic pwo_random(input int operations);
    eph_burst_addr_t lines[4];
    logic [LineBits-1:0] history[4][$];
    int last_done[4];
    foreach (lines[i]) begin
      lines[i] = burst_of(i, 3, 400, i, cfg_hash);
      history[i].push_back(be_expected(lines[i]));
      last_done[i] = 0;
    end
    for (int n = 0; n < operations; n++) begin
      int which = $urandom_range(3);
      if ($urandom_range(1)) begin
        logic [LineBits-1:0] data = random_line();
        logic [LineBytes-1:0] strobes = random_strobes();
        eph_axi_txn t;
        start_line_write($urandom_range(15), lines[which], data, strobes, t);
        fork
          begin
            wait_done(t);
            history[which].push_back(merge_line(history[which][$], data, strobes));
            last_done[which] = history[which].size() - 1;
          end
        join_none
      end else begin
        eph_axi_txn t = u_axi.new_read($urandom_range(15), byte_of(lines[which]), 1);
        u_axi.start_read(t);
        fork
          begin
            int oldest;
            bit matched = 0;
            wait_accepted(t);
            oldest = last_done[which];
            wait_done(t);
            for (int v = oldest; v < history[which].size(); v++) if (read_line_of(t) === history[which][v]) matched = 1;
            // a write not yet answered by B when the read completes may also be the one seen
            for (int waited = 0; !matched && waited < 300; waited++) begin
              @(posedge clk);
              for (int v = oldest; v < history[which].size(); v++)
                if (read_line_of(t) === history[which][v]) matched = 1;
            end
            be_checks++;
            if (!matched)
              tb_error($sformatf("random read of line 0x%07x returned data older than its last completed write",
                                 lines[which]));
          end
        join_none
      end
      wait_cycles($urandom_range(6));
    end
    wait fork;
    wait_quiet(100);
    foreach (lines[i]) begin
      tb_check(dram_read_line(lines[i]) === history[i][$], $sformatf("line %0d: DRAM holds a stale write", i));
      be_image[lines[i]] = history[i][$];
    end
  endtask

  task automatic test_partial_write_order();
    int operations = 300;
    void'($value$plusargs("operations=%d", operations));
    set_watchdog(300_000 + 400 * operations);
    bring_up();
    for (int round = 0; round < 4; round++) pwo_directed(round);
    pwo_random(operations);
    $display("partial_write_order: %0d read checks", be_checks);
  endtask

  // row hits on every bank index hold refresh off until the postponement limit
  task automatic all_bank_flood();
    int n = 0;
    while (flood_on) begin
      if (u_axi.writes_outstanding + u_axi.aw_queue.size() < CFG.axi_max_writes) begin
        eph_axi_txn t;
        start_line_write(n % 16, burst_of(n % 8, (n / 8) % 4, 60, (n / 32) % 64, cfg_hash), random_line(), '1, t);
        n++;
      end
      @(posedge clk);
    end
  endtask

  task automatic test_refresh_limit_midburst();
    int operations = 1600;
    int workers = 16;
    logic [31:0] design_max;
    int active = 0;
    void'($value$plusargs("operations=%d", operations));

    cfg_policy.refresh_limit = 4'd2;
    set_watchdog(400_000 + 100 * operations);
    bring_up();
    rt_pool_rows = 1;

    // row-hit writes over every bank keep both queues busy
    flood_on = 1;
    fork
      all_bank_flood();
    join_none
    for (int w = 0; w < workers; w++) begin
      fork
        begin
          active++;
          rt_worker(operations / workers);
          active--;
        end
      join_none
    end
    wait_cycles(1);
    while (active > 0) @(posedge clk);
    flood_on = 0;
    wait fork;
    wait_quiet(100);

    u_apb.read_ok(RegRefMaxPostpone, design_max);
    $display("refresh_limit_midburst: limit %0d, device max debt %0d, design reports %0d, REFab %0d REFsb %0d, %0d reads %0d writes",
             cfg_policy.refresh_limit, u_phy.u_device.max_debt, design_max, u_phy.u_device.count_refab,
             u_phy.u_device.count_refsb, rt_reads_done, rt_writes_done);
    tb_check(u_phy.u_device.max_debt >= int'(cfg_policy.refresh_limit),
             "the postponement limit was never reached, so the case was not exercised");
    tb_check(u_phy.u_device.count_refab + u_phy.u_device.count_refsb > 0, "no refresh was issued");
  endtask

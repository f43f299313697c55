  // random host reads and writes over every bank, checked against a line image
  int rt_pool_rows = 6;
  int rt_reads_done = 0;
  int rt_writes_done = 0;

  function automatic eph_burst_addr_t rt_address();
    return burst_of($urandom_range(7), $urandom_range(3), 40 + $urandom_range(rt_pool_rows - 1),
                    $urandom_range(7), cfg_hash);
  endfunction

  function automatic bit rt_free(input eph_burst_addr_t b, input bit write);
    if (be_write_busy.exists(b) && be_write_busy[b] > 0) return 0;
    if (write && be_read_busy.exists(b) && be_read_busy[b] > 0) return 0;
    return 1;
  endfunction

  task automatic rt_worker(input int operations);
    for (int n = 0; n < operations; n++) begin
      eph_burst_addr_t b;
      bit write = ($urandom_range(99) < 45);
      int lines = ($urandom_range(3) == 0) ? 2 : 1;
      int id = $urandom_range(15);
      eph_axi_txn t;
      int tries = 0;

      // lines that no other worker is writing
      do begin
        b = rt_address();
        if (lines == 2 && b[0]) b = b - 1;
        tries++;
      end while (!(rt_free(b, write) && (lines == 1 || rt_free(b + 1, write))) && tries < 50);
      if (tries >= 50) begin
        wait_cycles(4);
        continue;
      end
      for (int i = 0; i < lines; i++) begin
        if (write) be_write_busy[b+i] = be_write_busy.exists(b + i) ? be_write_busy[b+i] + 1 : 1;
        else be_read_busy[b+i] = be_read_busy.exists(b + i) ? be_read_busy[b+i] + 1 : 1;
      end

      if (write) begin
        logic [LineBits-1:0] data[2];
        logic [LineBytes-1:0] strobes[2];
        t = u_axi.new_read(id, byte_of(b), 2 * lines - 1);
        for (int i = 0; i < lines; i++) begin
          data[i] = random_line();
          strobes[i] = random_strobes();
          t.data.push_back(data[i][255:0]);
          t.data.push_back(data[i][511:256]);
          t.strb.push_back(strobes[i][31:0]);
          t.strb.push_back(strobes[i][63:32]);
        end
        u_axi.start_write(t);
        wait_done(t);
        tb_check(t.bresp == RespOkay, $sformatf("write at 0x%09x got response %0d", t.addr, t.bresp));
        for (int i = 0; i < lines; i++) be_image[b+i] = merge_line(be_expected(b + i), data[i], strobes[i]);
        rt_writes_done++;
      end else begin
        t = u_axi.new_read(id, byte_of(b), 2 * lines - 1);
        u_axi.start_read(t);
        wait_done(t);
        for (int i = 0; i < lines; i++) begin
          logic [LineBits-1:0] seen = read_line_of(t, 2 * i);
          be_checks++;
          if (t.resp.size() != 2 * lines || t.resp[2*i] != RespOkay)
            tb_error($sformatf("read at 0x%09x: %0d beats, response %0d", t.addr, t.resp.size(), t.resp[0]));
          else if (seen !== be_expected(b + i))
            tb_error($sformatf("read of line 0x%07x returned\n  %0128x\n  expected\n  %0128x", b + i, seen,
                               be_expected(b + i)));
        end
        rt_reads_done++;
      end
      for (int i = 0; i < lines; i++) begin
        if (write) be_write_busy[b+i]--;
        else be_read_busy[b+i]--;
      end
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(20));
    end
  endtask

  task automatic test_random_traffic();
    int operations = 400;
    int workers = 12;
    void'($value$plusargs("operations=%d", operations));

    set_watchdog(200_000 + 400 * operations);
    bring_up();
    u_axi.valid_delay_max = 2;
    u_axi.rready_rate = 900;
    u_axi.bready_rate = 900;

    for (int w = 0; w < workers; w++) begin
      fork
        rt_worker(operations / workers);
      join_none
    end
    wait fork;
    wait_quiet(100);

    // every line the test wrote reaches DRAM once the queues drain
    begin
      int stale = 0;
      int waited = 0;
      do begin
        stale = 0;
        foreach (be_image[b]) if (dram_read_line(b) !== be_image[b]) stale++;
        if (stale > 0) wait_cycles(100);
        waited += 100;
      end while (stale > 0 && waited < 20000);
      foreach (be_image[b])
        if (dram_read_line(b) !== be_image[b])
          tb_error($sformatf("DRAM line 0x%07x still differs from the image %0d cycles after the last B:\n  %0128x\n  expected\n  %0128x",
                             b, waited, dram_read_line(b), be_image[b]));
      if (waited > 100) $display("random_traffic: written lines reached DRAM within %0d cycles of the last B", waited);
    end
    $display("random_traffic: %0d reads, %0d writes, %0d line checks, refresh REFab %0d REFsb %0d, max debt %0d",
             rt_reads_done, rt_writes_done, be_checks, u_phy.u_device.count_refab, u_phy.u_device.count_refsb,
             u_phy.u_device.max_debt);
    tb_check(rt_reads_done > 0 && rt_writes_done > 0, "no traffic ran");
  endtask

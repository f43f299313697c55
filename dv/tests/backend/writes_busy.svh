  // STATE.WRITES_BUSY with host writes queued, and LOAD_TIMING refused until their data has left
  // the DFI, on both builds
  task automatic test_writes_busy_host();
    localparam int Lines = 4;
    eph_burst_addr_t b[Lines];
    logic [LineBits-1:0] data[Lines];
    eph_axi_txn t[Lines];
    logic [31:0] state;
    logic [31:0] reason;
    int polls = 0;
    int landed = 0;

    bring_up();
    wait_quiet();
    u_apb.read_ok(RegState, state);
    tb_check((state & StateWritesBusy) == 0, $sformatf("STATE %08h on an idle block, WRITES_BUSY set", state));

    hold_scheduler();
    for (int i = 0; i < Lines; i++) begin
      b[i] = burst_of(i, 1, 700 + i, 4, cfg_hash);
      data[i] = random_line();
      start_line_write(i + 1, b[i], data[i], '1, t[i]);
    end
    for (int i = 0; i < Lines; i++) wait_done(t[i], 2000);
    u_apb.read_ok(RegState, state);
    tb_check((state & StateWritesBusy) != 0,
             $sformatf("STATE %08h with %0d host writes queued, WRITES_BUSY expected", state, Lines));
    load_timing(reason);
    tb_check(reason == ErrLocked, $sformatf("LOAD_TIMING with host writes queued gave reason %0d, expected %0d",
                                            reason, ErrLocked));
    release_scheduler();

    do begin
      u_apb.read_ok(RegState, state);
      polls++;
    end while ((state & StateWritesBusy) != 0 && polls < 5000);
    tb_check((state & StateWritesBusy) == 0, "WRITES_BUSY still set after the host writes");
    for (int i = 0; i < Lines; i++) if (dram_read_line(b[i]) === data[i]) landed++;
    tb_check(landed == Lines, $sformatf("WRITES_BUSY low with %0d of %0d host lines in DRAM", landed, Lines));
    load_timing(reason);
    tb_check(reason == ErrNone, $sformatf("LOAD_TIMING after the host writes refused, reason %0d", reason));

    for (int i = 0; i < Lines; i++) begin
      eph_axi_txn r = u_axi.new_read(i + 1, byte_of(b[i]), 1);
      u_axi.start_read(r);
      wait_done(r);
      check_read_line(r, data[i], $sformatf("host line %0d", i));
    end
  endtask

  localparam eph_burst_addr_t FillBase = 27'h20400;
  localparam int FillLarge = 2048;

  // State shared with the forked readers of fill_host_reads. The two-state simulator hands a task
  // variable that only the task changes to a forked process as a copy, so a stop flag in the task
  // would never reach the readers.
  longint fl_zero_since[eph_burst_addr_t];
  bit fl_filling;
  int fl_old_reads;
  int fl_zero_reads;
  int fl_outside_reads;
  int fl_slowest;

  task automatic fl_status(output logic [31:0] status);
    u_apb.read_ok(RegEccStatus, status);
  endtask

  // waits for fill_done; returns the cycle it was seen, or -1
  task automatic fl_wait_done(input int timeout, output longint seen);
    logic [31:0] status;
    longint start = cycle;
    seen = -1;
    do begin
      fl_status(status);
      if ((status & EccStatusFillDone) != 0) begin
        seen = cycle;
        ecc_expect((status & EccStatusFillBusy) == 0, $sformatf("ECC_STATUS %08h, fill_done with fill_busy", status));
        return;
      end
    end while (cycle - start <= timeout);
    tb_error($sformatf("%s: fill_done not set within %0d cycles", test_name, timeout));
  endtask

  task automatic fl_fill(output logic [31:0] reason);
    dmc_command(CmdFill, reason);
  endtask

  task automatic fl_refused(input logic [31:0] command, input logic [31:0] expected, input string what);
    logic [31:0] reason;
    logic [31:0] code;
    dmc_command(command, reason);
    u_apb.read_ok(RegCmdError, code);
    ecc_expect(reason == expected && code == expected,
              $sformatf("%s: command %0h gave reason %0d, CMD_ERROR %0d, expected %0d", what, command, reason, code,
                        expected));
  endtask

  // stored lines of the range that are not zero data with valid check bits
  function automatic int fl_not_zero(input eph_burst_addr_t base, input int size);
    int lines = 0;
    for (int i = 0; i < size; i++) if (ecc_stored(base + i) !== sc_encoded('0)) lines++;
    return lines;
  endfunction

  function automatic int fl_writes(input longint from_clock, input eph_burst_addr_t base, input int size);
    int n = 0;
    foreach (u_phy.u_device.log[i])
      if (u_phy.u_device.log[i].t >= from_clock && u_phy.u_device.log[i].cmd == CmdWr &&
          sc_in_range(sc_log_line(i), base, size))
        n++;
    return n;
  endfunction

  // zero data with valid check bits over the range, and nothing outside it
  task automatic test_fill_zero();
    localparam int Size = 300;
    logic [31:0] reason;
    logic [31:0] status;
    logic [31:0] state;
    sc_regs_t regs;
    longint start;
    longint done;
    int writes_at_done;
    int not_zero_at_done;

    set_watchdog(200_000);
    sc_bring_up(FillBase, Size);
    sc_prefill(FillBase - 1, Size + 2);
    u_apb.write_ok(RegIrqEnable, IrqFillDone);
    fl_status(status);
    ecc_expect((status & (EccStatusFillBusy | EccStatusFillDone)) == 0, $sformatf("ECC_STATUS %08h before FILL", status));

    start = 4 * cycle;
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
    fl_status(status);
    u_apb.read_ok(RegState, state);
    ecc_expect((status & EccStatusFillBusy) != 0, $sformatf("ECC_STATUS %08h just after FILL, fill_busy expected", status));
    ecc_expect((state & StateWritesBusy) != 0, $sformatf("STATE %08h during the fill, WRITES_BUSY expected", state));

    // every fill write has left the DFI once fill_done is seen
    fl_wait_done(20_000, done);
    writes_at_done = fl_writes(start, FillBase, Size);
    not_zero_at_done = fl_not_zero(FillBase, Size);
    $display("%s: fill of %0d lines done after %0d cycles", test_name, Size, done - start / 4);
    ecc_expect(writes_at_done == Size, $sformatf("%0d WR in the range at fill_done, expected %0d", writes_at_done, Size));
    ecc_expect(not_zero_at_done == 0, $sformatf("%0d lines not yet zero at fill_done", not_zero_at_done));
    for (int i = 0; i < Size; i++)
      ecc_expect(sc_count(start, CmdWr, FillBase + i) == 1,
                $sformatf("line %07h written %0d times by the fill", FillBase + i, sc_count(start, CmdWr, FillBase + i)));
    ecc_expect_stored(FillBase - 1, sc_encoded(sc_data[FillBase-1]), "line below the range");
    ecc_expect_stored(FillBase + Size, sc_encoded(sc_data[FillBase+Size]), "line above the range");

    ecc_expect(irq, "irq low with FILL_DONE enabled after the fill");
    ecc_expect_irq(IrqFillDone, IrqFillDone, "end of the fill");
    wait_cycles(2);
    ecc_expect(!irq, "irq still high after FILL_DONE was cleared");

    // zero reads back with OKAY, and nothing is found
    for (int k = 0; k < 6; k++) begin
      eph_burst_addr_t b = FillBase + ((k < 2) ? k : (k < 4) ? Size - 1 - (k - 2) : $urandom_range(Size - 1));
      eph_axi_txn t;
      ecc_read(b, t);
      ecc_check_read(t, '0, RespOkay, RespOkay, "read of a filled line");
    end
    sc_read_regs(regs);
    ecc_expect(regs.corrected == 0 && regs.uncorrectable == 0,
              $sformatf("ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d after reading filled lines", regs.corrected,
                        regs.uncorrectable));
    u_apb.read_ok(RegState, state);
    ecc_expect((state & StateWritesBusy) == 0, $sformatf("STATE %08h after the fill, WRITES_BUSY still set", state));
  endtask

  // FILL, ARM, LOAD_TIMING and RUN_INIT refused while their conditions fail
  task automatic test_fill_refusals();
    logic [31:0] reason;
    logic [31:0] state = '0;
    logic [31:0] status;
    eph_axi_txn t;
    longint done;

    set_watchdog(400_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    cfg_policy.phyupd_limit = 12'd100;
    for (int polls = 0; polls < 1000 && (state & StatePhyReady) == 0; polls++) u_apb.read_ok(RegState, state);

    // init not done
    sc_load(FillBase, 64, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    fl_refused(CmdFill, ErrLocked, "FILL before init");
    run_init(reason);
    ecc_expect(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));

    // empty range
    sc_load(FillBase, 0, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING of an empty scrub range refused, reason %0d", reason));
    fl_refused(CmdFill, ErrBuffer, "FILL with an empty range");

    // capture armed, then Done
    sc_load(FillBase, FillLarge, 16, 32, reason);
    ecc_expect(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
    dmc_command(CmdArm, reason);
    ecc_expect(reason == ErrNone, $sformatf("ARM refused, reason %0d", reason));
    fl_refused(CmdFill, ErrLocked, "FILL while armed");
    dmc_command(CmdDisarm, reason);
    ecc_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    done = cycle;
    do u_apb.read_ok(RegState, state);
    while ((state[2:0] != 3'(CapDone) || (state & StateWritesBusy) != 0) && cycle - done < 20_000);
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL in state Done refused, reason %0d", reason));

    // during the fill
    fl_status(status);
    ecc_expect((status & EccStatusFillBusy) != 0, $sformatf("ECC_STATUS %08h, the fill is not running", status));
    fl_refused(CmdArm, ErrLocked, "ARM during a fill");
    fl_refused(CmdLoadTiming, ErrLocked, "LOAD_TIMING during a fill");
    fl_refused(CmdRunInit, ErrLocked, "RUN_INIT during a fill");
    fl_refused(CmdFill, ErrLocked, "FILL during a fill");
    fl_status(status);
    ecc_expect((status & EccStatusFillBusy) != 0,
              $sformatf("ECC_STATUS %08h, the fill ended before the refusals were tried", status));
    fl_wait_done(40_000, done);
    ecc_expect(fl_not_zero(FillBase, FillLarge) == 0, "range not zero after the fill");

    // a host write queued
    hold_scheduler();
    start_line_write(1, ScOtherBase, random_line(), '1, t);
    wait_done(t, 2000);
    fl_refused(CmdFill, ErrLocked, "FILL with a host write queued");
    release_scheduler();
    done = cycle;
    do u_apb.read_ok(RegState, state);
    while ((state & StateWritesBusy) != 0 && cycle - done < 20_000);

    // init running, once the round that the fill postponed is paid, since RUN_INIT is refused while it is owed
    default_init_table(1);
    pw_write_table();
    done = cycle;
    pw_start_table(reason);
    while (reason == ErrLocked && cycle - done < 6000) begin
      longint access = pw_cmd_cycle;
      while (cycle < access + LfAfter + LfQueueOut + 1) @(posedge clk);
      lf_weak_check("RUN_INIT after the fill", access, reason, 1, 1);
      pw_start_table(reason);
    end
    ecc_expect(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
    fl_refused(CmdFill, ErrLocked, "FILL while init runs");
    done = cycle;
    do u_apb.read_ok(RegState, state);
    while ((state & StateInitBusy) != 0 && cycle - done < 20_000);

    // and accepted again
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL after the refusals refused, reason %0d", reason));
    fl_wait_done(40_000, done);
  endtask

  // Host reads during a fill get the old line or zero with OKAY, a line once zero stays zero, and
  // each first R beat comes within the host read bound.
  task automatic test_fill_host_reads();
    localparam int Workers = 4;
    localparam int ReadBound = 1024;
    logic [31:0] reason;
    longint done;

    set_watchdog(400_000);
    fl_zero_since.delete();
    fl_filling = 1;
    fl_old_reads = 0;
    fl_zero_reads = 0;
    fl_outside_reads = 0;
    fl_slowest = 0;
    sc_bring_up(FillBase, FillLarge);
    sc_prefill(FillBase, FillLarge);
    sc_prefill(ScOtherBase, 64);
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));

    for (int w = 0; w < Workers; w++) begin
      fork
        automatic int id = w;
        while (fl_filling) begin
          bit in_range = $urandom_range(3) != 0;
          eph_burst_addr_t b = in_range ? FillBase + $urandom_range(FillLarge - 1) : ScOtherBase + $urandom_range(63);
          eph_axi_txn t = u_axi.new_read(id, byte_of(b), 1);
          logic [LineBits-1:0] seen;
          int latency;
          u_axi.start_read(t);
          wait_done(t, 5000);
          seen = read_line_of(t);
          latency = int'(t.first_data_cycle - t.accept_cycle);
          if (latency > fl_slowest) fl_slowest = latency;
          ecc_expect(latency <= ReadBound, $sformatf("read of line %07h during the fill took %0d cycles", b, latency));
          ecc_expect(t.resp.size() == 2 && t.resp[0] == RespOkay && t.resp[1] == RespOkay,
                    $sformatf("read of line %07h during the fill answered %p", b, t.resp));
          if (!in_range) begin
            fl_outside_reads++;
            ecc_expect(seen === sc_data[b], $sformatf("read of line %07h outside the range returned other data", b));
          end else if (seen === '0) begin
            fl_zero_reads++;
            if (!fl_zero_since.exists(b) || fl_zero_since[b] > t.accept_cycle) fl_zero_since[b] = t.accept_cycle;
          end else begin
            fl_old_reads++;
            ecc_expect(seen === sc_data[b], $sformatf("read of line %07h during the fill returned neither its data nor zero",
                                                     b));
            ecc_expect(!fl_zero_since.exists(b) || fl_zero_since[b] > t.accept_cycle,
                      $sformatf("read of line %07h accepted at cycle %0d returned old data after a zero read", b,
                                t.accept_cycle));
          end
        end
      join_none
    end
    fl_wait_done(60_000, done);
    fl_filling = 0;
    wait fork;

    $display("%s: %0d reads of old data, %0d of zero, %0d outside the range, slowest first beat %0d cycles",
             test_name, fl_old_reads, fl_zero_reads, fl_outside_reads, fl_slowest);
    ecc_expect(fl_old_reads + fl_zero_reads >= 20, "fewer than 20 reads of the range during the fill");
    ecc_expect(fl_not_zero(FillBase, FillLarge) == 0, "range not zero after the fill");
    for (int k = 0; k < 8; k++) begin
      eph_burst_addr_t b = FillBase + $urandom_range(FillLarge - 1);
      eph_axi_txn t;
      ecc_read(b, t);
      ecc_check_read(t, '0, RespOkay, RespOkay, "read after the fill");
    end
  endtask

  // FILL_DONE comes once the fill's own writes have left the DFI, while host writes inserted during
  // the fill are still queued behind a slow bank
  task automatic test_fill_done_host_writes();
    localparam int Size = 8;
    localparam int HostWrites = 24;
    logic [31:0] reason;
    logic [31:0] status;
    eph_burst_addr_t host[HostWrites];
    logic [LineBits-1:0] host_data[HostWrites];
    eph_axi_txn t[HostWrites];
    int host_bank = -1;
    int host_stored;
    longint start;

    set_watchdog(200_000);
    sc_bring_up(FillBase, Size);
    sc_prefill(FillBase, Size);
    u_apb.write_ok(RegIrqEnable, IrqFillDone);

    // host lines in one bank that no fill line uses, each in a row of its own
    for (int bank = 0; bank < 4 && host_bank < 0; bank++) begin
      bit used = 0;
      for (int i = 0; i < Size; i++) begin
        eph_dram_addr_t d = map_burst(FillBase + eph_burst_addr_t'(i), cfg_hash);
        if (d.bg == 3'd5 && d.bank == 2'(bank)) used = 1;
      end
      if (!used) host_bank = bank;
    end
    for (int i = 0; i < HostWrites; i++) begin
      host[i] = burst_of(5, host_bank, 900 + i, 3, cfg_hash);
      host_data[i] = random_line();
    end

    start = cycle;
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
    for (int i = 0; i < HostWrites; i++) start_line_write(ecc_id(), host[i], host_data[i], '1, t[i]);

    while (!irq && cycle - start < 20_000) @(posedge clk);
    ecc_expect(irq, "no FILL_DONE interrupt");
    host_stored = 0;
    for (int i = 0; i < HostWrites; i++) if (ecc_stored(host[i]) === sc_encoded(host_data[i])) host_stored++;
    $display("%s: FILL_DONE after %0d cycles, %0d of %0d host lines written by then", test_name, cycle - start,
             host_stored, HostWrites);
    ecc_expect(fl_not_zero(FillBase, Size) == 0, "fill lines not yet zero at FILL_DONE");
    ecc_expect(fl_writes(4 * start, FillBase, Size) == Size, "fill writes missing at FILL_DONE");
    ecc_expect(host_stored < HostWrites, "every host write had left before FILL_DONE, so the case was not made");
    fl_status(status);
    ecc_expect((status & (EccStatusFillBusy | EccStatusFillDone)) == EccStatusFillDone,
               $sformatf("ECC_STATUS %08h at FILL_DONE", status));

    for (int i = 0; i < HostWrites; i++) wait_done(t[i]);
    ecc_drain();
    for (int i = 0; i < HostWrites; i++)
      ecc_expect_stored(host[i], sc_encoded(host_data[i]), $sformatf("host line %0d", i));
    ecc_expect_irq(IrqFillDone, IrqFillDone, "end of the fill");
  endtask

  // A host that keeps 32 reads outstanding, so that a read waits in nearly every cycle of the fill. Every
  // read keeps the host read bound, and the fill ends within the interface's bound of 3.35 S + 570 cycles.
  int fl_reads;
  int fl_waiting_cycles;
  int fl_fill_cycles;

  task automatic test_fill_read_share();
    localparam int Workers = 16;
    localparam int ReadBound = 1024;
    localparam int TailCycles = 570;
    logic [31:0] reason;
    longint start;
    longint done;
    longint bound;

    set_watchdog(400_000);
    fl_filling = 1;
    fl_reads = 0;
    fl_slowest = 0;
    fl_waiting_cycles = 0;
    fl_fill_cycles = 0;
    sc_bring_up(FillBase, FillLarge);
    sc_prefill(FillBase, FillLarge);
    sc_prefill(ScOtherBase, 64);

    for (int w = 0; w < Workers; w++) begin
      fork
        automatic int id = w;
        while (fl_filling) begin
          eph_axi_txn t[2];
          eph_burst_addr_t b[2];
          for (int k = 0; k < 2; k++) begin
            b[k] = ScOtherBase + $urandom_range(63);
            t[k] = u_axi.new_read(id, byte_of(b[k]), 1);
            u_axi.start_read(t[k]);
          end
          for (int k = 0; k < 2; k++) begin
            int latency;
            wait_done(t[k], 5000);
            latency = int'(t[k].first_data_cycle - t[k].accept_cycle);
            if (latency > fl_slowest) fl_slowest = latency;
            fl_reads++;
            ecc_expect(latency <= ReadBound, $sformatf("read of line %07h during the fill took %0d cycles", b[k],
                                                       latency));
            ecc_expect(read_line_of(t[k]) === sc_data[b[k]] && t[k].resp.size() == 2 &&
                       t[k].resp[0] == RespOkay && t[k].resp[1] == RespOkay,
                       $sformatf("read of line %07h during the fill returned other data or %p", b[k], t[k].resp));
          end
        end
      join_none
    end
    fork
      while (fl_filling) begin
        @(posedge clk);
        fl_fill_cycles++;
        if (u_axi.reads_outstanding > 0) fl_waiting_cycles++;
      end
    join_none
    wait_cycles(200);

    start = cycle;
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
    fl_wait_done(4 * FillLarge + TailCycles + 2000, done);
    fl_filling = 0;
    wait fork;

    bound = (335 * FillLarge) / 100 + TailCycles;
    $display("%s: fill of %0d lines in %0d cycles, bound %0d; %0d reads, slowest first beat %0d cycles, reads outstanding in %0d of %0d cycles",
             test_name, FillLarge, done - start, bound, fl_reads, fl_slowest, fl_waiting_cycles, fl_fill_cycles);
    ecc_expect(done >= 0 && done - start <= bound, $sformatf("fill of %0d lines took %0d cycles, bound %0d", FillLarge,
                                                             done - start, bound));
    ecc_expect(fl_reads >= 100, $sformatf("only %0d host reads during the fill", fl_reads));
    ecc_expect(fl_not_zero(FillBase, FillLarge) == 0, "range not zero after the fill");
  endtask

  // PHY updates back to back, each request raised a fixed number of cycles after the ack before it drops
  localparam longint GapPhaseCycles = 12_000;
  localparam int GapHoldMin = 8;
  localparam int GapHoldMax = 32;
  // cycles from the request's drop to the ack's drop, as the PHY model allows
  localparam int GapAckDropMax = 64;
  localparam int GapWorkers = 4;

  bit gap_train_on = 0;
  bit gap_watch = 0;
  int gap_want = 1;
  int gap_updates = 0;
  int gap_rises = 0;
  int gap_wrong = 0;
  longint gap_ack_fall = -1;
  bit gap_ack_prev = 0;
  bit gap_req_prev = 0;
  // requests acked within QuickAck cycles, as when the scheduler stops at r, and how many of them followed a
  // window from the previous ack's drop that carried a command
  localparam int QuickAck = 8;
  longint gap_req_rise = -1;
  int gap_window_commands = 0;
  int gap_quick = 0;
  int gap_quick_issued = 0;

  // request rise against the ack's fall, every edge
  always @(posedge clk) begin
    if (gap_watch && rst_n) begin
      if (gap_ack_prev && !dfi_phyupd_ack) begin
        gap_ack_fall = cycle;
        if (dfi_phyupd_req) tb_error("dfi_phyupd_ack dropped while dfi_phyupd_req was high");
      end
      if (dfi_phyupd_ack && !gap_ack_prev && !dfi_phyupd_req) tb_error("dfi_phyupd_ack raised without a request");
      if (dfi_phyupd_ack && !gap_ack_prev && gap_ack_fall >= 0 && gap_req_rise >= 0 &&
          cycle - gap_req_rise <= QuickAck) begin
        gap_quick++;
        if (gap_window_commands > 0) gap_quick_issued++;
      end
      if (gap_ack_prev && !dfi_phyupd_ack) gap_window_commands = 0;
      if (!dfi_phyupd_ack) foreach (dut_cmd[p]) if (dut_cmd[p] != '0) gap_window_commands++;
      if (dfi_phyupd_req && !gap_req_prev) gap_req_rise = cycle;
      if (dfi_phyupd_req && !gap_req_prev && gap_ack_fall >= 0) begin
        gap_rises++;
        if (cycle - gap_ack_fall != longint'(gap_want)) begin
          gap_wrong++;
          if (gap_wrong <= 5)
            tb_error($sformatf("dfi_phyupd_req rose %0d cycles after dfi_phyupd_ack dropped, stimulus wants %0d",
                               cycle - gap_ack_fall, gap_want));
        end
      end
    end
    gap_ack_prev = dfi_phyupd_ack;
    gap_req_prev = dfi_phyupd_req;
  end

  task automatic gap_train(input int gap);
    while (gap_train_on) begin
      int waited;
      u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
      wait_cycles($urandom_range(GapHoldMin, GapHoldMax));
      u_phy.phyupd_end();
      gap_updates++;
      wait_cycles(gap - 1);
    end
  endtask

  // full-line writes to the worker's own lines, each read back after its response, and reads of lines nobody
  // writes
  bit gap_host_on = 0;
  int gap_workers_running = 0;
  int gap_reads = 0;
  int gap_writes = 0;
  longint gap_latency_max = 0;

  task automatic gap_host_read(input int id, input eph_burst_addr_t b, input int bound, input string what);
    eph_axi_txn t = u_axi.new_read(id, byte_of(b), 1);
    u_axi.start_read(t);
    wait_done(t, bound);
    if (!t.done) return;
    check_read_line(t, be_expected(b), what);
    if (t.first_data_cycle - t.accept_cycle > gap_latency_max) gap_latency_max = t.first_data_cycle - t.accept_cycle;
    gap_reads++;
  endtask

  task automatic gap_worker(input int worker, input int bound);
    gap_workers_running++;
    while (gap_host_on) begin
      eph_burst_addr_t b;
      if ($urandom_range(2) == 0) begin
        logic [LineBits-1:0] line = random_line();
        eph_axi_txn t;
        b = burst_of($urandom_range(7), $urandom_range(3), 110 + $urandom_range(1), 16 + worker, cfg_hash);
        start_line_write(8 + worker, b, line, '1, t);
        wait_done(t, bound);
        if (!t.done) break;
        tb_check(t.bresp == RespOkay, $sformatf("write at 0x%09x got response %0d", t.addr, t.bresp));
        be_image[b] = line;
        gap_writes++;
        gap_host_read(worker, b, bound, "read of the latest write");
      end else begin
        b = burst_of($urandom_range(7), $urandom_range(3), 100 + $urandom_range(3), $urandom_range(15), cfg_hash);
        gap_host_read(worker, b, bound, "read of an unwritten line");
      end
      wait_cycles(20 + $urandom_range(40));
    end
    gap_workers_running--;
  endtask

  // One capture under a train of updates with the given gap. An update lasts at most span cycles from its
  // request to the ack's drop. A host request waits for the update it meets and at most the next one's read
  // phase. After DISARM with the streams quiet, every write left needs at most a PRE, an ACT and a WR, and the
  // scheduler runs in the gap before every request, so Done comes within 3 * wm_high updates.
  task automatic gap_phase(input int gap);
    localparam int PollCycles = 16;
    int span = int'(cfg_policy.phyupd_limit) + GapHoldMax + GapAckDropMax + gap;
    int host_bound = 2 * span + LatencyLimit;
    int done_updates = 3 * int'(cfg_policy.wm_high);
    eph_ref_pkg::eph_ref_capture capture;
    logic [31:0] reason;
    logic [31:0] word;
    logic [2:0] state;
    int updates_at_disarm;
    int rises_before = gap_rises;
    int quick_before = gap_quick;
    int issued_before = gap_quick_issued;
    int reads_before = gap_reads;
    int writes_before = gap_writes;
    longint disarm_cycle;

    set_watchdog(GapPhaseCycles + host_bound + 3000 + done_updates * span);
    gap_want = gap;
    gap_ack_fall = -1;
    gap_req_rise = -1;
    gap_train_on = 1;
    fork
      gap_train(gap);
    join_none

    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    gap_host_on = 1;
    for (int w = 0; w < GapWorkers; w++) begin
      automatic int worker = w;
      fork
        gap_worker(worker, host_bound);
      join_none
    end
    cap_run(GapPhaseCycles, 256);
    gap_host_on = 0;
    wait (gap_workers_running == 0);
    u_axi.wait_idle();

    cap_quiesce(2000);
    updates_at_disarm = gap_updates;
    disarm_cycle = cycle;
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    do begin
      wait_cycles(PollCycles);
      cap_state(state);
    end while (state != 3'(CapDone) && gap_updates - updates_at_disarm <= done_updates);
    cap_expect(state == 3'(CapDone),
               $sformatf("gap %0d: capture state %0d after %0d updates from DISARM", gap, state,
                         gap_updates - updates_at_disarm));
    $display("%s: gap %0d: Done %0d cycles and %0d updates after DISARM", test_name, gap, cycle - disarm_cycle,
             gap_updates - updates_at_disarm);

    gap_train_on = 0;
    wait (!u_phy.phyupd_active);
    capture = cap_finish();
    cap_expect_no_loss();
    u_apb.read_ok(RegLossTotal, word);
    cap_expect(word == 0, $sformatf("gap %0d: %0d records lost", gap, word));
    cap_check_capture(capture);
    u_apb.read_ok(RegIrqStatus, word);
    cap_expect((word & IrqUpdateTimeout) == 0, $sformatf("gap %0d: IRQ_UPDATE_TIMEOUT raised", gap));

    $display("%s: gap %0d: %0d updates, %0d host reads and %0d writes, %0d records stored, read latency maximum %0d cycles (bound %0d), ack wait maximum %0d cycles",
             test_name, gap, gap_rises - rises_before, gap_reads - reads_before, gap_writes - writes_before,
             capture.stored, gap_latency_max, host_bound, u_phy.phyupd_wait_max);
    $display("%s: gap %0d: %0d requests acked within %0d cycles, %0d of them after a window with a command",
             test_name, gap, gap_quick - quick_before, QuickAck, gap_quick_issued - issued_before);
    cap_expect(gap_rises - rises_before >= GapPhaseCycles / (2 * (GapHoldMax + gap)),
               $sformatf("gap %0d: only %0d requests rose after an ack's drop", gap, gap_rises - rises_before));
    cap_expect(gap_reads > reads_before && gap_writes > writes_before, $sformatf("gap %0d: no host traffic", gap));
    cap_expect(capture.stored > 0, $sformatf("gap %0d: nothing captured", gap));
  endtask

  // capture from eight streams at about 4% each, with host reads and writes, under trains with gaps of one, two
  // and three cycles
  task automatic test_phy_update_gaps();
    set_watchdog(100_000);
    upd_watch = 1;
    debt_watch = 1;
    gap_watch = 1;
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    u_streams.keep_log = 0;
    cap_configure_streams(41);
    for (int gap = 1; gap <= 3; gap++) gap_phase(gap);
    tb_check(gap_wrong == 0, $sformatf("%0d requests rose at another gap than the stimulus wants", gap_wrong));
    tb_check(upd_quiet_violations == 0, $sformatf("%0d cycles with DFI activity during an acked update",
                                                  upd_quiet_violations));
    tb_check(u_phy.phyupd_wait_max <= int'(cfg_policy.phyupd_limit),
             $sformatf("PHY ack after %0d cycles, limit %0d", u_phy.phyupd_wait_max, cfg_policy.phyupd_limit));
    $display("%s: largest refresh debt %0d at the DFI, device largest %0d, limit %0d, REFsb %0d", test_name,
             debt_largest, u_phy.u_device.max_debt, cfg_policy.refresh_limit, u_phy.u_device.count_refsb);
    upd_watch = 0;
    gap_watch = 0;
  endtask

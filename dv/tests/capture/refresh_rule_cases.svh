  // host lines written under capture, each line once, above the lines that the host reads
  localparam longint RrWriteBase = 64'h50_0000;

  eph_axi_txn rr_reads[$];
  eph_axi_txn rr_writes[$];
  logic [LineBits-1:0] rr_written[longint];
  longint rr_next_line = RrWriteBase;
  bit rr_running = 0;

  // the zero-loss streams with skews drawn up to skew_max, into a buffer below row 64
  task automatic rr_start(input int skew_max);
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    u_streams.keep_log = 0;
    for (int s = 0; s < CFG.num_streams; s++) begin
      u_streams.configure(s, ZeroLossRate, $urandom_range(skew_max), ZeroLossBurst, ZeroLossGap);
      u_streams.gap_left[s] = 1 + $urandom_range(ZeroLossGap + ZeroLossBurst - 1);
      u_streams.random_flags = 1;
    end
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();
    rr_running = 1;
  endtask

  // a read of 64 bytes every 16 cycles, and a write of write_lines full or partial lines every
  // write_interval cycles
  task automatic rr_host_load(input int write_interval, input int write_lines = 1);
    fork
      while (rr_running) begin
        longint burst = 64'h2_0000 + $urandom_range(64'h3f_ffff);
        eph_axi_txn t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst), 1);
        cap_preset_lines(burst, 1);
        u_axi.start_read(t);
        rr_reads.push_back(t);
        wait_cycles(HostReadInterval);
      end
      while (rr_running && write_interval > 0) begin
        longint burst = rr_next_line;
        eph_axi_txn t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst), 2 * write_lines - 1);
        rr_next_line += write_lines + $urandom_range(300);
        for (longint b = burst; b < burst + write_lines; b++) begin
          logic [LineBits-1:0] line = random_line();
          logic [LineBytes-1:0] strobes = $urandom_range(1) ? '1 : random_strobes();
          rr_written[b] = merge_line(dram_read_line(eph_burst_addr_t'(b)), line, strobes);
          t.data.push_back(line[255:0]);
          t.data.push_back(line[511:256]);
          t.strb.push_back(strobes[31:0]);
          t.strb.push_back(strobes[63:32]);
        end
        u_axi.start_write(t);
        rr_writes.push_back(t);
        wait_cycles(write_interval);
      end
    join_none
  endtask

  // streams stopped, capture disarmed, and every record, read and write checked
  task automatic rr_stop();
    eph_ref_pkg::eph_ref_capture capture;
    rr_running = 0;
    cap_wait_all(rr_reads);
    cap_wait_all(rr_writes);
    capture_load_stop(capture);
    cap_expect_no_markers(capture);
    cap_check_reads(rr_reads);
    foreach (rr_writes[i])
      cap_expect(rr_writes[i].bresp == RespOkay, $sformatf("write at %09h response %0d", rr_writes[i].addr,
                                                           rr_writes[i].bresp));
    foreach (rr_written[b])
      cap_expect(dram_read_line(eph_burst_addr_t'(b)) === rr_written[b],
                 $sformatf("host line %07h differs in DRAM", b));
    $display("%s: %0d host reads, %0d host writes, %0d records stored", test_name, rr_reads.size(), rr_writes.size(),
             capture.stored);
  endtask

  // The interface states no zero-loss bound for these settings, so the capture is only run to Done, and
  // its image is checked when nothing was lost.
  task automatic rr_stop_lossy();
    logic [31:0] reason;
    logic [31:0] lost;
    rr_running = 0;
    cap_wait_all(rr_reads);
    cap_wait_all(rr_writes);
    cap_quiesce(2000);
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 50_000);
    u_apb.read_ok(RegLossTotal, lost);
    $display("%s: LOSS_TOTAL %0d records", test_name, lost);
    if (lost == 0) cap_check_capture(cap_finish());
    else rr_check_lossy_image(cap_finish(), lost);
    cap_check_reads(rr_reads);
    foreach (rr_writes[i])
      cap_expect(rr_writes[i].bresp == RespOkay, $sformatf("write at %09h response %0d", rr_writes[i].addr,
                                                           rr_writes[i].bresp));
    foreach (rr_written[b])
      cap_expect(dram_read_line(eph_burst_addr_t'(b)) === rr_written[b],
                 $sformatf("host line %07h differs in DRAM", b));
    $display("%s: %0d host reads, %0d host writes", test_name, rr_reads.size(), rr_writes.size());
  endtask

  // With records lost, the stored records other than markers must keep the model's merge order, and
  // every record offered is stored or counted in LOSS_TOTAL.
  task automatic rr_check_lossy_image(input eph_ref_pkg::eph_ref_capture capture, input logic [31:0] lost);
    logic [63:0] records;
    longint offered = 0;
    longint markers = 0;
    int next = 0;

    read_status64(RegRecordsLo, records);
    foreach (capture.merged[i]) if (!capture.merged[i].marker) offered++;
    // a wrapped buffer keeps only the newest slots
    for (longint i = longint'(records) > capture.slots() ? longint'(records) - capture.slots() : 0;
         i < longint'(records); i++) begin
      longint slot = longint'(capture.addr(i)) >> 5;
      eph_record_t rec = eph_record_t'(cap_slot_data(dram_read_line(eph_burst_addr_t'(slot >> 1)), slot));
      if (rec.source == LossMarkerSource) begin
        markers++;
        continue;
      end
      while (next < capture.merged.size() && (capture.merged[next].marker || capture.merged[next].rec != rec)) next++;
      cap_checks++;
      if (next == capture.merged.size()) begin
        cap_fail($sformatf("stored record %0d out of merge order or never offered: %s", i,
                           eph_ref_pkg::eph_ref_format(rec)));
        break;
      end
      next++;
    end
    cap_expect(longint'(records) == offered - longint'(lost) + markers,
               $sformatf("%0d records stored, %0d markers among them, %0d offered and %0d lost", records, markers,
                         offered, lost));
    $display("capture: %0d records stored with %0d markers, %0d offered, %0d lost", records, markers, offered, lost);
  endtask

  // new REFsb requests, with the device's debt of their index when raised
  bit rr_ref_before = 0;
  eph_ref_req_t rr_req_before;
  bit rr_prepare_before = 0;
  bit rr_phyupd_before = 0;
  int rr_owed_at_update = 0;
  int rr_updates = 0;
  int rr_prepared_requests = 0;
  int rr_update_refsb = 0;
  bit rr_update_refsb_seen = 0;
  int rr_forced_late = 0;
  int rr_late_requests = 0;
  bit rr_forced_late_before = 0;
  eph_sched_pkg::eph_own_state_e rr_own_before = eph_sched_pkg::OwnWait;

  function automatic bit rr_new_refsb();
    return probe_ref_valid && !probe_ref_req.all && (!rr_ref_before || probe_ref_req != rr_req_before);
  endfunction

  function automatic bit rr_below_limit();
    return u_phy.u_device.debt[probe_ref_req.index] < int'(cfg_policy.refresh_limit);
  endfunction

  // Host writes also issue WRs, so capture's index is taken from WRs to the buffer's rows (below 64).
  int rr_capture_index = -1;

  always @(posedge clk)
    for (int p = 0; p < DfiPhases; p++)
      if (eph_cmd_e'(dut_cmd[p]) == CmdWr && rs_open_row[int'(dut_bg[p]) + BankGroups * int'(dut_bank[p])] < 64)
        rr_capture_index = int'(dut_bank[p]);

  // by the device's debts, capture's index owes refresh_limit - 1 and every other index less
  function automatic bit rr_owed();
    int debt;
    if (rr_capture_index < 0) return 0;
    debt = u_phy.u_device.debt[rr_capture_index];
    if (debt != int'(cfg_policy.refresh_limit) - 1) return 0;
    for (int k = 0; k < 4; k++)
      if (k != rr_capture_index && u_phy.u_device.debt[k] >= debt) return 0;
    return 1;
  endfunction

  // the oldest host read still without its RD, by its AR handshake
  function automatic longint rr_oldest_wait();
    longint oldest = 0;
    for (int i = rr_reads.size() - 1; i >= 0; i--) begin
      if (rr_reads[i].accept_cycle < 0 || rr_reads[i].first_data_cycle >= 0) continue;
      if (cycle - rr_reads[i].accept_cycle > 4000) break;
      if (rs_rd_of(rr_reads[i]) >= 0) continue;
      if (cycle - rr_reads[i].accept_cycle > oldest) oldest = cycle - rr_reads[i].accept_cycle;
    end
    return oldest;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rr_running) begin
      // update requests that find capture's index the only one left in the round at refresh_limit - 1
      if (dfi_phyupd_req && !rr_phyupd_before) begin
        rr_updates++;
        rr_update_refsb_seen = 0;
        if (rr_owed()) begin
          rr_owed_at_update++;
          if (rr_owed_at_update <= 5)
            $display("%s: update requested in cycle %0d with only capture's index %0d left in the round, debt %0d",
                     test_name, cycle, rr_capture_index, u_phy.u_device.debt[rr_capture_index]);
        end
      end

      // a REFsb of capture's index on the DFI while an update is prepared
      if (probe_update_prepare && !rr_update_refsb_seen)
        for (int p = 0; p < DfiPhases; p++)
          if (eph_cmd_e'(dut_cmd[p]) == CmdRefsb && int'(dut_bank[p]) == rr_capture_index) begin
            rr_update_refsb++;
            rr_update_refsb_seen = 1;
          end

      if (rr_new_refsb() && int'(probe_ref_req.index) == rr_capture_index && rr_below_limit() &&
          probe_update_prepare && rr_prepare_before) begin
        rr_prepared_requests++;
        $display("%s: REFsb of capture's index %0d requested in cycle %0d at debt %0d while an update is prepared",
                 test_name, probe_ref_req.index, cycle, u_phy.u_device.debt[probe_ref_req.index]);
      end

      // capture's own request forced while a host read has waited 802 cycles, and the other requests then
      if ((probe_own_state == eph_sched_pkg::OwnForced || rr_own_before == eph_sched_pkg::OwnForced) &&
          rr_oldest_wait() >= 802) begin
        if (!rr_forced_late_before) rr_forced_late++;
        rr_forced_late_before = 1;
        if (rr_new_refsb() && int'(probe_ref_req.index) != rr_capture_index && rr_below_limit()) begin
          rr_late_requests++;
          $display("%s: REFsb of index %0d requested in cycle %0d at debt %0d of %0d, a host read waiting %0d cycles",
                   test_name, probe_ref_req.index, cycle, u_phy.u_device.debt[probe_ref_req.index],
                   cfg_policy.refresh_limit, rr_oldest_wait());
        end
      end else rr_forced_late_before = 0;
    end
    rr_ref_before = probe_ref_valid;
    rr_req_before = probe_ref_req;
    rr_prepare_before = probe_update_prepare;
    rr_phyupd_before = dfi_phyupd_req;
    rr_own_before = probe_own_state;
  end

  // rows open on the DFI
  int rr_open_row[BankGroups*4] = '{default: -1};

  // idle runs past IdleBound within tRFCsb of a REFsb of capture's index issued after an update's read phase
  // (during the update's last drain or at most RrAfterUpdate cycles after its end), with the scheduler not
  // held and a host read waiting on an open row of its own
  localparam int RrAfterUpdate = 256;
  longint rr_last_command = -1;
  longint rr_last_refsb = -1;
  longint rr_phase_end = -1;
  longint rr_update_end = -1;
  int rr_step_before = 0;
  bit rr_run_counted = 0;
  bit rr_request_before = 0;
  int rr_idle_runs = 0;
  longint rr_idle_longest = 0;

  function automatic bit rr_hit_waiting();
    for (int i = rr_reads.size() - 1; i >= 0; i--) begin
      eph_dram_addr_t d;
      if (rr_reads[i].accept_cycle < 0 || rr_reads[i].first_data_cycle >= 0) continue;
      if (cycle - rr_reads[i].accept_cycle > 4000) break;
      d = map_burst(eph_burst_addr_t'(rr_reads[i].addr >> 6), cfg_hash);
      if (rr_open_row[int'(d.bg) + BankGroups * int'(d.bank)] != int'(d.row)) continue;
      if (rs_rd_of(rr_reads[i]) < 0) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rr_running) begin
      bit any;
      any = 0;
      for (int p = 0; p < DfiPhases; p++) begin
        automatic eph_cmd_e command = eph_cmd_e'(dut_cmd[p]);
        automatic int bank = int'(dut_bank[p]);
        if (command == CmdNop) continue;
        any = 1;
        case (command)
          CmdAct: rr_open_row[int'(dut_bg[p]) + BankGroups * bank] = int'(dut_addr[p][RowBits-1:0]);
          CmdPre: rr_open_row[int'(dut_bg[p]) + BankGroups * bank] = -1;
          CmdPreab, CmdRefab: foreach (rr_open_row[b]) rr_open_row[b] = -1;
          CmdRefsb: if (bank == rr_capture_index) rr_last_refsb = cycle;
          default: ;
        endcase
      end

      if (dfi_phyupd_req && rr_step_before == 2 && probe_update_step != 2) begin
        rr_phase_end = cycle;
        rr_update_end = -1;
      end
      if (rr_request_before && !dfi_phyupd_req) rr_update_end = cycle;
      rr_step_before = int'(probe_update_step);
      rr_request_before = dfi_phyupd_req;

      if (any) begin
        if (rr_run_counted)
          $display("%s: idle from %0d to %0d after the REFsb of capture's index %0d at %0d, the update's read phase ended at %0d, the update at %0d",
                   test_name, rr_last_command + 1, cycle, rr_capture_index, rr_last_refsb, rr_phase_end,
                   rr_update_end);
        if (rr_run_counted && cycle - rr_last_command - 1 > rr_idle_longest) rr_idle_longest = cycle - rr_last_command - 1;
        rr_last_command = cycle;
        rr_run_counted = 0;
      end else if (!rr_run_counted && rr_last_command >= 0 && cycle - rr_last_command > IdleBound &&
                   !probe_update_hold && rr_phase_end >= 0 && rr_last_refsb > rr_phase_end &&
                   (rr_update_end < 0 || rr_last_refsb - rr_update_end <= RrAfterUpdate) &&
                   cycle - rr_last_refsb <= longint'(cfg_timing.trfcsb) / 4 && rr_hit_waiting()) begin
        rr_idle_runs++;
        rr_run_counted = 1;
      end
    end
  end

  // With wm_low 1 the update's phase is forced UpdateForce cycles after the request, and the scheduler is
  // held 171 cycles later. read_headroom 64 leaves Forced as the only way to the REFsb of capture's index,
  // due ForceLead cycles before a refresh interval boundary. Each update is therefore requested once
  // capture's index is at the limit, so that the hold comes offset - 32 cycles after that REFsb's
  // request, and the REFsb issues in the drain after the update's phase and holds every queued write for
  // tRFCsb.
  localparam int RrForceLead = 240;

  task automatic test_update_read_phase_idle();
    localparam longint Cycles = 30_000;
    localparam int UpdateLimit = 700;
    localparam int Offsets[4] = '{150, 160, 165, 170};
    longint start;

    set_watchdog(Cycles + 200_000);
    cfg_policy.wm_high = 7'd31;
    cfg_policy.wm_low = 7'd1;
    cfg_policy.phyupd_limit = 12'(UpdateLimit);
    cfg_policy.read_headroom = 7'd64;
    rr_start(ZeroLossSkew);
    rr_host_load(0);
    start = cycle;
    while (cycle - start < Cycles) begin
      int offset = Offsets[rr_updates % 4];
      longint forced;

      while (!(rr_capture_index >= 0 && u_phy.u_device.debt[rr_capture_index] >= int'(cfg_policy.refresh_limit) &&
               ls_next_tick(cycle) - RrForceLead + offset - UpdateLimit > cycle + 2) && cycle - start < Cycles)
        @(posedge clk);
      if (cycle - start >= Cycles) break;
      forced = ls_next_tick(cycle) - RrForceLead;
      while (cycle < forced + offset - UpdateLimit) @(posedge clk);
      phy_update(RsUpdateHold, UpdateLimit);
      wait_cycles(100);
    end
    rr_stop_lossy();
    $display("update_read_phase_idle: %0d updates, %0d of them with a REFsb of capture's index while prepared, %0d idle runs past %0d cycles after an update's read phase with a REFsb of capture's index running and a read hit waiting, longest %0d",
             rr_updates, rr_update_refsb, rr_idle_runs, IdleBound, rr_idle_longest);
    cap_expect(rr_idle_runs > 0, "no REFsb of capture's index after an update's read phase left the bus idle with a read hit waiting");
  endtask

  // At the start of every read phase eight host writes arrive for one new row of a bank index, one in each
  // bank group. They turn urgent in the phase and become ready hits one after another as their rows
  // open, while capture writes past capture_age_cap issue between them.
  task automatic rr_urgent_writes();
    localparam int Lines = 8;
    int phases = 0;
    eph_sched_pkg::eph_mode_e mode_before = probe_mode;
    while (rr_running) begin
      @(posedge clk);
      if (probe_mode == eph_sched_pkg::ModeRead && mode_before != eph_sched_pkg::ModeRead) begin
        int row = 3000 + ++phases;
        int bg = $urandom_range(BankGroups - 1);
        int bank = $urandom_range(3);
        for (int n = 0; n < Lines; n++) begin
          eph_burst_addr_t b = burst_of((bg + n) % BankGroups, bank, row, n, cfg_hash);
          logic [LineBits-1:0] line = random_line();
          eph_axi_txn t;
          rr_written[b] = line;
          start_line_write($urandom_range(15), b, line, '1, t);
          rr_writes.push_back(t);
        end
      end
      mode_before = probe_mode;
    end
  endtask

  // age_cap 88 and capture_age_cap 84 (batch_time 64 to stay below age_cap) under the zero-loss load,
  // with the urgent host writes above
  task automatic test_urgent_capture_writes();
    localparam longint Cycles = 24_000;
    int urgent_writes = 0;

    set_watchdog(Cycles + 200_000);
    cfg_policy.age_cap = 12'd88;
    cfg_policy.capture_age_cap = 12'd84;
    cfg_policy.batch_time = 16'd64;
    rr_start(ZeroLossSkew);
    rr_host_load(0);
    fork
      rr_urgent_writes();
    join_none
    wait_cycles(int'(Cycles));
    rr_stop_lossy();

    foreach (rr_writes[i]) begin
      eph_dram_addr_t d = map_burst(eph_burst_addr_t'(rr_writes[i].addr >> 6), cfg_hash);
      int index = find_command(4 * rr_writes[i].accept_cycle, CmdWr, int'(d.bg), int'(d.bank), int'(d.row),
                               int'(d.col));
      if (index >= 0 && command_time(index) / 4 - rr_writes[i].accept_cycle >= longint'(cfg_policy.age_cap))
        urgent_writes++;
    end
    $display("urgent_capture_writes: %0d host writes issued after waiting age_cap cycles or more", urgent_writes);
    cap_expect(urgent_writes > 0, "no host write became urgent");
  endtask

  // PHY updates of 1 to 200 cycles at random times, and at moments when only capture's index is left in
  // the round at refresh_limit - 1, under the zero-loss streams with skews up to 256 and host writes
  task automatic test_capture_refresh_update_prepare();
    localparam longint Cycles = 60_000;
    longint start;

    set_watchdog(Cycles + 200_000);
    rr_start(256);
    rr_host_load(64);
    start = cycle;
    while (cycle - start < Cycles) begin
      longint next_update = cycle + 300 + $urandom_range(2700);
      bit aim = $urandom_range(1);
      while (cycle < next_update && !(aim && rr_owed())) @(posedge clk);
      if (aim) wait_cycles($urandom_range(3));
      phy_update(1 + $urandom_range(199), int'(cfg_policy.phyupd_limit));
      wait_cycles(200);
    end
    rr_stop();
    $display("capture_refresh_update_prepare: %0d updates, %0d requested with only capture's index left in the round at refresh_limit - 1, %0d REFsb of capture's index below the limit requested while prepared",
             rr_updates, rr_owed_at_update, rr_prepared_requests);
    cap_expect(rr_owed_at_update > 0, "no update was requested with only capture's index left at refresh_limit - 1");
    cap_expect(rr_prepared_requests == 0, $sformatf("%0d REFsb of capture's index below the limit requested while an update was prepared",
                                                   rr_prepared_requests));
  endtask

  // tREFI and refresh_limit drawn from 900 to 2,400 clocks and 2 to 8, with skews up to 300 and a host
  // write every 61 cycles, so that host reads wait 802 cycles while capture's own REFsb is forced
  task automatic test_near_late_other_refresh();
    localparam longint Cycles = 60_000;

    set_watchdog(Cycles + 200_000);
    cfg_timing.trefi = 16'($urandom_range(900, 2400));
    cfg_policy.refresh_limit = 4'($urandom_range(2, 8));
    rr_start(300);
    rr_host_load(61);
    wait_cycles(int'(Cycles));
    rr_stop_lossy();
    $display("near_late_other_refresh: tREFI %0d, refresh_limit %0d, %0d times capture's REFsb forced with a host read waiting 802 cycles, %0d REFsb of another index below the limit requested then",
             cfg_timing.trefi, cfg_policy.refresh_limit, rr_forced_late, rr_late_requests);
    cap_expect(rr_forced_late > 0, "capture's REFsb was never forced while a host read had waited 802 cycles");
  endtask

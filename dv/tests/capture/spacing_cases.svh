  // reads of one to six beats and one-line writes, full or partial, each at a random gap of half to one
  // and a half times its mean
  task automatic sp_host_load(input int read_gap, input int write_gap);
    fork
      while (rr_running) begin
        // four-line aligned, so that no read crosses a 4 KB boundary
        longint burst = 64'h2_0000 + 4 * longint'($urandom_range(32'hf_ffff));
        eph_axi_txn t = cap_read_txn(burst, 1 + $urandom_range(5));
        cap_preset_lines(burst, 3);
        u_axi.start_read(t);
        rr_reads.push_back(t);
        wait_cycles(read_gap / 2 + $urandom_range(read_gap));
      end
      while (rr_running) begin
        longint burst = rr_next_line;
        eph_axi_txn t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst), 1);
        logic [LineBits-1:0] line = random_line();
        logic [LineBytes-1:0] strobes = $urandom_range(1) != 0 ? '1 : random_strobes();
        rr_next_line += 1 + longint'($urandom_range(300));
        rr_written[burst] = merge_line(dram_read_line(eph_burst_addr_t'(burst)), line, strobes);
        t.data.push_back(line[255:0]);
        t.data.push_back(line[511:256]);
        t.strb.push_back(strobes[31:0]);
        t.strb.push_back(strobes[63:32]);
        u_axi.start_write(t);
        rr_writes.push_back(t);
        wait_cycles(write_gap / 2 + $urandom_range(write_gap));
      end
    join_none
  endtask

  // tCCD_S 9 leaves no slot two cycles after a column command, so a column pick of the urgent owner made
  // then can find no slot
  function automatic eph_timing_t sp_urgent_timing();
    eph_timing_t timing = EphTimingDdr5_4800;
    timing.tcl = 8'd27;
    timing.tcwl = 8'd16;
    timing.trcd = 8'd22;
    timing.trp = 8'd14;
    timing.tras = 8'd37;
    timing.trc = 8'd57;
    timing.trrd_s = 8'd11;
    timing.trrd_l = 8'd15;
    timing.tccd_s = 8'd9;
    timing.tccd_l = 8'd9;
    timing.tccd_l_wr = 8'd13;
    timing.tfaw = 8'd45;
    timing.twr = 8'd79;
    timing.twtr_s = 8'd2;
    timing.twtr_l = 8'd21;
    timing.trtp = 8'd10;
    timing.trfc = 10'd330;
    timing.trfcsb = 10'd156;
    timing.trefi = 16'd2715;
    return timing;
  endfunction

  // the zero-loss streams with host reads about every 24 cycles and writes about every 40, which make
  // many reads urgent; the urgent bound is checked by the scheduler's own assertion
  task automatic test_urgent_owner_spacing();
    localparam longint Cycles = 30_000;
    int urgent_reads = 0;

    set_watchdog(Cycles + 200_000);
    cfg_timing = sp_urgent_timing();
    rr_start(ZeroLossSkew);
    sp_host_load(24, 40);
    wait_cycles(int'(Cycles));
    rr_stop_lossy();

    foreach (rr_reads[i])
      if (rr_reads[i].first_data_cycle - rr_reads[i].accept_cycle >= longint'(cfg_policy.age_cap)) urgent_reads++;
    $display("urgent_owner_spacing: %0d host reads answered after waiting age_cap cycles or more", urgent_reads);
    cap_expect(urgent_reads > 0, "no host read became urgent");
  endtask

  function automatic eph_timing_t sp_max_timing();
    eph_timing_t timing = EphTimingDdr5_4800;
    timing.tcl = 8'd128;
    timing.tcwl = 8'd128;
    timing.trcd = 8'd120;
    timing.trp = 8'd128;
    timing.tras = 8'd127;
    timing.trc = 8'd255;
    timing.trrd_s = 8'd255;
    timing.trrd_l = 8'd255;
    timing.tccd_s = 8'd255;
    timing.tccd_l = 8'd255;
    timing.tccd_l_wr = 8'd255;
    timing.tfaw = 8'd255;
    timing.twr = 8'd255;
    timing.twtr_s = 8'd255;
    timing.twtr_l = 8'd255;
    timing.trtp = 8'd255;
    timing.trfc = 10'd1023;
    timing.trfcsb = 10'd1023;
    timing.trefi = 16'd65535;
    return timing;
  endfunction

  // The largest set LOAD_TIMING takes, with capture and host traffic scaled to the bus it leaves. Column
  // commands are 64 cycles apart and ACTs as far, so each stream sends one record in 1,024 cycles (a
  // line every 256 cycles in all), a read comes about every 600 cycles and a write every 900. The run
  // lasts refresh_limit + 2 tREFI intervals, so that a refresh left unpaid past the limit reaches the
  // device model's check.
  task automatic test_max_timing_set();
    logic [31:0] reason;
    longint cycles;
    longint start;

    cfg_timing = sp_max_timing();
    cfg_policy.refresh_limit = 4'd8;
    cycles = (longint'(cfg_policy.refresh_limit) + 2) * longint'(cfg_timing.trefi) / 4;
    set_watchdog(cycles + 400_000);
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));

    // the same set again, so that its acceptance is checked here as well as in the bring-up
    load_timing(reason);
    cap_expect(reason == ErrNone, $sformatf("LOAD_TIMING of the largest set refused, reason %0d", reason));

    u_streams.keep_log = 0;
    for (int s = 0; s < CFG.num_streams; s++) u_streams.configure(s, 1, $urandom_range(ZeroLossSkew));
    u_streams.random_flags = 1;
    cap_arm_ok();
    wait_cycles(8);
    start = cycle;
    u_streams.start();
    rr_running = 1;
    sp_host_load(600, 900);
    wait_cycles(int'(cycles));
    rr_stop();

    $display("max_timing_set: %0d cycles from the start of capture, %0d tREFI intervals, REFab %0d REFsb %0d, largest debt %0d",
             cycle - start, 4 * (cycle - start) / longint'(cfg_timing.trefi), u_phy.u_device.count_refab,
             u_phy.u_device.count_refsb, u_phy.u_device.max_debt);
    cap_expect(u_phy.u_device.count_refab + u_phy.u_device.count_refsb > 0, "no refresh in the run");
    cap_expect(rr_reads.size() > 0 && rr_writes.size() > 0, "no host read or write in the run");
  endtask

  // host lines of rows 0x100 to 0x103, any bank and column
  localparam int OwnerRowBase = 'h100;
  localparam int OwnerRows = 4;
  // records per 1024 cycles of each stream, about 6.5% of cycles
  localparam int OwnerStreamRate = 67;

  function automatic eph_burst_addr_t owner_random_line();
    return burst_of($urandom_range(BankGroups - 1), $urandom_range(BanksPerGroup - 1),
                    OwnerRowBase + $urandom_range(OwnerRows - 1), $urandom_range(63), cfg_hash);
  endfunction

  // Host writes in a fifth of the cycles and one-line reads in a third, up to 28 outstanding, all on four
  // rows of every bank, under capture from eight streams. The short age_cap makes many requests urgent at
  // once, so that the owner's row command meets other requests' column and row commands in one cycle.
  // The load is beyond the bus, so capture is checked as in a lossy run.
  task automatic test_owner_row_first();
    localparam int Rounds = 3;
    localparam int Cycles = 6000;
    localparam int ReadsMax = 28;
    localparam int AnswerLimit = 50_000;
    eph_axi_txn open_reads[$];
    eph_axi_txn unanswered[$];
    logic [31:0] lost;
    int urgent_reads = 0;
    longint start;

    set_watchdog(Rounds * (Cycles + AnswerLimit) + 200_000);
    cfg_policy.age_cap = 12'd191;
    cfg_policy.batch_time = 16'd190;
    cfg_policy.capture_age_cap = 12'd103;
    cap_bring_up(cap_buffer(0, 64'h2_0000, 0, 0));
    u_streams.keep_log = 0;
    u_streams.random_flags = 1;
    for (int s = 0; s < CFG.num_streams; s++) u_streams.configure(s, OwnerStreamRate, $urandom_range(ZeroLossSkew));
    cap_arm_ok();
    wait_cycles(8);
    u_streams.start();

    for (int round = 0; round < Rounds; round++) begin
      int round_urgent = 0;
      int first_read = rr_reads.size();

      // load
      for (int c = 0; c < Cycles; c++) begin
        open_reads = open_reads.find(t) with (!t.done);
        if ($urandom_range(4) == 0) begin
          eph_burst_addr_t burst = owner_random_line();
          logic [LineBits-1:0] line = random_line();
          logic [LineBytes-1:0] strobes = $urandom_range(1) != 0 ? '1 : random_strobes();
          eph_axi_txn t;
          owner_first_touch(burst);
          rr_written[burst] = merge_line(rr_written[burst], line, strobes);
          start_line_write($urandom_range(15), burst, line, strobes, t);
          rr_writes.push_back(t);
        end
        if (open_reads.size() < ReadsMax && $urandom_range(2) == 0) begin
          eph_burst_addr_t burst = owner_random_line();
          eph_axi_txn t = cap_read_txn(longint'(burst), 2);
          owner_first_touch(burst);
          u_axi.start_read(t);
          rr_reads.push_back(t);
          open_reads.push_back(t);
        end
        wait_cycles(1);
      end

      // every request answered within the limit
      start = cycle;
      do begin
        wait_cycles(64);
        unanswered = rr_reads.find(t) with (!t.done);
        unanswered = {unanswered, rr_writes.find(t) with (!t.done)};
      end while (unanswered.size() != 0 && cycle - start < AnswerLimit);
      cap_expect(unanswered.size() == 0, $sformatf("round %0d: %0d host requests unanswered %0d cycles after the load",
                                                   round, unanswered.size(), AnswerLimit));

      for (int i = first_read; i < rr_reads.size(); i++)
        if (rr_reads[i].done && rr_reads[i].first_data_cycle - rr_reads[i].accept_cycle >= longint'(cfg_policy.age_cap))
          round_urgent++;
      u_apb.read_ok(RegLossTotal, lost);
      $display("owner_row_first: round %0d, %0d host reads, %0d answered after waiting age_cap cycles or more, LOSS_TOTAL %0d",
               round, rr_reads.size() - first_read, round_urgent, lost);
      urgent_reads += round_urgent;
    end

    cap_record_writes(rr_writes);
    rr_stop_lossy();
    $display("owner_row_first: %0d urgent host reads", urgent_reads);
    cap_expect(urgent_reads > 0, "no host read became urgent");
  endtask

  // the model's and the final image's starting value of a host line
  function automatic void owner_first_touch(input eph_burst_addr_t burst);
    if (rr_written.exists(longint'(burst))) return;
    cap_preset_lines(longint'(burst), 1);
    rr_written[longint'(burst)] = dram_read_line(burst);
  endfunction

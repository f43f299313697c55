  localparam longint HostBurst = 64'h8_0000;
  localparam longint HostLines = 256;

  int cap_max_reads = 0;
  int cap_max_writes = 0;

  always @(posedge clk) begin
    if (u_axi.reads.size() > cap_max_reads) cap_max_reads = u_axi.reads.size();
    if (u_axi.writes.size() > cap_max_writes) cap_max_writes = u_axi.writes.size();
  end

  // the manager's idle check can miss a transaction between its queues, so wait on each one
  task automatic cap_wait_all(input eph_axi_txn txns[$]);
    foreach (txns[i]) wait (txns[i].done);
  endtask

  function automatic void cap_preset_lines(input longint first, input longint lines);
    for (longint b = first; b < first + lines; b++) begin
      logic [LineBits-1:0] line = dram_read_line(eph_burst_addr_t'(b));
      cap_model.memory.preset(2 * b, line[255:0]);
      cap_model.memory.preset(2 * b + 1, line[511:256]);
    end
  endfunction

  function automatic logic [AxiDataWidth-1:0] cap_random_beat();
    logic [AxiDataWidth-1:0] beat;
    for (int w = 0; w < AxiDataWidth / 32; w++) beat[32*w+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic [AxiStrbWidth-1:0] cap_random_strb();
    if ($urandom_range(1)) return '1;
    return AxiStrbWidth'({$urandom, $urandom});
  endfunction

  function automatic void cap_record_writes(input eph_axi_txn writes[$]);
    foreach (writes[i]) begin
      eph_axi_txn t = writes[i];
      if (!t.done || t.aborted || t.bresp != RespOkay) continue;
      for (int beat = 0; beat <= t.len; beat++) begin
        logic [AddrWidth-1:0] address = eph_ref_pkg::eph_ref_beat_addr(t.addr, 8'(t.len), t.burst,
                                                                       beat);
        cap_model.memory.write(longint'(address) >> 5, t.data[beat], t.strb[beat], t.accept_cycle,
                               t.done_cycle, 0);
      end
    end
  endfunction

  // every beat against the model; a B in the same cycle as the AR does not count as before it
  function automatic void cap_check_reads(input eph_axi_txn reads[$], input bit init_done = 1);
    int bad = 0;
    foreach (reads[i]) begin
      eph_axi_txn t = reads[i];
      logic [1:0] resp = eph_ref_pkg::eph_ref_axi_resp(t.addr, 8'(t.len), 3'(t.size), t.burst,
                                                       init_done);
      cap_checks++;
      if (!t.done || t.aborted) begin
        cap_fail($sformatf("read %0d at %09h never completed", t.serial, t.addr));
        continue;
      end
      if (t.data.size() != t.len + 1) begin
        cap_fail($sformatf("read %0d: %0d beats for AxLEN %0d", t.serial, t.data.size(), t.len));
        continue;
      end
      foreach (t.data[beat]) begin
        logic [AddrWidth-1:0] address = eph_ref_pkg::eph_ref_beat_addr(t.addr, 8'(t.len), t.burst,
                                                                       beat);
        string why;
        cap_checks++;
        if (t.resp[beat] != resp) begin
          bad++;
          if (bad <= 5)
            cap_fail($sformatf("read %0d at %09h len %0d burst %0d size %0d beat %0d: resp %0d, expected %0d",
                               t.serial, t.addr, t.len, t.burst, t.size, beat, t.resp[beat], resp));
          continue;
        end
        if (resp != RespOkay) begin
          if (t.data[beat] != '0) begin
            bad++;
            if (bad <= 5) cap_fail($sformatf("read %0d: error beat %0d carries data", t.serial, beat));
          end
          continue;
        end
        if (!cap_model.memory.check(longint'(address) >> 5, t.data[beat], t.accept_cycle - 1,
                                    t.done_cycle, why)) begin
          bad++;
          if (bad <= 5)
            cap_fail($sformatf("read %0d ID %0d at %09h beat %0d (AR %0d, last %0d): %s", t.serial,
                               t.id, t.addr, beat, t.accept_cycle, t.done_cycle, why));
        end
      end
    end
    if (bad > 5) cap_fail($sformatf("%0d read beats wrong in all", bad));
  endfunction

  function automatic eph_axi_txn cap_read_txn(input longint burst, input int beats,
                                              input logic [1:0] kind = BurstIncr,
                                              input int offset = 0);
    return u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst + offset), beats - 1, kind);
  endfunction

  // reads of the live buffer and of host lines under write, with random backpressure
  task automatic test_host_upload();
    eph_ref_pkg::eph_ref_capture capture;
    eph_buffer_cfg_t buffer = cap_buffer(64'h1000, 4096, 0, 8000);
    eph_axi_txn reads[$];
    eph_axi_txn writes[$];
    logic [31:0] reason;

    set_watchdog(600_000);
    cap_bring_up(buffer);
    cap_preset_lines(HostBurst, HostLines);
    cap_configure_streams(40);
    cap_arm_ok();
    cap_preset_snapshot();
    wait_cycles(8);
    u_streams.start();

    // 32 reads outstanding while R is held, then 16 writes while B is held
    u_axi.rready_rate = 0;
    for (int i = 0; i < 40; i++) begin
      eph_axi_txn t = cap_read_txn(HostBurst + $urandom_range(HostLines - 1), 2);
      u_axi.start_read(t);
      reads.push_back(t);
    end
    wait_cycles(400);
    u_axi.rready_rate = 1024;
    u_axi.bready_rate = 0;
    for (int i = 0; i < 20; i++) begin
      eph_axi_txn t = u_axi.new_read($urandom_range(15),
                                     AddrWidth'(64 * (HostBurst + $urandom_range(HostLines - 1))), 1);
      t.data.push_back(cap_random_beat());
      t.data.push_back(cap_random_beat());
      t.strb.push_back(cap_random_strb());
      t.strb.push_back(cap_random_strb());
      u_axi.start_write(t);
      writes.push_back(t);
    end
    wait_cycles(400);
    u_axi.bready_rate = 1024;
    cap_wait_all(reads);
    cap_wait_all(writes);
    cap_expect(cap_max_reads >= 32, $sformatf("at most %0d reads outstanding", cap_max_reads));
    cap_expect(cap_max_writes >= 16, $sformatf("at most %0d writes outstanding", cap_max_writes));

    u_axi.valid_delay_max = 3;
    u_axi.rready_rate = 700;
    u_axi.bready_rate = 700;
    fork
      // buffer reads, INCR and WRAP, while capture writes it
      begin
        for (int i = 0; i < 500; i++) begin
          eph_axi_txn t;
          longint burst = longint'(buffer.base) + $urandom_range(int'(buffer.size) - 4);
          case ($urandom_range(3))
            0: t = cap_read_txn(burst, 1, BurstIncr, 32 * $urandom_range(1));
            1: t = cap_read_txn(burst, 1 + $urandom_range(7));
            2: t = cap_read_txn(burst, 2, BurstWrap, 32 * $urandom_range(1));
            default: t = cap_read_txn(burst & ~longint'(1), 4, BurstWrap, 32 * $urandom_range(3));
          endcase
          u_axi.start_read(t);
          reads.push_back(t);
          wait_cycles(16 + $urandom_range(32));
        end
      end
      // host writes, a read racing each one and a read after its B
      begin
        for (int i = 0; i < 120; i++) begin
          eph_axi_txn t;
          eph_axi_txn racing;
          eph_axi_txn followup;
          longint burst = HostBurst + $urandom_range(HostLines - 2);
          int beats = 1 + $urandom_range(3);
          t = u_axi.new_read($urandom_range(15), AddrWidth'(64 * burst + 32 * $urandom_range(1)),
                             beats - 1);
          for (int b = 0; b < beats; b++) begin
            t.data.push_back(cap_random_beat());
            t.strb.push_back(cap_random_strb());
          end
          u_axi.start_write(t);
          writes.push_back(t);
          racing = cap_read_txn(burst, 2);
          u_axi.start_read(racing);
          reads.push_back(racing);
          if ($urandom_range(3) == 0) begin
            wait (t.done);
            followup = cap_read_txn(burst, 2);
            u_axi.start_read(followup);
            reads.push_back(followup);
          end
          wait_cycles(40 + $urandom_range(80));
        end
      end
      cap_run(20_000, 96);
    join
    cap_wait_all(reads);
    cap_wait_all(writes);
    u_axi.valid_delay_max = 0;
    u_axi.rready_rate = 1024;
    u_axi.bready_rate = 1024;

    cap_quiesce();
    dmc_command(CmdDisarm, reason);
    cap_expect(reason == ErrNone, $sformatf("DISARM refused, reason %0d", reason));
    cap_wait_state(3'(CapDone), 20_000);
    capture = cap_finish();
    cap_expect_no_loss();
    cap_check_capture(capture);

    begin
      longint commit_cycle[$];
      longint commit_index[$];
      foreach (cap_samples[i]) begin
        commit_cycle.push_back(cap_samples[i].cycle);
        commit_index.push_back(cap_samples[i].index);
      end
      commit_cycle.push_back(cycle);
      commit_index.push_back(capture.stored);
      cap_model.capture_writes(capture, commit_cycle, commit_index);
    end
    cap_record_writes(writes);
    cap_check_reads(reads);
    $display("capture: %0d reads and %0d writes, %0d bytes checked, %0d raced a write, %0d unknown",
             reads.size(), writes.size(), cap_model.memory.checked_bytes,
             cap_model.memory.racing_bytes, cap_model.memory.unknown_bytes);
    cap_expect(cap_model.memory.unknown_bytes == 0, "bytes read with no expected value");
  endtask

  typedef struct {
    logic [AddrWidth-1:0] addr;
    int len;
    int size;
    logic [1:0] burst;
  } cap_shape_t;

  // error responses before and after init; error bursts touch no DRAM
  task automatic test_axi_errors();
    cap_shape_t shapes[$];
    eph_axi_txn reads[$];
    eph_axi_txn writes[$];
    eph_axi_txn t;
    int unsigned accesses;

    set_watchdog(300_000);

    // before init
    t = u_axi.new_read(3, 33'h1000, 1);
    u_axi.start_read(t);
    reads.push_back(t);
    t = u_axi.new_read(4, 33'h1000, 1);
    t.data.push_back(cap_random_beat());
    t.data.push_back(cap_random_beat());
    u_axi.start_write(t);
    writes.push_back(t);
    cap_wait_all(reads);
    cap_wait_all(writes);
    cap_check_reads(reads, 0);
    foreach (writes[i])
      cap_expect(writes[i].done && writes[i].bresp == RespSlverr,
                 $sformatf("write before init: bresp %0d", writes[i].bresp));
    reads.delete();
    writes.delete();

    cap_bring_up(cap_buffer(0, 64, 0, 0));
    cap_preset_lines(64'h40, 32);
    cap_preset_lines(64'h7ff_fffe, 2);
    cap_preset_lines(64'h100, 16);

    shapes = '{
        '{33'h1000, 1, 5, BurstFixed},
        '{33'h1000, 1, 4, BurstIncr},
        '{33'h1000, 0, 6, BurstIncr},
        '{33'h1000, 1, 5, 2'b11},
        '{33'h1000, 2, 5, BurstWrap},
        '{33'h1000, 5, 5, BurstWrap},
        '{33'h1010, 1, 5, BurstWrap},
        '{33'h1_ffff_ffe0, 1, 5, BurstIncr},
        '{33'h1_ffff_ffa0, 3, 5, BurstIncr},
        '{33'h1_ffff_fc00, 63, 5, BurstIncr}
    };
    wait_cycles(200);
    accesses = u_phy.u_device.count_rd + u_phy.u_device.count_wr;
    foreach (shapes[i]) begin
      logic [1:0] resp = eph_ref_pkg::eph_ref_axi_resp(shapes[i].addr, 8'(shapes[i].len),
                                                       3'(shapes[i].size), shapes[i].burst, 1);
      cap_expect(resp != RespOkay, $sformatf("shape %0d is not an error case", i));
      t = u_axi.new_read(i, shapes[i].addr, shapes[i].len, shapes[i].burst, shapes[i].size);
      u_axi.start_read(t);
      reads.push_back(t);
      t = u_axi.new_read(i, shapes[i].addr, shapes[i].len, shapes[i].burst, shapes[i].size);
      for (int b = 0; b <= shapes[i].len; b++) t.data.push_back(cap_random_beat());
      u_axi.start_write(t);
      writes.push_back(t);
    end
    cap_wait_all(reads);
    cap_wait_all(writes);
    wait_cycles(200);
    cap_expect(u_phy.u_device.count_rd + u_phy.u_device.count_wr == accesses,
               $sformatf("error bursts made %0d DRAM accesses",
                         u_phy.u_device.count_rd + u_phy.u_device.count_wr - accesses));
    foreach (writes[i]) begin
      logic [1:0] resp = eph_ref_pkg::eph_ref_axi_resp(writes[i].addr, 8'(writes[i].len),
                                                       3'(writes[i].size), writes[i].burst, 1);
      cap_expect(writes[i].done && writes[i].bresp == resp,
                 $sformatf("write shape %0d: bresp %0d, expected %0d", i, writes[i].bresp, resp));
    end
    cap_check_reads(reads);
    reads.delete();
    writes.delete();

    // legal edges: the last line below 2^33 and WRAP bursts, written then read back
    shapes = '{
        '{33'h1_ffff_ffc0, 1, 5, BurstIncr},
        '{33'h1020, 3, 5, BurstWrap},
        '{33'h1460, 7, 5, BurstWrap},
        '{33'h4000 + 33'h1e0, 15, 5, BurstWrap}
    };
    foreach (shapes[i]) begin
      cap_expect(eph_ref_pkg::eph_ref_axi_resp(shapes[i].addr, 8'(shapes[i].len),
                                               3'(shapes[i].size), shapes[i].burst, 1) == RespOkay,
                 $sformatf("legal shape %0d predicted as an error", i));
      t = u_axi.new_read(i, shapes[i].addr, shapes[i].len, shapes[i].burst);
      for (int b = 0; b <= shapes[i].len; b++) begin
        t.data.push_back(cap_random_beat());
        t.strb.push_back(cap_random_strb());
        cap_expect(eph_ref_pkg::eph_ref_beat_addr(shapes[i].addr, 8'(shapes[i].len),
                                                  shapes[i].burst, b) == t.beat_address(b),
                   $sformatf("beat %0d address of legal shape %0d", b, i));
      end
      u_axi.start_write(t);
      writes.push_back(t);
      wait (t.done);
      t = u_axi.new_read(i + 8, shapes[i].addr, shapes[i].len, shapes[i].burst);
      u_axi.start_read(t);
      reads.push_back(t);
    end
    cap_wait_all(reads);
    cap_record_writes(writes);
    cap_check_reads(reads);
  endtask

  // Prep phases whose batch shows empty, and how long each then stays in Prep
  localparam int PrepEmptyDwell = 4;

  bit pe_watch = 0;
  bit pe_form_before = 0;
  bit pe_empty = 0;
  int pe_dwell = 0;
  int pe_empty_phases = 0;
  int pe_held_phases = 0;
  int pe_dwell_max = 0;

  // The reserved read-modify-write and scrub entries lie above probe_batch, so the whole batch is taken.
  function automatic bit pe_batch_empty();
`ifndef EPH_GATE_NETLIST
    return u_dut.u_scheduler.u_candidates.batch == '0;
`else
    return probe_batch == '0;
`endif
  endfunction

  always @(posedge clk) begin
    if (rst_n && pe_watch) begin
      if (probe_mode != eph_sched_pkg::ModePrep) begin
        pe_empty = 0;
        pe_dwell = 0;
      end else begin
        if (pe_form_before && pe_batch_empty()) begin
          pe_empty = 1;
          pe_empty_phases++;
          if (pe_empty_phases <= 3) $display("%s: Prep batch empty in cycle %0d", test_name, cycle);
        end
        if (pe_empty && pe_batch_empty()) begin
          pe_dwell++;
          if (pe_dwell > pe_dwell_max) pe_dwell_max = pe_dwell;
          if (pe_dwell == PrepEmptyDwell + 1) begin
            pe_held_phases++;
            if (pe_held_phases <= 3)
              tb_error($sformatf("Prep held an empty batch %0d cycles", pe_dwell));
          end
        end
      end
    end
    pe_form_before = probe_batch_form;
  end

  // partial line writes alone, each a read-modify-write on this build
  task automatic pe_partial_writer(input int operations);
    for (int n = 0; n < operations; n++) begin
      eph_burst_addr_t b;
      logic [LineBits-1:0] line = random_line();
      logic [LineBytes-1:0] strobes = {$urandom, $urandom} & ~64'(1);
      eph_axi_txn t;
      int tries = 0;
      do begin
        b = rt_address();
        tries++;
      end while (!rt_free(b, 1) && tries < 50);
      if (tries >= 50) begin
        wait_cycles(4);
        continue;
      end
      be_write_busy[b] = be_write_busy.exists(b) ? be_write_busy[b] + 1 : 1;
      start_line_write($urandom_range(15), b, line, strobes, t);
      wait_done(t);
      tb_check(t.bresp == RespOkay, $sformatf("write at 0x%09x got response %0d", t.addr, t.bresp));
      be_image[b] = merge_line(be_expected(b), line, strobes);
      be_write_busy[b]--;
      rt_writes_done++;
    end
  endtask

  // random host reads and full and partial writes of random_traffic from twice its workers, half of them
  // writing partial lines only, with the scrub running over lines that the host does not use
  task automatic test_ecc_prep_empty_batch();
    localparam int Workers = 24;
    localparam int Operations = 60;

    set_watchdog(400_000);
    u_apb.write_ok(RegScrubBase, 32'h40_0000);
    u_apb.write_ok(RegScrubSize, 32'd4096);
    ecc_set_ctrl(1, 1);
    bring_up();
    pe_watch = 1;
    for (int w = 0; w < Workers; w++) begin
      automatic bit partial = w % 2;
      fork
        if (partial) pe_partial_writer(Operations);
        else rt_worker(Operations);
      join_none
    end
    wait fork;
    wait_quiet(400);
    pe_watch = 0;

    foreach (be_image[b])
      tb_check(dram_read_line(b) === be_image[b], $sformatf("DRAM line 0x%07x differs from the image", b));
    $display("ecc_prep_empty_batch: %0d reads, %0d writes, %0d Prep phases with an empty batch, %0d held past %0d cycles, longest %0d cycles",
             rt_reads_done, rt_writes_done, pe_empty_phases, pe_held_phases, PrepEmptyDwell, pe_dwell_max);
    ecc_expect(rt_reads_done > 0 && rt_writes_done > 0, "no traffic ran");
    ecc_expect(pe_empty_phases > 0, "no Prep phase formed an empty batch");
  endtask

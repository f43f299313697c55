  // partial writes started into a stream of host reads, one AR a cycle
  localparam int RmwWaitHostReads = 48;
  localparam int RmwWaitOffsets = 16;
  localparam int RmwWaitStep = 3;

  bit rmw_wait_watch = 0;
  longint rmw_wait_host_insert[$];
  longint rmw_wait_write_insert[$];
  longint rmw_wait_read_insert[$];
  eph_burst_addr_t rmw_wait_read_line[$];
  logic [RqEntries-1:0] rmw_wait_held_before = '0;
  eph_burst_addr_t [RqEntries-1:0] rmw_wait_burst_before = '0;

  // inserts into the host entries and into the read-modify-write entries, and the write inserts
  always @(posedge clk) begin
    if (rst_n && rmw_wait_watch) begin
      for (int i = 0; i < CFG.rq_depth + CFG.rmw_max; i++) begin
        if (!probe_rq_held[i] || (rmw_wait_held_before[i] && probe_rq_burst[i] == rmw_wait_burst_before[i]))
          continue;
        if (i < CFG.rq_depth) begin
          rmw_wait_host_insert.push_back(cycle);
        end else begin
          rmw_wait_read_insert.push_back(cycle);
          rmw_wait_read_line.push_back(probe_rq_burst[i]);
        end
      end
      if (probe_rmw_insert) rmw_wait_write_insert.push_back(cycle);
    end
    rmw_wait_held_before <= probe_rq_held;
    rmw_wait_burst_before <= probe_rq_burst;
  end

  function automatic int rmw_wait_hosts_between(input longint from_cycle, input longint to_cycle);
    int count = 0;
    foreach (rmw_wait_host_insert[i])
      if (rmw_wait_host_insert[i] >= from_cycle && rmw_wait_host_insert[i] < to_cycle) count++;
    return count;
  endfunction

  // one round: the host reads, then after offset cycles the partial writes, all checked for data
  task automatic rmw_wait_round(input int round, input int offset, input int writes, inout int worst_cycles,
                                inout int worst_hosts, inout int worst_held, inout int contested);
    eph_burst_addr_t host_lines[RmwWaitHostReads];
    logic [LineBits-1:0] host_data[RmwWaitHostReads];
    logic [1:0][1:0] host_resp[RmwWaitHostReads];
    eph_axi_txn reads[RmwWaitHostReads];
    eph_burst_addr_t lines[$];
    logic [LineBits-1:0] merged[$];
    ecc_line_t want[$];
    eph_axi_txn partial[$];
    int corrected;
    int flagged;

    foreach (host_lines[i]) begin
      host_lines[i] = ecc_line(i, (i / BankGroups) % 4, 2000 + 40 * round);
      eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(host_lines[i]), 1, host_data[i], host_resp[i], corrected,
                                         flagged);
    end
    for (int k = 0; k < writes; k++) begin
      eph_axi_txn t;
      eph_burst_addr_t b = ecc_line(k, k % 4, 6000 + 8 * round);
      logic [LineBits-1:0] data = random_line();
      logic [LineBytes-1:0] strobes = ecc_partial_strobes();
      lines.push_back(b);
      merged.push_back(merge_line(dram_read_line(b), data, strobes));
      want.push_back(eph_ecc_ref_pkg::ecc_ref_rmw_line(ecc_stored(b), data, strobes));
      t = u_axi.new_read(ecc_id(), byte_of(b), 1);
      t.data.push_back(data[255:0]);
      t.data.push_back(data[511:256]);
      t.strb.push_back(strobes[31:0]);
      t.strb.push_back(strobes[63:32]);
      partial.push_back(t);
    end

    rmw_wait_host_insert.delete();
    rmw_wait_write_insert.delete();
    rmw_wait_read_insert.delete();
    rmw_wait_read_line.delete();
    rmw_wait_watch = 1;
    foreach (reads[i]) begin
      reads[i] = u_axi.new_read($urandom_range(15), byte_of(host_lines[i]), 1);
      u_axi.start_read(reads[i]);
    end
    wait_cycles(offset);
    foreach (partial[k]) u_axi.start_write(partial[k]);
    foreach (reads[i]) wait_done(reads[i]);
    foreach (partial[k]) wait_done(partial[k]);
    ecc_drain();
    rmw_wait_watch = 0;

    // each partial write's read from its write insert to its own insert on the read queue
    ecc_expect(rmw_wait_write_insert.size() == writes,
               $sformatf("round %0d: %0d read-modify-write inserts seen for %0d partial writes", round,
                         rmw_wait_write_insert.size(), writes));
    for (int k = 0; k < writes && k < rmw_wait_write_insert.size(); k++) begin
      longint inserted = rmw_wait_write_insert[k];
      longint read_inserted = -1;
      int hosts;
      foreach (rmw_wait_read_line[i])
        if (read_inserted < 0 && rmw_wait_read_line[i] == lines[k] && rmw_wait_read_insert[i] >= inserted)
          read_inserted = rmw_wait_read_insert[i];
      if (read_inserted < 0) begin
        ecc_expect(0, $sformatf("round %0d: no read queue insert of line 0x%07x after its write", round, lines[k]));
        continue;
      end
      hosts = rmw_wait_hosts_between(inserted, read_inserted);
      if (hosts != 0) contested++;
      $display("ecc_rmw_read_wait: round %0d offset %2d write %0d of %0d: AW in cycle %0d, write inserted %0d cycles later, its read %0d cycles after that behind %0d host read inserts (%0d since the AW), B in cycle %0d",
               round, offset, k + 1, writes, partial[k].accept_cycle, inserted - partial[k].accept_cycle,
               read_inserted - inserted, hosts, rmw_wait_hosts_between(partial[k].accept_cycle, read_inserted),
               partial[k].done_cycle);
      if (inserted - partial[k].accept_cycle > worst_held) worst_held = int'(inserted - partial[k].accept_cycle);
      ecc_expect(hosts <= CFG.rq_depth,
                 $sformatf("round %0d: read of line 0x%07x waited behind %0d host read inserts, over the %0d entries",
                           round, lines[k], hosts, CFG.rq_depth));
      if (read_inserted - inserted > worst_cycles) worst_cycles = int'(read_inserted - inserted);
      if (hosts > worst_hosts) worst_hosts = hosts;
    end

    // exact data of every host read and every merged line
    foreach (reads[i])
      ecc_check_read(reads[i], host_data[i], host_resp[i][0], host_resp[i][1], $sformatf("round %0d host read %0d",
                                                                                        round, i));
    foreach (partial[k]) begin
      eph_axi_txn t;
      ecc_expect(partial[k].bresp == RespOkay, $sformatf("round %0d: partial write %0d answered %0d", round, k,
                                                         partial[k].bresp));
      ecc_expect_stored(lines[k], want[k], $sformatf("round %0d partial write %0d", round, k));
      ecc_read(lines[k], t);
      ecc_check_read(t, merged[k], RespOkay, RespOkay, $sformatf("round %0d read back %0d", round, k));
    end
  endtask

  // host reads inserted every cycle while read-modify-write reads wait for the read queue's insert port
  task automatic test_ecc_rmw_read_wait();
    ecc_counts_t start;
    int worst_cycles = 0;
    int worst_hosts = 0;
    int worst_held = 0;
    int contested = 0;
    int round = 0;
    int host_reads = 0;
    int partial_writes = 0;

    set_watchdog(800_000);
    ecc_bring_up();
    ecc_counts(start);

    // one partial write, then rmw_max of them back to back
    for (int pass = 0; pass < 2; pass++) begin
      int writes = pass == 0 ? 1 : int'(CFG.rmw_max);
      for (int step = 0; step < RmwWaitOffsets; step++) begin
        rmw_wait_round(round, step * RmwWaitStep, writes, worst_cycles, worst_hosts, worst_held, contested);
        host_reads += RmwWaitHostReads + writes;
        partial_writes += writes;
        round++;
      end
    end

    $display("ecc_rmw_read_wait: %0d rounds, longest read-modify-write read wait %0d cycles, most host read inserts ahead %0d, bound %0d (rq_depth), %0d reads waited behind host reads, longest AW to write insert %0d cycles",
             round, worst_cycles, worst_hosts, CFG.rq_depth, contested, worst_held);
    ecc_expect(contested != 0, "no read-modify-write read waited behind a host read insert");
    ecc_expect_steps(start, 0, 0, host_reads, partial_writes, "rmw_read_wait");
  endtask

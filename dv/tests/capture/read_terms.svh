  // DFI events of the read service, in controller cycles
  typedef struct {
    longint cycle;
    int bg;
    int bank;
    int row;
    int col;
  } rs_column_t;

  typedef struct {
    longint cycle;
    int bank;
    bit all_banks;
  } rs_refresh_t;

  typedef struct {
    longint start;
    longint stop;
  } rs_window_t;

  // cycles a read spends in each term, in print order
  typedef enum int {
    TermWait,
    TermRefresh,
    TermPrep,
    TermRead,
    TermUpdate,
    TermOrder,
    TermData,
    TermCount
  } rs_term_e;

  // state of the architecture's observed signals a cycle: update hold, refresh requested, Prep, Read
  localparam byte StateHold = 8'd1;
  localparam byte StateRequested = 8'd2;
  localparam byte StatePrep = 8'd4;
  localparam byte StateRead = 8'd8;

  localparam int IdleBound = 24;

  rs_column_t rs_rd[$];
  longint rs_rd_cycle[$];
  longint rs_wr_cycle[$];
  rs_refresh_t rs_refresh[$];
  rs_window_t rs_update[$];
  rs_window_t rs_gap[$];
  int rs_open_row[BankGroups*4];
  longint rs_last_command = -1;
  longint rs_wr_count = 0;
  rs_refresh_t rs_dwell[$];
  int rs_capture_col = 0;
  logic rs_update_seen = 1'b0;
  byte rs_state[$];
  longint rs_state_start = -1;
  longint rs_batch_cycle[$];
  longint rs_batch_keys[$][$];
  logic [CFG.rq_depth-1:0] rs_batch_seen = '0;
  longint rs_refresh_cycle[$];

  function automatic longint rs_key(input int bg, input int bank, input int row, input int col);
    return (longint'(row) << 16) | (longint'(bank) << 12) | (longint'(col) << 4) | longint'(bg);
  endfunction

  function automatic longint rs_key_of(input eph_axi_txn t);
    eph_dram_addr_t d = map_burst(eph_burst_addr_t'(t.addr >> 6), cfg_hash);
    return rs_key(int'(d.bg), int'(d.bank), int'(d.row), int'(d.col));
  endfunction

  // observed signals, by the names the architecture keeps stable
  always @(posedge clk) begin
    if (rst_n) begin
      logic [CFG.rq_depth-1:0] batch;
      byte state;
      batch = probe_batch;
      state = 0;
      if (probe_update_hold) state |= StateHold;
      if (|probe_ref_valid) state |= StateRequested;
      if (probe_mode == eph_sched_pkg::ModePrep) state |= StatePrep;
      if (probe_mode == eph_sched_pkg::ModeRead) state |= StateRead;
      if (rs_state_start < 0) rs_state_start = cycle;
      rs_state.push_back(state);
      if (batch != rs_batch_seen) begin
        // the block's variables are static, so the list is emptied for each snapshot
        longint keys[$];
        keys.delete();
        for (int i = 0; i < CFG.rq_depth; i++)
          if (batch[i])
            keys.push_back(rs_key(int'(probe_rq_addr[i].bg),
                                  int'(probe_rq_addr[i].bank),
                                  int'(probe_rq_addr[i].row),
                                  int'(probe_rq_addr[i].col)));
        rs_batch_cycle.push_back(cycle);
        rs_batch_keys.push_back(keys);
        rs_batch_seen = batch;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      bit any;
      any = 0;
      for (int p = 0; p < DfiPhases; p++) begin
        automatic eph_cmd_e cmd = eph_cmd_e'(dut_cmd[p]);
        automatic int bank = int'(dut_bank[p]);
        automatic int b = int'(dut_bg[p]) + BankGroups * bank;
        if (cmd == CmdNop) continue;
        any = 1;
        case (cmd)
          CmdAct: rs_open_row[b] = int'(dut_addr[p][RowBits-1:0]);
          CmdWr: begin
            rs_wr_cycle.push_back(cycle);
            rs_wr_count++;
            rs_capture_col = int'(dut_addr[p][9:4]);
            if (rs_dwell.size() == 0 || rs_dwell[$].bank != bank) rs_dwell.push_back('{cycle, bank, 1'b0});
          end
          CmdRd: begin
            rs_rd.push_back('{cycle, int'(dut_bg[p]), bank, rs_open_row[b], int'(dut_addr[p][9:4])});
            rs_rd_cycle.push_back(cycle);
          end
          CmdRefsb: begin
            rs_refresh.push_back('{cycle, bank, 1'b0});
            rs_refresh_cycle.push_back(cycle);
          end
          CmdRefab: begin
            rs_refresh.push_back('{cycle, -1, 1'b1});
            rs_refresh_cycle.push_back(cycle);
          end
          default: ;
        endcase
      end
      if (any) begin
        if (rs_last_command >= 0 && cycle - rs_last_command - 1 > IdleBound)
          rs_gap.push_back('{rs_last_command + 1, cycle});
        rs_last_command = cycle;
      end
      if (dfi_phyupd_req && !rs_update_seen) rs_update.push_back('{cycle, -1});
      if (!dfi_phyupd_req && !dfi_phyupd_ack && rs_update.size() != 0 && rs_update[$].stop < 0)
        rs_update[$].stop = cycle;
      rs_update_seen = dfi_phyupd_req;
    end
  end

  // read queue entries with the batch bit set
  function automatic int rs_batch_reads();
    int count = 0;
    for (int i = 0; i < CFG.rq_depth; i++) count += int'(probe_batch[i]);
    return count;
  endfunction

  // index of the first entry at or after t in a sorted queue
  function automatic int rs_first_at(ref longint times[$], input longint t);
    int low = 0;
    int high = times.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (times[middle] < t) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function automatic longint rs_last_before(ref longint times[$], input longint t);
    int i = rs_first_at(times, t) - 1;
    return (i < 0) ? -1 : times[i];
  endfunction

  // the RD of a one-line read: the first RD to its bank, row and column after the AR
  function automatic longint rs_rd_of(input eph_axi_txn t);
    eph_dram_addr_t d = map_burst(eph_burst_addr_t'(t.addr >> 6), cfg_hash);
    for (int i = rs_first_at(rs_rd_cycle, t.accept_cycle); i < rs_rd.size(); i++)
      if (rs_rd[i].bg == int'(d.bg) && rs_rd[i].bank == int'(d.bank) && rs_rd[i].row == int'(d.row) &&
          rs_rd[i].col == int'(d.col))
        return rs_rd[i].cycle;
    return -1;
  endfunction

  function automatic int rs_index_of(input eph_axi_txn t);
    eph_dram_addr_t d = map_burst(eph_burst_addr_t'(t.addr >> 6), cfg_hash);
    return int'(d.bank);
  endfunction

  // the read phase that holds an RD: its last WR before, and its first RD after that WR
  function automatic void rs_phase_of(input longint rd, output longint last_wr, output longint first_rd);
    last_wr = rs_last_before(rs_wr_cycle, rd);
    first_rd = rs_rd_cycle[rs_first_at(rs_rd_cycle, last_wr + 1)];
  endfunction

  // last RD of the read phase that holds rd, before the next WR
  function automatic longint rs_phase_end(input longint rd);
    int w = rs_first_at(rs_wr_cycle, rd + 1);
    longint next_wr = (w < rs_wr_cycle.size()) ? rs_wr_cycle[w] : cycle;
    return rs_rd_cycle[rs_first_at(rs_rd_cycle, next_wr) - 1];
  endfunction

  function automatic byte rs_state_at(input longint c);
    longint i = c - rs_state_start;
    return (i < 0 || i >= rs_state.size()) ? 8'd0 : rs_state[i];
  endfunction

  // a refresh of the index requested (the next refresh on the DFI is to it) or running
  function automatic bit rs_in_refresh(input longint c, input int index);
    int next = rs_first_at(rs_refresh_cycle, c);
    if ((rs_state_at(c) & StateRequested) != 0 && next < rs_refresh.size() &&
        (rs_refresh[next].all_banks || rs_refresh[next].bank == index))
      return 1;
    for (int i = next - 1; i >= 0; i--) begin
      longint length = (rs_refresh[i].all_banks ? cfg_timing.trfc : cfg_timing.trfcsb) / 4 + 1;
      if (c >= rs_refresh[i].cycle + cfg_timing.trfc / 4 + 1) break;
      if ((rs_refresh[i].all_banks || rs_refresh[i].bank == index) && c < rs_refresh[i].cycle + length) return 1;
    end
    return 0;
  endfunction

  // first cycle of the refresh request that a refresh command at c ends
  function automatic longint rs_request_start(input longint c);
    longint start = c;
    if (c < 0) return -1;
    while (start > rs_state_start && (rs_state_at(start - 1) & StateRequested) != 0 &&
           rs_first_at(rs_refresh_cycle, start - 1) == rs_first_at(rs_refresh_cycle, c))
      start--;
    return start;
  endfunction

  function automatic bit rs_in_batch(input longint c, input longint key);
    int i = rs_first_at(rs_batch_cycle, c + 1) - 1;
    if (i < 0) return 0;
    foreach (rs_batch_keys[i][k]) if (rs_batch_keys[i][k] == key) return 1;
    return 0;
  endfunction

  // every cycle from AR to first data in one term, in the architecture's order: update while the scheduler
  // is held, refresh of the read's index, wait to admission outside the batch, Prep, Read up to the RD, then
  // the return. R data returns in AR order, so after its RD a read may wait for the last beat of an older
  // one (older_done), which is split out of RD to data.
  function automatic void rs_terms(input eph_axi_txn t, output int terms[TermCount], output longint rd,
                                   input longint older_done = -1);
    int in_write;
    rs_terms_write(t, terms, rd, in_write, older_done);
  endfunction

  // the same, with the Read cycles in which the mode was Write
  function automatic void rs_terms_write(input eph_axi_txn t, output int terms[TermCount], output longint rd,
                                         output int in_write, input longint older_done = -1);
    int index = rs_index_of(t);
    longint key = rs_key_of(t);
    foreach (terms[i]) terms[i] = 0;
    in_write = 0;
    rd = rs_rd_of(t);
    if (rd < 0) return;
    for (longint c = t.accept_cycle; c < t.first_data_cycle; c++) begin
      if (c >= rd && c <= older_done) terms[TermOrder]++;
      else if (c >= rd) terms[TermData]++;
      else if ((rs_state_at(c) & StateHold) != 0) terms[TermUpdate]++;
      else if (rs_in_refresh(c, index)) terms[TermRefresh]++;
      else if (!rs_in_batch(c, key)) terms[TermWait]++;
      else if ((rs_state_at(c) & StatePrep) != 0) terms[TermPrep]++;
      else begin
        terms[TermRead]++;
        if ((rs_state_at(c) & StateRead) == 0) in_write++;
      end
    end
  endfunction

  // DFI cycles without a command between from and to, outside updates: the longest run and the sum of runs
  // over the idle bound
  function automatic void rs_idle(input longint from, input longint to, output longint longest,
                                  output longint total);
    longest = 0;
    total = 0;
    foreach (rs_gap[i]) begin
      longint start = (rs_gap[i].start > from) ? rs_gap[i].start : from;
      longint stop = (rs_gap[i].stop < to) ? rs_gap[i].stop : to;
      bit in_update = 0;
      if (stop <= start) continue;
      foreach (rs_update[u])
        if (rs_update[u].start <= stop && (rs_update[u].stop < 0 || rs_update[u].stop + 16 >= start)) in_update = 1;
      if (in_update) continue;
      if (stop - start > longest) longest = stop - start;
      total += stop - start;
    end
  endfunction

  // last beat of the reads accepted before t
  function automatic longint rs_older_done(input eph_axi_txn reads[$], input eph_axi_txn t);
    longint done = -1;
    foreach (reads[i])
      if (reads[i].accept_cycle >= 0 && reads[i].accept_cycle < t.accept_cycle && reads[i].done_cycle > done)
        done = reads[i].done_cycle;
    return done;
  endfunction

  // one line a read, slowest first
  task automatic rs_print_slowest(input string label, input eph_axi_txn reads[$], input int count);
    bit shown[int];
    $display("%s: %0d slowest host reads, cycles in wait to admission, refresh, Prep, Read, update, return order, RD to data:",
             label, count);
    for (int n = 0; n < count && n < reads.size(); n++) begin
      int slowest = -1;
      longint latency = -1;
      int terms[TermCount];
      int in_write;
      longint rd;
      foreach (reads[i])
        if (!shown.exists(i) && reads[i].first_data_cycle - reads[i].accept_cycle > latency) begin
          slowest = i;
          latency = reads[i].first_data_cycle - reads[i].accept_cycle;
        end
      shown[slowest] = 1;
      rs_terms_write(reads[slowest], terms, rd, in_write, rs_older_done(reads, reads[slowest]));
      $display("  AR %7d index %0d latency %4d: %4d %4d %4d %4d %4d %4d %4d, %0d of Read in Write%s",
               reads[slowest].accept_cycle, rs_index_of(reads[slowest]), latency, terms[0], terms[1], terms[2],
               terms[3], terms[4], terms[5], terms[6], in_write, rd < 0 ? ", no RD found" : "");
    end
  endtask

  // latency of every read against the limit
  function automatic longint rs_check_latency(input string label, input eph_axi_txn reads[$]);
    longint worst = 0;
    foreach (reads[i]) begin
      longint latency = reads[i].first_data_cycle - reads[i].accept_cycle;
      if (latency > worst) worst = latency;
      if (latency > LatencyLimit)
        cap_fail($sformatf("%s: read at 0x%0h accepted in cycle %0d waited %0d cycles", label, reads[i].addr,
                           reads[i].accept_cycle, latency));
    end
    return worst;
  endfunction

  // capture's arrivals at the merger less its WRs, in bursts
  function automatic longint rs_backlog();
    return u_dfi_trace.released_total / 2 - rs_wr_count;
  endfunction

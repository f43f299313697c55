  // expected DRAM contents per 64-byte line, filled from the device on first use
  logic [LineBits-1:0] be_image[eph_burst_addr_t];
  int be_write_busy[eph_burst_addr_t];
  int be_read_busy[eph_burst_addr_t];
  int unsigned be_checks = 0;

  function automatic logic [AddrWidth-1:0] byte_of(input eph_burst_addr_t b);
    return {b, 6'd0};
  endfunction

  function automatic logic [LineBits-1:0] be_expected(input eph_burst_addr_t b);
    if (!be_image.exists(b)) be_image[b] = dram_read_line(b);
    return be_image[b];
  endfunction

  function automatic logic [LineBits-1:0] random_line();
    logic [LineBits-1:0] line;
    for (int w = 0; w < LineBits / 32; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [LineBytes-1:0] random_strobes();
    logic [LineBytes-1:0] strobes;
    case ($urandom_range(3))
      0: strobes = '1;
      1: strobes = {$urandom, $urandom};
      2: strobes = 64'hffff_ffff << (32 * $urandom_range(1));
      default: strobes = 64'(1) << $urandom_range(63);
    endcase
    return strobes;
  endfunction

  // one line as two AXI beats, strobes per byte
  task automatic start_line_write(input int id, input eph_burst_addr_t b, input logic [LineBits-1:0] line,
                                  input logic [LineBytes-1:0] strobes, output eph_axi_txn t);
    t = u_axi.new_read(id, byte_of(b), 1);
    t.data.push_back(line[255:0]);
    t.data.push_back(line[511:256]);
    t.strb.push_back(strobes[31:0]);
    t.strb.push_back(strobes[63:32]);
    u_axi.start_write(t);
  endtask

  function automatic logic [LineBits-1:0] merge_line(input logic [LineBits-1:0] old_line,
                                                     input logic [LineBits-1:0] new_line,
                                                     input logic [LineBytes-1:0] strobes);
    logic [LineBits-1:0] line = old_line;
    for (int i = 0; i < LineBytes; i++) if (strobes[i]) line[8*i+:8] = new_line[8*i+:8];
    return line;
  endfunction

  function automatic logic [LineBits-1:0] read_line_of(input eph_axi_txn t, input int first_beat = 0);
    logic [LineBits-1:0] line = '0;
    if (t.data.size() > first_beat) line[255:0] = t.data[first_beat];
    if (t.data.size() > first_beat + 1) line[511:256] = t.data[first_beat+1];
    return line;
  endfunction

  task automatic wait_done(input eph_axi_txn t, input int limit = 20000);
    int waited = 0;
    while (!t.done && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!t.done) tb_error($sformatf("%s ID %0d at 0x%09x not done after %0d cycles", t.write ? "write" : "read",
                                    t.id, t.addr, limit));
  endtask

  task automatic check_read_line(input eph_axi_txn t, input logic [LineBits-1:0] expected, input string what);
    logic [LineBits-1:0] seen = read_line_of(t);
    be_checks++;
    if (t.resp.size() != 2 || t.resp[0] != RespOkay || t.resp[1] != RespOkay)
      tb_error($sformatf("%s: read at 0x%09x has %0d beats, first response %0d", what, t.addr, t.resp.size(),
                         t.resp.size() > 0 ? t.resp[0] : 2'd0));
    else if (seen !== expected)
      tb_error($sformatf("%s: read at 0x%09x returned\n  %0128x\n  expected\n  %0128x", what, t.addr, seen,
                         expected));
  endtask

  // device command log helpers
  function automatic int find_command(input longint from_t, input eph_cmd_e cmd, input int bg, input int bank,
                                      input int row = -1, input int col = -1);
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t < from_t || entry.cmd != cmd) continue;
      if (bg >= 0 && entry.bg != bg) continue;
      if (bank >= 0 && entry.bank != bank) continue;
      if (row >= 0 && entry.row != row) continue;
      if (col >= 0 && entry.col != col) continue;
      return i;
    end
    return -1;
  endfunction

  function automatic longint command_time(input int index);
    return index < 0 ? -1 : u_phy.u_device.log[index].t;
  endfunction

  function automatic int count_commands(input longint from_t, input longint to_t, input eph_cmd_e cmd,
                                        input int bg, input int bank);
    int n = 0;
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t >= from_t && entry.t <= to_t && entry.cmd == cmd && (bg < 0 || entry.bg == bg) &&
          (bank < 0 || entry.bank == bank))
        n++;
    end
    return n;
  endfunction

  // The column commands of the device log, classed as ROW_HITS, ROW_MISSES and ROW_CONFLICTS count
  // them: the first RD or WR on a bank after an ACT, of a request or of the init table, is a miss or a
  // conflict, and every later one a hit. The bank state is followed from the first entry of the log,
  // so the log must reach back to reset. Only the scheduler's closes count. A first command whose bank
  // the scheduler last closed with a PRE may be either, because a refresh's PRE looks the same on the
  // bus; after its PREab or REFab, or with no close since reset, it is a miss.
  typedef struct {
    int columns;
    int hits;
    int firsts;
    int after_pre;
  } row_class_t;

  function automatic row_class_t row_classes();
    row_class_t r = '{default: 0};
    bit first_pending[NumBanks] = '{default: 0};
    bit closed_by_pre[NumBanks] = '{default: 0};
    bit act_after_pre[NumBanks] = '{default: 0};
    if (u_phy.u_device.log.size() >= u_phy.u_device.log_limit)
      tb_error($sformatf("device log cut at %0d entries, row classes unknown", u_phy.u_device.log_limit));
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      int key = entry.bg * BanksPerGroup + entry.bank;
      unique case (entry.cmd)
        CmdAct: begin
          first_pending[key] = 1'b1;
          act_after_pre[key] = closed_by_pre[key];
        end
        CmdPre: if (!entry.from_table) closed_by_pre[key] = 1'b1;
        CmdPreab, CmdRefab: if (!entry.from_table) closed_by_pre = '{default: 0};
        CmdRd, CmdWr: begin
          r.columns++;
          if (first_pending[key]) begin
            r.firsts++;
            if (act_after_pre[key]) r.after_pre++;
          end else begin
            r.hits++;
          end
          first_pending[key] = 1'b0;
        end
        default: ;
      endcase
    end
    return r;
  endfunction

  // ROW_HITS, ROW_MISSES and ROW_CONFLICTS against the classes of the column commands in the device log
  // since reset, read with the bus quiet
  task automatic expect_row_classes(input string what);
    row_class_t r = row_classes();
    int unsigned columns = u_phy.u_device.count_rd + u_phy.u_device.count_wr;
    logic [31:0] hits;
    logic [31:0] misses;
    logic [31:0] conflicts;
    u_apb.read_ok(RegRowHits, hits);
    u_apb.read_ok(RegRowMisses, misses);
    u_apb.read_ok(RegRowConflicts, conflicts);
    if (u_phy.u_device.count_rd + u_phy.u_device.count_wr != columns) begin
      tb_error($sformatf("%s: %0d column commands while the row counters were read", what,
                         u_phy.u_device.count_rd + u_phy.u_device.count_wr - columns));
      return;
    end
    $display("%s: ROW_HITS %0d, ROW_MISSES %0d, ROW_CONFLICTS %0d; log: %0d column commands, %0d hits, %0d first after an ACT (%0d after a PRE of the bank)",
             what, hits, misses, conflicts, r.columns, r.hits, r.firsts, r.after_pre);
    tb_check(longint'(hits) == longint'(r.hits),
             $sformatf("%s: ROW_HITS %0d, the log has %0d column commands after an earlier one on the bank's row", what,
                       hits, r.hits));
    tb_check(longint'(misses) + longint'(conflicts) == longint'(r.firsts),
             $sformatf("%s: ROW_MISSES %0d + ROW_CONFLICTS %0d, the log has %0d first column commands after an ACT",
                       what, misses, conflicts, r.firsts));
    tb_check(longint'(conflicts) <= longint'(r.after_pre),
             $sformatf("%s: ROW_CONFLICTS %0d, only %0d first column commands follow a PRE of their bank", what,
                       conflicts, r.after_pre));
  endtask

  function automatic void print_log(input longint from_t, input int max_lines = 40);
    int shown = 0;
    foreach (u_phy.u_device.log[i]) begin
      cmd_log_t entry = u_phy.u_device.log[i];
      if (entry.t < from_t || shown >= max_lines) continue;
      $display("  clock %0d (slot %0d) %s bg%0d ba%0d row %0d col %0d", entry.t, entry.t % 4, entry.cmd.name(),
               entry.bg, entry.bank, entry.row, entry.col);
      shown++;
    end
  endfunction

  // blocks the scheduler through a PHY update
  task automatic hold_scheduler();
    int waited;
    u_phy.phyupd_begin(int'(cfg_policy.phyupd_limit), waited);
  endtask

  task automatic release_scheduler();
    u_phy.phyupd_end();
  endtask

  task automatic wait_accepted(input eph_axi_txn t, input int limit = 2000);
    int waited = 0;
    while (t.accept_cycle < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (t.accept_cycle < 0) tb_error($sformatf("AXI request at 0x%09x not accepted", t.addr));
  endtask

  task automatic wait_quiet(input int cycles = 200);
    u_axi.wait_idle();
    wait_cycles(cycles);
  endtask

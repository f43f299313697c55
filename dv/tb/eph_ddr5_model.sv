module eph_ddr5_model
  import eph_pkg::*;
  import eph_tb_pkg::*;
  import eph_ecc_ref_pkg::*;
#(
    parameter bit Ecc = 0
) ();

  // a beat as stored, 32 data bits and on the ECC build 8 check bits above them
  localparam int BeatBits = Ecc ? RefEccBeatBits : RefEccDataBits;
  localparam int StoredBits = RefEccBeats * BeatBits;

  localparam longint Never = -64'sd1_000_000_000;
  // a round that fell due this close to SRE is not counted as owed: the block's interval may start a
  // cycle after the device's, and the round may fall due while the owed ones are paid
  localparam longint RefreshPhaseSlack = 8;
  // the init player may stretch a wait after a bank change by a few cycles
  localparam longint InitStretch = 16;
  // tPPD is fixed by JESD79-5 and not part of the timing set
  localparam int Tppd = 2;

  eph_timing_t timing = EphTimingDdr5_4800;
  int refresh_limit = 4;
  int unsigned errors = 0;
  int unsigned max_errors_shown = 50;
  bit verbose = 0;
  bit quiet = 0;
  bit log_enable = 1;
  int log_limit = 200000;
  cmd_log_t log[$];

  // bank state
  bit bank_open[NumBanks];
  int bank_row[NumBanks];
  longint act_t[NumBanks];
  longint pre_t[NumBanks];
  longint rd_t[NumBanks];
  longint wr_t[NumBanks];
  longint act_bg[BankGroups];
  longint rd_bg[BankGroups];
  longint wr_bg[BankGroups];
  longint act_any;
  longint rd_any;
  longint wr_any;
  longint refab_t;
  longint refsb_t[BanksPerGroup];
  longint refsb_any;
  longint pre_any;
  longint faw[$];

  // power state
  bit power_down;
  bit self_refresh;
  longint entry_t;
  longint exit_t;
  int exit_delay;
  string exit_name = "";

  // init sequence
  bit initialized = 0;
  init_entry_t init_table[$];
  int init_index = 0;
  longint init_prev_t;
  int init_prev_wait;
  eph_cmd_e init_prev_cmd;
  bit init_held = 0;
  longint init_first_t;
  // commands before this clock are the scheduler's, still leaving its pipeline when RUN_INIT lands
  longint init_after = Never;

  // refresh accounting per bank index
  bit refresh_running = 0;
  longint next_tick;
  longint last_tick = Never;
  int debt[BanksPerGroup];
  int max_debt = 0;
  int min_debt = 0;
  bit round_done[BanksPerGroup];

  // counters
  int unsigned count_act = 0;
  int unsigned count_pre = 0;
  int unsigned count_rd = 0;
  int unsigned count_wr = 0;
  int unsigned count_refab = 0;
  int unsigned count_refsb = 0;
  int unsigned count_preab = 0;
  int unsigned count_pde = 0;
  int unsigned count_pdx = 0;
  int unsigned count_sre = 0;
  int unsigned count_srx = 0;

  // sparse data, keyed by {row, bank, bg, col}
  logic [StoredBits-1:0] mem[longint];

  // On the ECC build untouched lines hold codewords of their pattern when the memory counts as
  // filled, and mostly non-codewords otherwise
  bit untouched_codewords = 0;

  // random single-bit upsets on the way out of a RD, in a beat that reads clean, so the stored line
  // keeps its data and a test's expected data stays valid
  int unsigned upset_per_million = 0;
  int unsigned upsets = 0;

  // stuck bits, keyed by location and beat
  typedef struct {
    logic [BeatBits-1:0] mask;
    logic [BeatBits-1:0] value;
  } stuck_t;
  stuck_t stuck[longint];

  function automatic void clear_state();
    for (int b = 0; b < NumBanks; b++) begin
      bank_open[b] = 0;
      bank_row[b] = -1;
      act_t[b] = Never;
      pre_t[b] = Never;
      rd_t[b] = Never;
      wr_t[b] = Never;
    end
    for (int g = 0; g < BankGroups; g++) begin
      act_bg[g] = Never;
      rd_bg[g] = Never;
      wr_bg[g] = Never;
    end
    for (int k = 0; k < BanksPerGroup; k++) begin
      refsb_t[k] = Never;
      debt[k] = 0;
      round_done[k] = 0;
    end
    act_any = Never;
    rd_any = Never;
    wr_any = Never;
    refab_t = Never;
    refsb_any = Never;
    pre_any = Never;
    faw.delete();
    power_down = 0;
    self_refresh = 0;
    entry_t = Never;
    exit_t = Never;
    exit_delay = 0;
    exit_name = "";
  endfunction

  initial begin
    clear_state();
    if ($test$plusargs("ddr5_verbose")) verbose = 1;
  end

  function automatic void set_timing(input eph_timing_t t, input int limit);
    timing = t;
    refresh_limit = limit;
  endfunction

  // the init table must be seen in order before any ordinary command
  function automatic void expect_init(input init_entry_t table_entries[$]);
    init_table = table_entries;
    init_index = 0;
    initialized = 0;
    init_held = 0;
    init_after = Never;
    refresh_running = 0;
  endfunction

  function automatic void clear_log();
    log.delete();
  endfunction

  function automatic void violation(input longint t, input string what);
    errors++;
    if (quiet) $display("%t ddr5: clock %0d: %s (expected)", $time, t, what);
    else if (errors <= max_errors_shown) $error("ddr5: clock %0d: %s", t, what);
  endfunction

  function automatic longint key(input int bank_id, input int row, input int col);
    return (longint'(row) << 11) | (longint'(bank_id) << 6) | longint'(col);
  endfunction

  function automatic string bank_name(input int bank_id);
    return $sformatf("bg%0d ba%0d", bank_id % BankGroups, bank_id / BankGroups);
  endfunction

  function automatic void need(input longint t, input longint since, input int spacing,
                               input string what);
    if (since != Never && t - since < longint'(spacing))
      violation(t, $sformatf("%s %0d < %0d", what, t - since, spacing));
  endfunction

  // untouched lines read back a pattern unique to the location
  function automatic logic [LineBits-1:0] initial_line(input longint location);
    /* verilator no_inline_task */
    logic [LineBits-1:0] line;
    for (int w = 0; w < LineBits / 32; w++)
      line[32*w+:32] = 32'hd5a0_0000 ^ 32'(location * 16 + w) ^ (32'(w) << 27);
    return line;
  endfunction

  function automatic logic [BeatBits-1:0] make_beat(input logic [RefEccDataBits-1:0] data,
                                                    input logic [RefEccCheckBits-1:0] check);
    /* verilator no_inline_task */
    return BeatBits'({check, data});
  endfunction

  function automatic logic [LineBits-1:0] line_data(input logic [StoredBits-1:0] line);
    return Ecc ? ecc_ref_line_data(RefEccStoredBits'(line)) : LineBits'(line);
  endfunction

  // check bits of an untouched line follow the location too, so most of its beats are not codewords
  function automatic logic [StoredBits-1:0] initial_stored(input longint location);
    logic [LineBits-1:0] data = initial_line(location);
    logic [StoredBits-1:0] line;
    if (untouched_codewords) return StoredBits'(ecc_ref_encode_line(data));
    for (int i = 0; i < RefEccBeats; i++)
      line[BeatBits*i+:BeatBits] = make_beat(data[RefEccDataBits*i+:RefEccDataBits],
                                             8'h6c ^ 8'(location * 5 + i));
    return line;
  endfunction

  function automatic logic [StoredBits-1:0] stored(input longint location);
    return mem.exists(location) ? mem[location] : initial_stored(location);
  endfunction

  function automatic longint stuck_key(input longint location, input int beat);
    /* verilator no_inline_task */
    return location * RefEccBeats + longint'(beat);
  endfunction

  // what a RD returns, stuck bits applied
  function automatic logic [StoredBits-1:0] read_burst(input longint location);
    logic [StoredBits-1:0] line = stored(location);
    for (int i = 0; i < RefEccBeats; i++)
      if (stuck.exists(stuck_key(location, i)))
        line[BeatBits*i+:BeatBits] = (line[BeatBits*i+:BeatBits] & ~stuck[stuck_key(location, i)].mask) |
                                     stuck[stuck_key(location, i)].value;
    return line;
  endfunction

  // the ECC build never masks a write, and the PHY model flags a mask there
  function automatic void write_burst(input longint location, input logic [StoredBits-1:0] data,
                                      input logic [LineBytes-1:0] mask);
    logic [StoredBits-1:0] line = stored(location);
    if (Ecc) line = data;
    else for (int i = 0; i < LineBytes; i++) if (!mask[i]) line[8*i+:8] = data[8*i+:8];
    mem[location] = line;
  endfunction

  function automatic logic [LineBits-1:0] backdoor_read(input int bank_id, input int row,
                                                        input int col);
    return line_data(read_burst(key(bank_id, row, col)));
  endfunction

  function automatic logic [StoredBits-1:0] backdoor_read_stored(input int bank_id, input int row,
                                                                 input int col);
    return read_burst(key(bank_id, row, col));
  endfunction

  // on the ECC build every beat that takes a byte is written with fresh check bits
  function automatic void backdoor_write(input int bank_id, input int row, input int col,
                                         input logic [LineBits-1:0] data,
                                         input logic [LineBytes-1:0] mask);
    longint location = key(bank_id, row, col);
    logic [StoredBits-1:0] line = stored(location);
    logic [LineBits-1:0] merged = line_data(line);
    for (int i = 0; i < LineBytes; i++) if (!mask[i]) merged[8*i+:8] = data[8*i+:8];
    for (int i = 0; i < RefEccBeats; i++) begin
      logic [RefEccBeatBits-1:0] beat = ecc_ref_encode(merged[RefEccDataBits*i+:RefEccDataBits]);
      if (mask[4*i+:4] != '1) line[BeatBits*i+:BeatBits] = make_beat(beat[RefEccDataBits-1:0],
                                                                     beat[RefEccDataBits+:8]);
    end
    mem[location] = line;
  endfunction

  function automatic void backdoor_write_stored(input int bank_id, input int row, input int col,
                                                input logic [StoredBits-1:0] line);
    mem[key(bank_id, row, col)] = line;
  endfunction

  // a one-time upset of a stored beat, undone by the next write of the beat
  function automatic void flip_bits(input int bank_id, input int row, input int col, input int beat,
                                    input logic [BeatBits-1:0] bits);
    longint location = key(bank_id, row, col);
    logic [StoredBits-1:0] line = stored(location);
    line[BeatBits*beat+:BeatBits] ^= bits;
    mem[location] = line;
  endfunction

  function automatic logic [StoredBits-1:0] read_upset(input logic [StoredBits-1:0] line);
    int beat;
    if (!Ecc || upset_per_million == 0 || $urandom_range(999_999) >= upset_per_million) return line;
    beat = $urandom_range(RefEccBeats - 1);
    if (ecc_ref_syndrome(RefEccBeatBits'(line[BeatBits*beat+:BeatBits])) != '0) return line;
    line[BeatBits*beat+$urandom_range(BeatBits-1)] ^= 1'b1;
    upsets++;
    return line;
  endfunction

  // bits of a beat that every read returns at value, whatever is written, until released
  function automatic void stick_bits(input int bank_id, input int row, input int col, input int beat,
                                     input logic [BeatBits-1:0] mask,
                                     input logic [BeatBits-1:0] value);
    stuck[stuck_key(key(bank_id, row, col), beat)] = '{mask: mask, value: value & mask};
  endfunction

  function automatic void release_bits(input int bank_id, input int row, input int col,
                                       input int beat);
    stuck.delete(stuck_key(key(bank_id, row, col), beat));
  endfunction

  function automatic void release_all();
    stuck.delete();
  endfunction

  // refresh deadlines, called once per DRAM clock group
  function automatic void tick(input longint t);
    if (!refresh_running) return;
    while (t >= next_tick) begin
      if (verbose) $display("%t ddr5: clock %0d refresh interval, debt %0d %0d %0d %0d%s", $time, next_tick,
                            debt[0], debt[1], debt[2], debt[3], self_refresh ? string'(", frozen") : string'(""));
      if (!self_refresh) begin
        for (int k = 0; k < BanksPerGroup; k++) begin
          debt[k]++;
          if (debt[k] > max_debt) max_debt = debt[k];
          if (debt[k] > refresh_limit)
            violation(next_tick, $sformatf("missed refresh of bank index %0d (debt %0d, limit %0d)%s",
                                           k, debt[k], refresh_limit,
                                           power_down ? string'(" in power-down") : string'("")));
        end
        last_tick = next_tick;
      end
      next_tick += longint'(timing.trefi);
    end
  endfunction

  function automatic void pay_refresh(input longint t, input int index);
    debt[index]--;
    if (debt[index] < min_debt) min_debt = debt[index];
    if (debt[index] < -refresh_limit)
      violation(t, $sformatf("bank index %0d refreshed ahead by %0d, limit %0d", index,
                             -debt[index], refresh_limit));
  endfunction

  function automatic void push_faw(input longint t);
    if (faw.size() == 4) begin
      need(t, faw[0], timing.tfaw, "tFAW");
      void'(faw.pop_front());
    end
    faw.push_back(t);
  endfunction

  function automatic void precharge(input longint t, input int b);
    need(t, act_t[b], timing.tras, {"tRAS ", bank_name(b)});
    need(t, rd_t[b], timing.trtp, {"tRTP ", bank_name(b)});
    need(t, wr_t[b], timing.tcwl + 8 + timing.twr, {"write to PRE ", bank_name(b)});
    bank_open[b] = 0;
    pre_t[b] = t;
  endfunction

  // every bank idle, refresh done and write data recovered
  function automatic void power_entry(input longint t, input string name);
    for (int i = 0; i < NumBanks; i++)
      if (bank_open[i]) violation(t, {name, " with open ", bank_name(i)});
    need(t, pre_any, timing.trp, {"tRP before ", name});
    need(t, refab_t, timing.trfc, {"tRFC before ", name});
    need(t, refsb_any, timing.trfcsb, {"tRFCsb before ", name});
    need(t, wr_any, timing.tcwl + 8 + timing.twr, {"write data and tWR before ", name});
  endfunction

  function automatic bit init_expects(input eph_cmd_e cmd);
    return init_index < init_table.size() && init_table[init_index].cmd == cmd;
  endfunction

  function automatic void check_init(input longint t, input eph_cmd_e cmd, input int bg,
                                     input int bank, input logic [DfiAddrWidth-1:0] addr);
    init_entry_t entry;
    if (init_index >= init_table.size()) begin
      violation(t, $sformatf("%s before init", cmd.name()));
      return;
    end
    entry = init_table[init_index];
    if (entry.cmd != cmd || int'(entry.bg) != bg || int'(entry.bank) != bank || entry.addr != addr)
      violation(t, $sformatf("init entry %0d is %s bg%0d ba%0d 0x%05x, expected %s bg%0d ba%0d 0x%05x",
                             init_index, cmd.name(), bg, bank, addr, entry.cmd.name(), entry.bg,
                             entry.bank, entry.addr));
    // waits are minimum spacings, stretched only after a bank change or by a PHY update
    if (init_index > 0) begin
      longint stretch = (init_prev_cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefab}) ? InitStretch : 0;
      if (t - init_prev_t < longint'(init_prev_wait) ||
          (!init_held && t - init_prev_t > longint'(init_prev_wait) + stretch))
        violation(t, $sformatf("init entry %0d came %0d clocks after the previous one, table wait %0d",
                               init_index, t - init_prev_t, init_prev_wait));
    end
    if (init_index == 0) init_first_t = t;
    init_held = 0;
    init_prev_t = t;
    init_prev_wait = entry.wait_clocks;
    init_prev_cmd = entry.cmd;
    init_index++;
    if (init_index == init_table.size()) begin
      initialized = 1;
      refresh_running = 1;
      next_tick = t + longint'(entry.wait_clocks) + longint'(timing.trefi);
      for (int k = 0; k < BanksPerGroup; k++) begin
        debt[k] = 0;
        round_done[k] = 0;
      end
    end
  endfunction

  // one decoded command; returns the data location of a RD or WR, -1 otherwise
  function automatic longint command(input longint t, input eph_cmd_e cmd, input int bg,
                                     input int bank, input logic [DfiAddrWidth-1:0] addr);
    int b = bank * BankGroups + bg;
    int col = int'(addr[9:4]);
    longint location = -1;
    cmd_log_t entry;

    if (cmd == CmdNop) return -1;
    if (verbose) $display("%t ddr5: clock %0d %s bg%0d ba%0d 0x%05x", $time, t, cmd.name(), bg, bank, addr);

    // the block's own exit from a power state comes ahead of a table played from it
    entry.from_table = 1'b0;
    if (!initialized && t >= init_after && !((cmd == CmdPdx || cmd == CmdSrx) && !init_expects(cmd))) begin
      check_init(t, cmd, bg, bank, addr);
      entry.from_table = 1'b1;
    end

    // power states
    if (entry_t != Never && t - entry_t < longint'(timing.tcpded))
      violation(t, $sformatf("%s %0d clocks after PDE or SRE, tCPDED %0d", cmd.name(), t - entry_t,
                             timing.tcpded));
    if (self_refresh && cmd != CmdSrx) violation(t, {cmd.name(), " in self-refresh"});
    else if (power_down && cmd != CmdPdx) violation(t, {cmd.name(), " in power-down"});
    else if (exit_t != Never && t - exit_t < longint'(exit_delay))
      violation(t, $sformatf("%s %0d clocks after %s, %s %0d", cmd.name(), t - exit_t,
                             exit_name == "tXP" ? "PDX" : "SRX", exit_name, exit_delay));

    case (cmd)
      CmdAct: begin
        if (bank_open[b]) violation(t, {"ACT to open ", bank_name(b)});
        need(t, pre_t[b], timing.trp, {"tRP ", bank_name(b)});
        need(t, act_t[b], timing.trc, {"tRC ", bank_name(b)});
        need(t, act_bg[bg], timing.trrd_l, {"tRRD_L ", bank_name(b)});
        need(t, act_any, timing.trrd_s, "tRRD_S");
        need(t, refab_t, timing.trfc, "tRFC");
        need(t, refsb_t[bank], timing.trfcsb, {"tRFCsb ", bank_name(b)});
        need(t, refsb_any, timing.trefsbrd, "tREFSBRD");
        push_faw(t);
        bank_open[b] = 1;
        bank_row[b] = int'(addr[RowBits-1:0]);
        act_t[b] = t;
        act_bg[bg] = t;
        act_any = t;
        count_act++;
      end
      CmdRd: begin
        if (!bank_open[b]) violation(t, {"RD to closed ", bank_name(b)});
        need(t, act_t[b], timing.trcd, {"tRCD ", bank_name(b)});
        need(t, rd_bg[bg], timing.tccd_l, {"tCCD_L read ", bank_name(b)});
        need(t, rd_any, timing.tccd_s, "tCCD_S read");
        need(t, wr_bg[bg], timing.tcwl + 8 + timing.twtr_l, {"write to read (tWTR_L) ", bank_name(b)});
        need(t, wr_any, timing.tcwl + 8 + timing.twtr_s, "write to read (tWTR_S)");
        rd_t[b] = t;
        rd_bg[bg] = t;
        rd_any = t;
        location = key(b, bank_row[b], col);
        count_rd++;
      end
      CmdWr: begin
        if (!bank_open[b]) violation(t, {"WR to closed ", bank_name(b)});
        need(t, act_t[b], timing.trcd, {"tRCD ", bank_name(b)});
        need(t, wr_bg[bg], timing.tccd_l_wr, {"tCCD_L_WR ", bank_name(b)});
        need(t, wr_any, timing.tccd_s, "tCCD_S write");
        need(t, rd_any, int'(timing.tcl) - int'(timing.tcwl) + 10, "read to write");
        wr_t[b] = t;
        wr_bg[bg] = t;
        wr_any = t;
        location = key(b, bank_row[b], col);
        count_wr++;
      end
      CmdPre: begin
        need(t, pre_any, Tppd, "tPPD");
        if (bank_open[b]) precharge(t, b);
        pre_any = t;
        count_pre++;
      end
      CmdPreab: begin
        need(t, pre_any, Tppd, "tPPD");
        for (int i = 0; i < NumBanks; i++) if (bank_open[i]) precharge(t, i);
        pre_any = t;
        count_preab++;
      end
      CmdRefab: begin
        for (int i = 0; i < NumBanks; i++) begin
          if (bank_open[i]) violation(t, {"REFab with open ", bank_name(i)});
          need(t, pre_t[i], timing.trp, {"tRP before REFab ", bank_name(i)});
        end
        need(t, refab_t, timing.trfc, "tRFC before REFab");
        for (int k = 0; k < BanksPerGroup; k++) begin
          need(t, refsb_t[k], timing.trfcsb, "tRFCsb before REFab");
          round_done[k] = 0;
          if (initialized) pay_refresh(t, k);
        end
        refab_t = t;
        count_refab++;
      end
      CmdRefsb: begin
        if (!timing.fgr_mode) violation(t, "REFsb in normal refresh mode");
        for (int g = 0; g < BankGroups; g++) begin
          int i = bank * BankGroups + g;
          if (bank_open[i]) violation(t, {"REFsb with open ", bank_name(i)});
          need(t, pre_t[i], timing.trp, {"tRP before REFsb ", bank_name(i)});
        end
        need(t, refab_t, timing.trfc, "tRFC before REFsb");
        need(t, refsb_t[bank], timing.trfcsb, $sformatf("tRFCsb REFsb to REFsb index %0d", bank));
        need(t, act_any, timing.trrd_s, "tRRD_S before REFsb");
        push_faw(t);
        if (round_done[bank])
          violation(t, $sformatf("second REFsb to bank index %0d in one round", bank));
        round_done[bank] = 1;
        if (round_done.and()) foreach (round_done[k]) round_done[k] = 0;
        if (initialized) pay_refresh(t, bank);
        refsb_t[bank] = t;
        refsb_any = t;
        act_any = t;
        count_refsb++;
      end
      CmdPde: begin
        power_entry(t, "PDE");
        power_down = 1;
        entry_t = t;
        count_pde++;
      end
      CmdPdx: begin
        if (!power_down) violation(t, "PDX outside power-down");
        else need(t, entry_t, timing.tpd, "tPD, PDE to PDX");
        power_down = 0;
        exit_t = t;
        exit_delay = timing.txp;
        exit_name = "tXP";
        count_pdx++;
      end
      CmdSre: begin
        power_entry(t, "SRE");
        if (refresh_running)
          for (int k = 0; k < BanksPerGroup; k++)
            if (debt[k] > 1 || (debt[k] == 1 && t - last_tick > RefreshPhaseSlack + longint'(timing.trfc)))
              violation(t, $sformatf("SRE with %0d refresh rounds owed on bank index %0d", debt[k], k));
        self_refresh = 1;
        entry_t = t;
        count_sre++;
      end
      CmdSrx: begin
        if (!self_refresh) violation(t, "SRX outside self-refresh");
        else need(t, entry_t, timing.tcsr, "tCSR, SRE to SRX");
        self_refresh = 0;
        exit_t = t;
        exit_delay = timing.txs;
        exit_name = "tXS";
        count_srx++;

        // the device refreshed every row itself, so the account starts over from the exit
        for (int k = 0; k < BanksPerGroup; k++) begin
          debt[k] = 0;
          round_done[k] = 0;
        end
        if (refresh_running) next_tick = t + longint'(timing.trefi);
      end
      default: ;
    endcase

    if (log_enable) begin
      entry.t = t;
      entry.cmd = cmd;
      entry.bg = bg;
      entry.bank = bank;
      entry.row = (cmd == CmdAct) ? int'(addr[RowBits-1:0]) : bank_row[b];
      entry.col = col;
      entry.addr = addr;
      log.push_back(entry);
      if (log.size() > log_limit) void'(log.pop_front());
    end
    return location;
  endfunction

endmodule

module tb_eph_timing;
  import eph_pkg::*;

  localparam int Engines = 2;
  localparam int IdleCycles = 300;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Applied set and its pulse. The pulse comes with every load here, also of an unchanged set,
  // where the settings register raises it only for changed spacings, so the engine is tried on both.
  eph_timing_t timing;
  eph_timing_t staged;
  logic load = 1'b0;
  logic timing_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing <= EphTimingDdr5_4800;
      timing_new <= 1'b0;
    end else begin
      timing_new <= load;
      if (load) timing <= staged;
    end
  end

  logic flush = 1'b0;
  logic col_valid = 1'b0;
  logic col_write = 1'b0;
  logic [BankBits-1:0] col_bank = '0;
  logic row_valid = 1'b0;
  eph_cmd_e row_cmd = CmdNop;
  logic [BankBits-1:0] row_bank = '0;
  logic row_first = 1'b0;

  logic [Engines-1:0][MaxRanks-1:0] pde_look;
  logic [Engines-1:0][MaxRanks-1:0] sre_look;
  logic [Engines-1:0][MaxRanks-1:0] pdx_look;
  logic [Engines-1:0][MaxRanks-1:0] srx_look;
  logic [Engines-1:0][NumBanks-1:0] act_look;
  logic [Engines-1:0][NumBanks-1:0] pre_look;
  logic [Engines-1:0][NumBanks-1:0] rd_look;
  logic [Engines-1:0][NumBanks-1:0] wr_look;
  logic [Engines-1:0][NumBanks-1:0] trcd_look;
  logic [Engines-1:0][RankIndexes-1:0] refsb_look;
  logic [Engines-1:0][MaxRanks-1:0] refab_look;
  logic [Engines-1:0][MaxRanks-1:0] preab_look;
  logic [Engines-1:0] col_ok;
  logic [Engines-1:0][1:0] col_slot;
  logic [Engines-1:0] row_ok;
  logic [Engines-1:0][1:0] row_slot;

  // the scheduler's look-ahead today and after its four-stage rework
  localparam int LookOf[Engines] = '{3, 4};

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    eph_timing_engine #(
        .LookCycles(LookOf[engine])
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .timing(timing),
        .timing_new(timing_new),
        .flush(flush),
        .pde_look(pde_look[engine]),
        .sre_look(sre_look[engine]),
        .pdx_look(pdx_look[engine]),
        .srx_look(srx_look[engine]),
        .act_look(act_look[engine]),
        .pre_look(pre_look[engine]),
        .rd_look(rd_look[engine]),
        .wr_look(wr_look[engine]),
        .trcd_look(trcd_look[engine]),
        .refsb_look(refsb_look[engine]),
        .refab_look(refab_look[engine]),
        .preab_look(preab_look[engine]),
        .col_valid(col_valid),
        .col_write(col_write),
        .col_bank(col_bank),
        .row_valid(row_valid),
        .row_cmd(row_cmd),
        .row_bank(row_bank),
        .row_first(row_first),
        .retiming(),
        .col_ok(col_ok[engine]),
        .col_slot(col_slot[engine]),
        .row_ok(row_ok[engine]),
        .row_slot(row_slot[engine])
    );
  end

  longint cycle;
  int checks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // nothing placed or ready in the cycle of a LOAD_TIMING pulse and the two after it
  int quiet_cycles;

  initial begin
    int quiet_left;
    quiet_left   = 0;
    quiet_cycles = 0;
    forever begin
      @(negedge clk);
      #2;
      if (rst_n && (timing_new || quiet_left > 0)) begin
        if (col_ok != '0 || row_ok != '0 || {act_look, pre_look, rd_look, wr_look, trcd_look,
                                             refsb_look, refab_look, preab_look, pde_look,
                                             sre_look, pdx_look, srx_look} != '0) begin
          $fatal(1, "placed or ready in cycle %0d of a re-time", 3 - quiet_left);
        end
        quiet_cycles++;
      end
      if (timing_new) quiet_left = 2;
      else if (quiet_left > 0) quiet_left--;
    end
  end

  function automatic longint longest(input longint values[]);
    longint result = 0;
    foreach (values[i]) if (values[i] > result) result = values[i];
    return result;
  endfunction

  // commands that name a rank take it from the top bit of the bank id
  function automatic logic look_of(input int engine, input eph_cmd_e cmd, input int bank);
    unique case (cmd)
      CmdAct: return act_look[engine][bank];
      CmdPre: return pre_look[engine][bank];
      CmdPreab: return preab_look[engine][bank/RankBanks];
      CmdRefab: return refab_look[engine][bank/RankBanks];
      CmdRefsb: return refsb_look[engine][bank/BankGroups];
      CmdRd: return rd_look[engine][bank];
      CmdWr: return wr_look[engine][bank];
      CmdPde: return pde_look[engine][bank/RankBanks];
      CmdSre: return sre_look[engine][bank/RankBanks];
      CmdPdx: return pdx_look[engine][bank/RankBanks];
      CmdSrx: return srx_look[engine][bank/RankBanks];
      default: return 1'b0;
    endcase
  endfunction

  // an expected clock that stands for the first slot of the first cycle offered
  localparam longint FirstSlot = -1;

  // Offers one command from the next cycle on until it is placed, and returns its DRAM clock.
  // An expected clock of zero only places the command; otherwise the placement and the
  // first look of each engine are checked against it.
  task automatic place(input eph_cmd_e cmd, input int bank, input longint expected_clock,
                       input string what, output longint clock);
    longint expected = expected_clock;
    longint first_look[Engines];
    longint start;
    logic column;
    column = cmd inside {CmdRd, CmdWr};
    first_look = '{-1, -1};
    @(negedge clk);
    start = cycle;
    if (column) begin
      col_valid = 1'b1;
      col_write = cmd == CmdWr;
      col_bank  = BankBits'(bank);
    end else begin
      row_valid = 1'b1;
      row_cmd   = cmd;
      row_bank  = BankBits'(bank);
    end
    forever begin
      logic placed;
      logic [1:0] slot;
      #1;
      for (int engine = 0; engine < Engines; engine++) begin
        if (first_look[engine] < 0 && look_of(engine, cmd, bank)) first_look[engine] = cycle;
        if ((rd_look[engine] & ~trcd_look[engine]) != '0)
          $fatal(1, "%s: RD ready before tRCD", what);
      end
      placed = column ? col_ok[0] : row_ok[0];
      slot   = column ? col_slot[0] : row_slot[0];
      if (col_ok[1] != col_ok[0] || row_ok[1] != row_ok[0] ||
          (col_ok[0] && col_slot[1] != col_slot[0]) || (row_ok[0] && row_slot[1] != row_slot[0]))
        $fatal(1, "%s: the engines place differently", what);
      if (placed) begin
        clock = (cycle + 1) * longint'(DfiPhases) + longint'(slot);
        break;
      end
      if (cycle - start > 2000) $fatal(1, "%s: not placed", what);
      @(negedge clk);
    end
    @(negedge clk);
    col_valid = 1'b0;
    row_valid = 1'b0;
    row_cmd   = CmdNop;
    if (expected == FirstSlot) expected = (start + 1) * longint'(DfiPhases);
    if (expected != 0) begin
      if (clock != expected) begin
        $fatal(1, "%s: placed at clock %0d, expected %0d", what, clock, expected);
      end
      for (int engine = 0; engine < Engines; engine++) begin
        longint want = expected / longint'(DfiPhases) - longint'(LookOf[engine]);
        if (want < start) want = start;
        if (first_look[engine] != want) begin
          $fatal(1, "%s: look %0d first high in cycle %0d, expected %0d", what, LookOf[engine],
                 first_look[engine], want);
        end
      end
      checks++;
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // returns the clock of slot 3 of the next cycle, which the flush stands for
  task automatic pulse_flush(output longint clock);
    @(negedge clk);
    flush = 1'b1;
    clock = (cycle + 1) * longint'(DfiPhases) + longint'(DfiPhases) - 1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  // spacings of the set under test, in DRAM clocks
  longint tcl, tcwl, trcd, trp, tras, trc, trrd_s, trrd_l, tccd_s, tccd_l, tccd_l_wr, tfaw;
  longint twr, twtr_s, twtr_l, trtp, trfc, trfcsb, trefsbrd, txp, txs, tpd, tcsr, tcpded;
  longint rank_rd_rd, rank_wr_wr, rank_rd_wr, rank_wr_rd;
  longint write_to_pre;
  longint pd_exit_gap;
  longint sr_exit_gap;

  // DRAM clock of slot 3 of the cycle in which the last load re-times the engine
  longint retime_clock;

  // LOAD_TIMING of a set, one cycle before it applies
  task automatic take_set(input eph_timing_t t);
    @(negedge clk);
    staged = t;
    load = 1'b1;
    retime_clock = (cycle + 4) * longint'(DfiPhases) + longint'(DfiPhases) - 1;
    @(negedge clk);
    load = 1'b0;
    tcl = longint'(t.tcl);
    tcwl = longint'(t.tcwl);
    trcd = longint'(t.trcd);
    trp = longint'(t.trp);
    tras = longint'(t.tras);
    trc = longint'(t.trc);
    trrd_s = longint'(t.trrd_s);
    trrd_l = longint'(t.trrd_l);
    tccd_s = longint'(t.tccd_s);
    tccd_l = longint'(t.tccd_l);
    tccd_l_wr = longint'(t.tccd_l_wr);
    tfaw = longint'(t.tfaw);
    twr = longint'(t.twr);
    twtr_s = longint'(t.twtr_s);
    twtr_l = longint'(t.twtr_l);
    trtp = longint'(t.trtp);
    trfc = longint'(t.trfc);
    trfcsb = longint'(t.trfcsb);
    trefsbrd = longint'(t.trefsbrd);
    txp = longint'(t.txp);
    txs = longint'(t.txs);
    tpd = longint'(t.tpd);
    tcsr = longint'(t.tcsr);
    tcpded = longint'(t.tcpded);
    rank_rd_rd = MaxRanks > 1 ? longint'(t.rank_rd_rd) : 0;
    rank_wr_wr = MaxRanks > 1 ? longint'(t.rank_wr_wr) : 0;
    rank_rd_wr = MaxRanks > 1 ? longint'(t.rank_rd_wr) : 0;
    rank_wr_rd = MaxRanks > 1 ? longint'(t.rank_wr_rd) : 0;
    write_to_pre = tcwl + longint'(BurstPhases) + twr;
    pd_exit_gap = longest('{tpd, tcpded});
    sr_exit_gap = longest('{tcsr, tcpded});
  endtask

  // one power-down or self-refresh, entered at the expected clock; returns the exit clock
  // the rank under test, as the first bank id of the rank
  int base;

  task automatic stay(input eph_cmd_e entry_cmd, input longint entry_expected, input string what,
                      output longint exit_clock);
    longint entry;
    if (entry_cmd == CmdPde) begin
      place(CmdPde, base, entry_expected, {what, ": PDE"}, entry);
      place(CmdPdx, base, entry + pd_exit_gap, {what, ": PDX"}, exit_clock);
    end else begin
      place(CmdSre, base, entry_expected, {what, ": SRE"}, entry);
      place(CmdSrx, base, entry + sr_exit_gap, {what, ": SRX"}, exit_clock);
    end
  endtask

  // lead command, power state entered at the lead's spacing, then one command after the exit
  task automatic round_trip(input eph_cmd_e lead, input int lead_bank, input longint lead_spacing,
                            input eph_cmd_e entry_cmd, input eph_cmd_e next, input int next_bank,
                            input string what);
    longint clock;
    place(lead, base + lead_bank, 0, "", clock);
    stay(entry_cmd, clock + lead_spacing, what, clock);
    place(next, base + next_bank, clock + (entry_cmd == CmdPde ? txp : txs), {
          what, " after the exit"}, clock);
    idle(IdleCycles);
  endtask

  // a flush, then one command at its longest spacing from slot 3 of the next cycle
  task automatic after_flush(input eph_cmd_e cmd, input int bank, input longint spacing,
                             input string what, output longint clock);
    longint virtual_clock;
    idle(IdleCycles);
    pulse_flush(virtual_clock);
    place(cmd, base + bank, virtual_clock + spacing, what, clock);
  endtask

  // offers a column and a row command in one cycle and checks which are placed
  task automatic side_by_side(input eph_cmd_e col_cmd, input int bank, input eph_cmd_e cmd,
                              input int rank, input logic row_expected, input string what);
    @(negedge clk);
    col_valid = 1'b1;
    col_write = col_cmd == CmdWr;
    col_bank  = BankBits'(bank);
    row_valid = 1'b1;
    row_cmd   = cmd;
    row_bank  = BankBits'(rank * RankBanks);
    #1;
    if (!col_ok[0] || row_ok[0] != row_expected || row_ok[1] != row_expected) begin
      $fatal(1, "%s, bank %0d: column placed %0b, row placed %0b", what, bank, col_ok[0],
             row_ok[0]);
    end
    checks++;
    @(negedge clk);
    col_valid = 1'b0;
    row_valid = 1'b0;
    row_cmd   = CmdNop;
    idle(IdleCycles);
  endtask

  // Reference placement of one cycle. The first command takes its earliest usable slot and the
  // second the earliest one whose clocks miss the first command's clocks. The column command and
  // a two-clock row command hold two clocks each.
  typedef struct {
    logic col_ok;
    int col_slot;
    logic row_ok;
    int row_slot;
    logic block_next;
  } placement_t;

  function automatic logic overlap(input int first, input int first_clocks, input int second,
                                   input int second_clocks);
    return first < second + second_clocks && second < first + first_clocks;
  endfunction

  function automatic placement_t reference_place(
      input logic block_first, input logic col_offered, input logic [DfiPhases-1:0] col_legal,
      input logic row_offered, input logic first_row, input logic row_two_clock,
      input logic row_meets_col, input logic [DfiPhases-1:0] row_legal);
    placement_t result;
    int row_clocks;
    logic [DfiPhases-1:0] usable_col;
    logic [DfiPhases-1:0] usable_row;
    row_clocks = row_two_clock ? 2 : 1;
    usable_col = col_legal & ~{{(DfiPhases - 1) {1'b0}}, block_first};
    usable_row = row_legal & ~{{(DfiPhases - 1) {1'b0}}, block_first};
    result = '{1'b0, 0, 1'b0, 0, 1'b0};
    if (first_row) begin
      for (int slot = 0; slot < DfiPhases && row_offered && !result.row_ok; slot++) begin
        if (usable_row[slot]) result = '{1'b0, 0, 1'b1, slot, 1'b0};
      end
      for (int slot = 0; slot < DfiPhases && col_offered && !result.col_ok; slot++) begin
        if (usable_col[slot] && !(result.row_ok && (row_meets_col ||
                                                    overlap(slot, 2, result.row_slot, row_clocks))))
        begin
          result.col_ok   = 1'b1;
          result.col_slot = slot;
        end
      end
    end else begin
      for (int slot = 0; slot < DfiPhases && col_offered && !result.col_ok; slot++) begin
        if (usable_col[slot]) result = '{1'b1, slot, 1'b0, 0, 1'b0};
      end
      for (int slot = 0; slot < DfiPhases && row_offered && !row_meets_col && !result.row_ok;
           slot++) begin
        if (usable_row[slot] && !(result.col_ok && overlap(slot, row_clocks, result.col_slot, 2)))
        begin
          result.row_ok   = 1'b1;
          result.row_slot = slot;
        end
      end
    end
    result.block_next = (result.col_ok && result.col_slot == DfiPhases - 1) ||
        (result.row_ok && row_two_clock && result.row_slot == DfiPhases - 1);
    return result;
  endfunction

  // slot placement on its own, every input against the reference
  logic sweep_block_first;
  logic sweep_col_valid;
  logic [DfiPhases-1:0] sweep_col_legal;
  logic sweep_row_valid;
  logic sweep_row_first;
  logic sweep_row_two_clock;
  logic sweep_row_meets_col;
  logic [DfiPhases-1:0] sweep_row_legal;
  logic sweep_col_ok;
  logic [1:0] sweep_col_slot;
  logic sweep_row_ok;
  logic [1:0] sweep_row_slot;
  logic sweep_block_next;

  eph_slot_place u_sweep (
      .block_first(sweep_block_first),
      .col_valid(sweep_col_valid),
      .col_legal(sweep_col_legal),
      .row_valid(sweep_row_valid),
      .row_first(sweep_row_first),
      .row_two_clock(sweep_row_two_clock),
      .row_meets_col(sweep_row_meets_col),
      .row_legal(sweep_row_legal),
      .col_ok(sweep_col_ok),
      .col_slot(sweep_col_slot),
      .row_ok(sweep_row_ok),
      .row_slot(sweep_row_slot),
      .block_next(sweep_block_next)
  );

  task automatic sweep_placement();
    localparam int Inputs = 6 + 2 * DfiPhases;
    for (int code = 0; code < 2 ** Inputs; code++) begin
      placement_t want;
      {sweep_block_first, sweep_col_valid, sweep_row_valid, sweep_row_first, sweep_row_two_clock,
       sweep_row_meets_col, sweep_col_legal, sweep_row_legal} = Inputs'(code);
      #1;
      want = reference_place(sweep_block_first, sweep_col_valid, sweep_col_legal, sweep_row_valid,
                             sweep_row_first, sweep_row_two_clock, sweep_row_meets_col,
                             sweep_row_legal);
      if (sweep_col_ok != want.col_ok || (want.col_ok && sweep_col_slot != 2'(want.col_slot)) ||
          sweep_row_ok != want.row_ok || (want.row_ok && sweep_row_slot != 2'(want.row_slot)) ||
          sweep_block_next != want.block_next) begin
        $fatal(1, "slot placement, inputs %h: column %0b in %0d, row %0b in %0d, next %0b",
               code, sweep_col_ok, sweep_col_slot, sweep_row_ok, sweep_row_slot,
               sweep_block_next);
      end
      checks++;
    end
  endtask

  // the slots of the cycle from first_clock on that are at or after a command's first legal clock
  function automatic logic [DfiPhases-1:0] legal_from(input longint first_clock,
                                                      input longint legal_clock);
    logic [DfiPhases-1:0] legal;
    for (int slot = 0; slot < DfiPhases; slot++) legal[slot] = first_clock + longint'(slot) >= legal_clock;
    return legal;
  endfunction

  // Offers a column and a row command in the cycle whose slot 0 is at offer_clock and checks the
  // placement against the reference. With a next_bank of 0 or more, an ACT of that bank, legal in
  // every slot, follows alone in the next cycle.
  task automatic offer_both(input eph_cmd_e col_cmd, input int column_bank, input longint col_from,
                            input eph_cmd_e cmd, input int bank, input longint row_from,
                            input logic first_row, input longint offer_clock, input int next_bank,
                            input string what);
    placement_t want;
    logic meets;
    @(negedge clk);
    while ((cycle + 1) * longint'(DfiPhases) < offer_clock) @(negedge clk);
    if ((cycle + 1) * longint'(DfiPhases) != offer_clock) $fatal(1, "%s: offer cycle passed", what);
    col_valid = 1'b1;
    col_write = col_cmd == CmdWr;
    col_bank  = BankBits'(column_bank);
    row_valid = 1'b1;
    row_cmd   = cmd;
    row_bank  = BankBits'(bank);
    row_first = first_row;
    #1;
    meets = column_bank == bank;
    want = reference_place(1'b0, 1'b1, legal_from(offer_clock, col_from), 1'b1, first_row,
                           eph_two_clock(cmd), meets, legal_from(offer_clock, row_from));
    for (int engine = 0; engine < Engines; engine++) begin
      if (col_ok[engine] != want.col_ok || (want.col_ok && col_slot[engine] != 2'(want.col_slot)) ||
          row_ok[engine] != want.row_ok || (want.row_ok && row_slot[engine] != 2'(want.row_slot)))
      begin
        $fatal(1, "%s, row first %0b: %s %0b in %0d, %s %0b in %0d, expected %0b in %0d, %0b in %0d",
               what, first_row, col_cmd.name(), col_ok[engine], col_slot[engine], cmd.name(),
               row_ok[engine], row_slot[engine], want.col_ok, want.col_slot, want.row_ok,
               want.row_slot);
      end
    end
    checks++;

    // slot 0 of the next cycle is left free after a two-clock command in slot 3
    @(negedge clk);
    col_valid = 1'b0;
    row_first = 1'b0;
    if (next_bank < 0) begin
      row_valid = 1'b0;
      row_cmd   = CmdNop;
      idle(IdleCycles);
      return;
    end
    row_cmd   = CmdAct;
    row_bank  = BankBits'(next_bank);
    #1;
    want = reference_place(want.block_next, 1'b0, '0, 1'b1, 1'b0, 1'b1, 1'b0, '1);
    if (row_ok[0] != want.row_ok || row_slot[0] != 2'(want.row_slot) || row_ok[1] != row_ok[0] ||
        row_slot[1] != row_slot[0]) begin
      $fatal(1, "%s, row first %0b: next ACT %0b in %0d, expected in %0d", what, first_row,
             row_ok[0], row_slot[0], want.row_slot);
    end
    checks++;
    @(negedge clk);
    row_valid = 1'b0;
    row_cmd   = CmdNop;
    idle(IdleCycles);
  endtask

  // The urgent owner's row command beside another request's column command, in both orders.
  // Bank 9 holds the column command, and each case sets the spacings that give the slots named.
  task automatic owner_first();
    eph_timing_t t;
    longint clock;
    longint lead;
    for (int order = 0; order < 2; order++) begin
      logic first_row;
      first_row = order == 1;

      // ACT legal from slot 2, WR from slot 3
      t = build_set();
      t.trrd_s = 8'd38;
      take_set(t);
      idle(IdleCycles);
      place(CmdAct, 9, FirstSlot, "owner ACT case: lead ACT", clock);
      offer_both(CmdWr, 9, clock + trcd, CmdAct, 5, clock + trrd_s, first_row, clock + 36, -1,
                 "owner ACT from slot 2, WR from slot 3");

      // PRE legal in slots 2 and 3, WR from slot 2
      t = build_set();
      t.trcd = 8'd38;
      t.tras = 8'd46;
      take_set(t);
      idle(IdleCycles);
      place(CmdAct, 5, FirstSlot, "owner PRE case: ACT of the PRE's bank", lead);
      place(CmdAct, 9, lead + trrd_s, "owner PRE case: ACT of the WR's bank", clock);
      offer_both(CmdWr, 9, clock + trcd, CmdPre, 5, lead + tras, first_row, lead + 44, 2,
                 "owner PRE from slot 2, WR from slot 2");

      // a PRE of the column command's bank, not legal yet, then legal
      take_set(build_set());
      idle(IdleCycles);
      place(CmdAct, 9, FirstSlot, "meeting PRE case: ACT", clock);
      offer_both(CmdRd, 9, clock + trcd, CmdPre, 9, clock + tras, first_row,
                 clock + trcd - trcd % longint'(DfiPhases), 2, "PRE before tRAS beside a RD of its bank");
      offer_both(CmdWr, 9, clock + trcd, CmdPre, 9, clock + tras, first_row,
                 (cycle + 2) * longint'(DfiPhases), 2, "PRE beside a WR of its bank");
    end
  endtask

  task automatic run_set(input eph_timing_t t, input string name, input int rank);
    longint clock;
    longint burst = longint'(BurstPhases);

    take_set(t);
    base = rank * RankBanks;
    after_flush(CmdAct, 5, longest('{trc, trp, trfc, trfcsb, trrd_l, trrd_s, trefsbrd, tfaw}), {
                name, ", ACT after flush"}, clock);
    after_flush(CmdRd, 7, longest(
                '{
                    trcd,
                    tccd_s,
                    tccd_l,
                    tcwl + burst + twtr_l,
                    tcwl + burst + twtr_s,
                    rank_rd_rd,
                    rank_wr_rd
                }
                ), {name, ", RD after flush"}, clock);
    after_flush(CmdWr, 7, longest(
                '{trcd, tccd_s, tccd_l, tccd_l_wr, tcl + 10 - tcwl, rank_wr_wr, rank_rd_wr}), {
                name, ", WR after flush"}, clock);
    after_flush(CmdPre, 3, longest('{tras, trtp, write_to_pre}), {name, ", PRE after flush"},
                clock);
    after_flush(CmdRefab, 0, longest('{trc, trp, trfc, trfcsb}), {name, ", REFab after flush"},
                clock);
    idle(IdleCycles);
    pulse_flush(clock);
    stay(CmdPde, clock + longest('{trp, trfc, trfcsb, write_to_pre}), {name, ", after flush"},
         clock);
    idle(IdleCycles);

    // power entry after each of its constraints alone, then the first command after the exit
    round_trip(CmdPreab, 0, trp, CmdPde, CmdAct, 4, {name, ", PREab, ACT"});
    round_trip(CmdRefab, 0, trfc, CmdSre, CmdRefab, 0, {name, ", REFab, REFab"});
    round_trip(CmdRefsb, 2 * BankGroups, trfcsb, CmdPde, CmdRd, 6, {name, ", REFsb, RD"});
    round_trip(CmdWr, 9, write_to_pre, CmdSre, CmdWr, 1, {name, ", WR, WR"});

    // re-entry, and the all-bank commands after an exit
    place(CmdPreab, base, 0, "", clock);
    stay(CmdPde, clock + trp, {name, ", after PREab"}, clock);
    stay(CmdPde, clock + txp, {name, ", after PDX"}, clock);
    place(CmdPreab, base, clock + txp, {name, ", PREab after PDX"}, clock);
    idle(IdleCycles);
    stay(CmdSre, 0, {name, ", from idle"}, clock);
    stay(CmdSre, clock + txs, {name, ", after SRX"}, clock);
    place(CmdRefsb, base + BankGroups, clock + txs, {name, ", REFsb after SRX"}, clock);
    idle(IdleCycles);

    // a power command never shares a cycle with a column command
    side_by_side(CmdRd, base + 12, CmdPde, rank, 1'b0, {name, ", PDE beside a RD"});
  endtask

  // offers a row command until it is placed, then a second one from the next cycle on
  task automatic row_pair(input eph_cmd_e lead_cmd, input logic [BankBits-1:0] lead_bank,
                          input eph_cmd_e next_cmd, input logic [BankBits-1:0] next_bank,
                          input string what, output longint lead_clock, output longint next_clock);
    longint start;
    @(negedge clk);
    start = cycle;
    row_valid = 1'b1;
    row_cmd = lead_cmd;
    row_bank = lead_bank;
    for (int step = 0; step < 2; step++) begin
      forever begin
        #1;
        if (row_ok[1] != row_ok[0] || (row_ok[0] && row_slot[1] != row_slot[0])) begin
          $fatal(1, "%s: the engines place differently", what);
        end
        if (row_ok[0]) break;
        if (cycle - start > 2000) $fatal(1, "%s: not placed", what);
        @(negedge clk);
      end
      if (step == 0) lead_clock = (cycle + 1) * longint'(DfiPhases) + longint'(row_slot[0]);
      else next_clock = (cycle + 1) * longint'(DfiPhases) + longint'(row_slot[0]);
      @(negedge clk);
      row_cmd  = next_cmd;
      row_bank = next_bank;
    end
    row_valid = 1'b0;
    row_cmd   = CmdNop;
  endtask

  // tPPD between the precharges of a rank, from each slot of the first, and none across ranks
  task automatic precharge_pairs(input int rank);
    eph_cmd_e kinds[2];
    longint clock;
    longint clock_of_act;
    longint first;
    kinds = '{CmdPre, CmdPreab};
    base  = rank * RankBanks;
    for (int lead = 0; lead < 2; lead++) begin
      for (int next = 0; next < 2; next++) begin
        for (int slot = 0; slot < DfiPhases; slot++) begin
          for (int other = 0; other < MaxRanks; other++) begin
            eph_timing_t slotted;
            string what;
            int other_bank;
            longint expected;
            slotted = EphTimingDdr5_4800;
            slotted.two_ranks = MaxRanks > 1;
            slotted.tras = 8'(76 + slot);
            take_set(slotted);
            other_bank = ((rank + other) % MaxRanks) * RankBanks + 10;
            what = $sformatf(
                "%s of rank %0d from slot %0d, %s of rank %0d",
                kinds[lead].name(),
                rank,
                slot,
                kinds[next].name(),
                (rank + other) % MaxRanks
            );
            idle(IdleCycles);
            place(CmdAct, other_bank, 0, "", clock);
            idle(IdleCycles);
            place(CmdAct, base + 5, FirstSlot, {what, ": ACT"}, clock_of_act);
            row_pair(kinds[lead], BankBits'(base + 5), kinds[next], BankBits'(other_bank), what,
                     first, clock);
            if (first != clock_of_act + tras) begin
              $fatal(1, "%s: first placed at clock %0d, expected %0d", what, first,
                     clock_of_act + tras);
            end
            expected = first - longint'(slot) + longint'(DfiPhases);
            if (other == 0) expected = longest('{expected, first + 2});
            if (clock != expected) begin
              $fatal(1, "%s: placed at clock %0d, expected %0d", what, clock, expected);
            end
            checks++;
          end
        end
      end
    end
    idle(IdleCycles);
  endtask

  // the reset set with the ranks of the build, and the same with a shorter refresh
  function automatic eph_timing_t build_set();
    eph_timing_t t;
    t = EphTimingDdr5_4800;
    t.two_ranks = MaxRanks > 1;
    return t;
  endfunction

  function automatic eph_timing_t short_refresh_set();
    eph_timing_t t;
    t = build_set();
    t.trfc = 10'd298;
    t.trfcsb = 10'd186;
    return t;
  endfunction

  // A new set governs the spacings of earlier commands, both those still running and those that
  // ran out under the old set.
  task automatic new_set(input int rank);
    eph_timing_t short_set;
    eph_timing_t long_set;
    longint refresh;
    longint entry;
    longint clock;
    eph_cmd_e followers[2];
    followers = '{CmdRefab, CmdPde};
    short_set = short_refresh_set();
    long_set = build_set();
    long_set.tpd = 8'd61;
    long_set.txp = 8'd57;
    base = rank * RankBanks;

    // tRFC to the next REFab and to PDE, from a REFab before the new set
    for (int wait_cycles = 10; wait_cycles <= 90; wait_cycles += 80) begin
      foreach (followers[follower]) begin
        take_set(short_set);
        idle(IdleCycles);
        place(CmdRefab, base, 0, "", refresh);
        idle(wait_cycles);
        take_set(long_set);
        place(followers[follower], base, 0, "", clock);
        if (clock - refresh < trfc) begin
          $fatal(1, "%s %0d clocks after a REFab, new tRFC %0d", followers[follower].name(),
                 clock - refresh, trfc);
        end
        if (followers[follower] == CmdPde) place(CmdPdx, base, 0, "", clock);
        checks++;
      end
    end

    // power-down exit and the hold after it, each under a set loaded after its lead command
    take_set(short_set);
    idle(IdleCycles);
    place(CmdPde, base, 0, "", entry);
    take_set(long_set);
    place(CmdPdx, base, 0, "", clock);
    if (clock - entry < tpd) $fatal(1, "PDX %0d clocks after PDE, new tPD %0d", clock - entry, tpd);
    take_set(short_set);
    idle(IdleCycles);
    place(CmdPde, base, 0, "", entry);
    place(CmdPdx, base, 0, "", entry);
    take_set(long_set);
    place(CmdAct, base + 2, 0, "", clock);
    if (clock - entry < txp) $fatal(1, "ACT %0d clocks after PDX, new tXP %0d", clock - entry, txp);
    checks += 2;
    idle(IdleCycles);
  endtask

  // the first clock of a command after a re-time, from its own spacings and the power hold
  function automatic longint after_retime(input longint spacings[]);
    return retime_clock + longest('{longest(spacings), txp, txs, tcpded});
  endfunction

  // REFab, or PDE or SRE and the exit from it
  task automatic follow(input eph_cmd_e cmd, input longint expected, input string what,
                        output longint clock);
    longint entry;
    place(cmd, base, expected, what, clock);
    entry = clock;
    if (cmd == CmdPde) place(CmdPdx, base, entry + pd_exit_gap, {what, ", PDX"}, clock);
    if (cmd == CmdSre) place(CmdSrx, base, entry + sr_exit_gap, {what, ", SRX"}, clock);
    clock = entry;
  endtask

  // LOAD_TIMING 0 to 120 cycles after a REFab, PDE or SRE, of the other set or of the same one;
  // every later command keeps the spacings of the set applied last
  task automatic reload_after_lead(input int rank);
    eph_timing_t sets[2];
    eph_cmd_e leads[3];
    eph_cmd_e followers[3];
    int pairs[4][2];
    sets = '{short_refresh_set(), build_set()};
    leads = '{CmdRefab, CmdPde, CmdSre};
    followers = '{CmdRefab, CmdPde, CmdSre};
    pairs = '{'{0, 1}, '{1, 0}, '{0, 0}, '{1, 1}};
    base = rank * RankBanks;
    for (int wait_cycles = 0; wait_cycles <= 120; wait_cycles++) begin
      foreach (pairs[pair]) begin
        foreach (leads[lead]) begin
          foreach (followers[follower]) begin
            string  what;
            longint lead_clock;
            longint exit_clock;
            longint clock;
            what = $sformatf(
                "set %0d to %0d, %0d cycles after %s, %s",
                pairs[pair][0],
                pairs[pair][1],
                wait_cycles,
                leads[lead].name(),
                followers[follower].name()
            );
            take_set(sets[pairs[pair][0]]);
            idle(IdleCycles);
            place(leads[lead], base, 0, "", lead_clock);
            idle(wait_cycles);
            take_set(sets[pairs[pair][1]]);
            if (leads[lead] == CmdRefab) begin
              longint gap;
              if (followers[follower] == CmdRefab) gap = longest('{trc, trp, trfc, trfcsb});
              else gap = longest('{trp, write_to_pre, trfc, trfcsb});
              follow(followers[follower], after_retime('{gap}), what, clock);
              if (clock - lead_clock < trfc) begin
                $fatal(1, "%s: %0d clocks after the REFab, tRFC %0d", what, clock - lead_clock,
                       trfc);
              end
            end else begin
              logic power_down;
              eph_cmd_e exit_cmd;
              longint exit_gap;
              power_down = leads[lead] == CmdPde;
              exit_cmd   = power_down ? CmdPdx : CmdSrx;
              exit_gap   = power_down ? tpd : tcsr;
              place(exit_cmd, base, after_retime('{exit_gap}), {what, ", exit"}, exit_clock);
              if (exit_clock - lead_clock < (power_down ? pd_exit_gap : sr_exit_gap)) begin
                $fatal(1, "%s: exit %0d clocks after the entry", what, exit_clock - lead_clock);
              end
              follow(followers[follower], exit_clock + (power_down ? txp : txs), what, clock);
            end
          end
        end
      end
    end
    idle(IdleCycles);
  endtask

  // LOAD_TIMING of the applied set, or of one with only tREFI changed, while a spacing runs
  task automatic reload_same(input int rank);
    eph_timing_t applied;
    eph_timing_t refresh_interval;
    longint clock;
    longint lead_clock;
    longint read_gap;
    longint burst = longint'(BurstPhases);
    applied = build_set();
    refresh_interval = applied;
    refresh_interval.trefi = 16'd3900;
    base = rank * RankBanks;

    // a write's recovery and a read's spacings
    take_set(applied);
    idle(IdleCycles);
    place(CmdAct, base + 6, 0, "", clock);
    place(CmdWr, base + 6, clock + trcd, "same set: WR", lead_clock);
    take_set(applied);
    place(CmdPre, base + 6, after_retime('{tras, trtp, write_to_pre}), "same set: PRE after WR",
          clock);
    if (clock - lead_clock < write_to_pre) $fatal(1, "same set: PRE before write recovery");
    idle(IdleCycles);
    place(CmdAct, base + 6, 0, "", clock);
    take_set(refresh_interval);
    read_gap = longest('{trcd, tccd_s, tccd_l, tcwl + burst + twtr_l, tcwl + burst + twtr_s});
    read_gap = longest('{read_gap, rank_rd_rd, rank_wr_rd});
    place(CmdRd, base + 6, after_retime('{read_gap}), "tREFI only: RD after ACT", clock);
    place(CmdPre, base + 6, 0, "", clock);
    idle(IdleCycles);

    // the hold after a self-refresh exit
    place(CmdSre, base, 0, "", clock);
    place(CmdSrx, base, clock + sr_exit_gap, "same set: SRX", lead_clock);
    take_set(refresh_interval);
    place(CmdAct, base + 1, after_retime('{trc, trp, trfc, trfcsb, trrd_l, trrd_s, trefsbrd, tfaw}),
          "tREFI only: ACT after SRX", clock);
    if (clock - lead_clock < txs) $fatal(1, "tREFI only: ACT before tXS");
    place(CmdPre, base + 1, 0, "", clock);
    idle(IdleCycles);
  endtask

  // two loads two cycles apart: the second starts the re-time again and its set is loaded
  task automatic reload_twice(input int rank);
    eph_timing_t first_set;
    eph_timing_t second_set;
    longint refresh;
    longint clock;
    first_set = build_set();
    first_set.trfc = 10'd500;
    first_set.txs = 10'd900;
    second_set = short_refresh_set();
    base = rank * RankBanks;
    take_set(second_set);
    idle(IdleCycles);
    place(CmdRefab, base, 0, "", refresh);
    @(negedge clk);
    staged = first_set;
    load   = 1'b1;
    @(negedge clk);
    load = 1'b0;
    take_set(second_set);
    place(CmdRefab, base, after_retime('{trc, trp, trfc, trfcsb}), "two loads: REFab", clock);
    if (clock - refresh < trfc) $fatal(1, "two loads: REFab before tRFC");
    idle(IdleCycles);
  endtask

  // two ranks present: each rank alone, then the commands between them
  task automatic run_ranks();
    eph_timing_t both;
    eph_cmd_e kinds[2];
    longint clock;
    longint first;
    longint spacing;
    kinds = '{CmdRd, CmdWr};
    both = EphTimingDdr5_4800;
    both.two_ranks = 1'b1;
    run_set(both, "rank 1", 1);
    run_set(both, "rank 0 beside rank 1", 0);
    precharge_pairs(1);
    new_set(1);
    reload_same(1);
    reload_twice(1);
    reload_after_lead(1);

    // each spacing from each slot, both ways; tRCD sets the slot of the first command
    for (int lead = 0; lead < MaxRanks; lead++) begin
      for (int from = 0; from < 2; from ++) begin
        for (int to = 0; to < 2; to++) begin
          for (int slot = 0; slot < DfiPhases; slot++) begin
            eph_timing_t slotted;
            string what;
            int lead_bank;
            int other_bank;
            slotted = both;
            slotted.trcd = 8'(40 + slot);
            take_set(slotted);
            lead_bank = lead * RankBanks + 9;
            other_bank = (1 - lead) * RankBanks + 9;
            what = $sformatf(
                "%s of rank %0d, %s of the other from slot %0d",
                kinds[from].name(),
                lead,
                kinds[to].name(),
                slot
            );
            if (kinds[from] == CmdRd) spacing = kinds[to] == CmdRd ? rank_rd_rd : rank_rd_wr;
            else spacing = kinds[to] == CmdRd ? rank_wr_rd : rank_wr_wr;
            idle(IdleCycles);
            place(CmdAct, other_bank, FirstSlot, {what, ": first ACT"}, clock);
            place(CmdAct, lead_bank, FirstSlot, {what, ": ACT beside the other rank's ACT"}, clock);
            place(kinds[from], lead_bank, clock + trcd, {what, ": first"}, first);
            place(kinds[to], other_bank, first + spacing, what, clock);
          end
        end
      end
    end

    // PREab and REFab meet only their own rank's column command, power commands any
    idle(IdleCycles);
    place(CmdAct, 3, 0, "", clock);
    place(CmdAct, RankBanks + 3, 0, "", clock);
    idle(IdleCycles);
    side_by_side(CmdRd, 3, CmdRefab, 1, 1'b1, "REFab of rank 1 beside a RD of rank 0");
    side_by_side(CmdWr, RankBanks + 3, CmdPreab, 0, 1'b1, "PREab of rank 0 beside a WR of rank 1");
    side_by_side(CmdRd, 3, CmdRefab, 0, 1'b0, "REFab of rank 0 beside a RD of rank 0");
    side_by_side(CmdWr, RankBanks + 3, CmdPreab, 1, 1'b0, "PREab of rank 1 beside a WR of rank 1");
    side_by_side(CmdRd, 3, CmdPde, 1, 1'b0, "PDE of rank 1 beside a RD of rank 0");
    side_by_side(CmdRd, RankBanks + 3, CmdSre, 0, 1'b0, "SRE of rank 0 beside a RD of rank 1");

    // one rank present: the second is never ready
    take_set(EphTimingDdr5_4800);
    idle(IdleCycles);
    @(negedge clk);
    for (int engine = 0; engine < Engines; engine++) begin
      logic ready = 1'b0;
      for (int bank = RankBanks; bank < NumBanks; bank++) begin
        ready |= act_look[engine][bank] || pre_look[engine][bank] || rd_look[engine][bank] ||
            wr_look[engine][bank] || trcd_look[engine][bank];
      end
      for (int index = BanksPerGroup; index < RankIndexes; index++) begin
        ready |= refsb_look[engine][index];
      end
      for (int rank = 1; rank < MaxRanks; rank++) begin
        ready |= refab_look[engine][rank] || preab_look[engine][rank] || pde_look[engine][rank] ||
            pdx_look[engine][rank] || sre_look[engine][rank] || srx_look[engine][rank];
      end
      if (ready) $fatal(1, "rank 1 ready with one rank present");
      if (act_look[engine][RankBanks-1:0] == '0) begin
        $fatal(1, "rank 0 not ready with one rank present");
      end
    end
    checks++;
  endtask

  initial begin
    eph_timing_t slow_exit;
    eph_timing_t rank_read;
    longint clock;
    rst_n  = 1'b0;
    checks = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_set(EphTimingDdr5_4800, "reset set", 0);

    // tCPDED above tPD and tCSR, and other slot residues
    slow_exit = EphTimingDdr5_4800;
    slow_exit.trp = 8'd41;
    slow_exit.trc = 8'd118;
    slow_exit.twr = 8'd73;
    slow_exit.trfc = 10'd385;
    slow_exit.trfcsb = 10'd313;
    slow_exit.tpd = 8'd21;
    slow_exit.tcsr = 8'd37;
    slow_exit.tcpded = 8'd45;
    slow_exit.txp = 8'd19;
    slow_exit.txs = 10'd411;
    run_set(slow_exit, "slow exit set", 0);

    // tWTR_S above tWTR_L, so that the rank spacing alone sets the first RD after a flush
    rank_read = EphTimingDdr5_4800;
    rank_read.twtr_s = 8'd31;
    take_set(rank_read);
    base = 0;
    after_flush(CmdRd, 7, longest(
                '{
                    trcd,
                    tccd_s,
                    tccd_l,
                    tcwl + longint'(BurstPhases) + twtr_l,
                    tcwl + longint'(BurstPhases) + twtr_s
                }
                ), "rank read set, RD after flush", clock);

    precharge_pairs(0);
    new_set(0);
    reload_same(0);
    reload_twice(0);
    reload_after_lead(0);
    sweep_placement();
    owner_first();

    if (MaxRanks > 1) run_ranks();

    $display("PASS: %0d placements checked, %0d re-time cycles quiet", checks, quiet_cycles);
    $finish;
  end

endmodule

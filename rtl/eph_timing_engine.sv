module eph_timing_engine
  import eph_pkg::*;
#(
    // every unit takes the configuration, although the timers have fixed geometry
    /* verilator lint_off UNUSEDPARAM */
    parameter eph_cfg_t CFG = EphCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned LookCycles = 3
) (
    input logic clk,
    input logic rst_n,
    // the refresh interval and refresh mode belong to the refresh unit
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */
    // the first cycle of an applied set whose spacings changed
    input logic timing_new,
    input logic flush,

    output logic [MaxRanks-1:0] pde_look,
    output logic [MaxRanks-1:0] sre_look,
    output logic [MaxRanks-1:0] pdx_look,
    output logic [MaxRanks-1:0] srx_look,

    output logic [NumBanks-1:0] act_look,
    output logic [NumBanks-1:0] pre_look,
    output logic [NumBanks-1:0] rd_look,
    output logic [NumBanks-1:0] wr_look,
    output logic [NumBanks-1:0] trcd_look,
    output logic [RankIndexes-1:0] refsb_look,
    output logic [MaxRanks-1:0] refab_look,
    output logic [MaxRanks-1:0] preab_look,

    input logic col_valid,
    input logic col_write,
    input logic [BankBits-1:0] col_bank,
    input logic row_valid,
    input eph_cmd_e row_cmd,
    input logic [BankBits-1:0] row_bank,
    // the row command is the urgent owner's and is placed ahead of the column command
    input logic row_first,

    // a changed set is taken in and nothing is placed
    output logic retiming,
    output logic col_ok,
    output logic [1:0] col_slot,
    output logic row_ok,
    output logic [1:0] row_slot
);

  localparam int TimerWidth = 11;
  localparam int FawDepth = 4;
  localparam int LookClocks = DfiPhases * LookCycles + DfiPhases - 1;

  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [DfiPhases-1:0] slots_t;

  // remaining clocks from slot 0 of the current cycle
  timer_t [NumBanks-1:0] act_timer;
  timer_t [NumBanks-1:0] col_timer;
  timer_t [NumBanks-1:0] pre_timer;
  timer_t [RankGroups-1:0] act_group_timer;
  timer_t [RankGroups-1:0] rd_group_timer;
  timer_t [RankGroups-1:0] wr_group_timer;
  timer_t [MaxRanks-1:0] act_rank_timer;
  timer_t [MaxRanks-1:0] rd_rank_timer;
  timer_t [MaxRanks-1:0] wr_rank_timer;
  timer_t [MaxRanks-1:0] pre_rank_timer;
  timer_t [MaxRanks-1:0][FawDepth-1:0] faw_timer;
  logic block_first;

  // power entry waits on every bank of the rank; the hold after PDE, SRE, PDX and SRX gates every
  // command of the rank
  timer_t [MaxRanks-1:0] entry_timer;
  timer_t [MaxRanks-1:0] pd_exit_timer;
  timer_t [MaxRanks-1:0] sr_exit_timer;
  timer_t [MaxRanks-1:0] hold_timer;

  // {rank, bg} of a bank id
  localparam int GroupBits = RankBits + BankGroupBits;
  localparam int RankShift = BankIndexBits + BankGroupBits;

  function automatic logic [GroupBits-1:0] group_of(input logic [BankBits-1:0] bank);
    return GroupBits'({(BankBits + 1)'(bank) >> RankShift, bank[BankGroupBits-1:0]});
  endfunction

  // derived spacings and flush loads of the working set
  timer_t rd_to_wr;
  timer_t wr_to_rd_s;
  timer_t wr_to_rd_l;
  timer_t wr_to_pre;
  timer_t refsb_to_act;
  timer_t rd_to_wr_group;
  timer_t flush_act;
  timer_t flush_col;
  timer_t flush_pre;
  timer_t flush_act_group;
  timer_t flush_rd_group;
  timer_t flush_wr_group;
  timer_t flush_act_rank;
  timer_t flush_rd_load;
  timer_t flush_wr_load;
  timer_t flush_faw;
  timer_t flush_entry;
  timer_t flush_pd_exit;
  timer_t flush_sr_exit;
  timer_t flush_hold;
  logic   retime_flush;

  eph_timing_spacings #(
      .TimerWidth(TimerWidth)
  ) u_spacings (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .timing_new(timing_new),
      .rd_to_wr(rd_to_wr),
      .wr_to_rd_s(wr_to_rd_s),
      .wr_to_rd_l(wr_to_rd_l),
      .wr_to_pre(wr_to_pre),
      .refsb_to_act(refsb_to_act),
      .rd_to_wr_group(rd_to_wr_group),
      .flush_act(flush_act),
      .flush_col(flush_col),
      .flush_pre(flush_pre),
      .flush_act_group(flush_act_group),
      .flush_rd_group(flush_rd_group),
      .flush_wr_group(flush_wr_group),
      .flush_act_rank(flush_act_rank),
      .flush_rd_load(flush_rd_load),
      .flush_wr_load(flush_wr_load),
      .flush_faw(flush_faw),
      .flush_entry(flush_entry),
      .flush_pd_exit(flush_pd_exit),
      .flush_sr_exit(flush_sr_exit),
      .flush_hold(flush_hold),
      .retiming(retiming),
      .retime_flush(retime_flush)
  );

  // tPPD, from every PRE and PREab to the next of the rank; it is not a field of the set
  localparam timer_t PreToPre = timer_t'(2);
  localparam timer_t FlushPreToPre = PreToPre + timer_t'(DfiPhases - 1);

  // the init flush and the reload after a new set
  logic timer_flush;

  assign timer_flush = flush || retime_flush;
  function automatic slots_t legal_slots(input timer_t remaining);
    slots_t slots;
    for (int slot = 0; slot < DfiPhases; slot++) begin
      slots[slot] = remaining <= timer_t'(DfiPhases + slot);
    end
    return slots;
  endfunction

  function automatic logic look_ready(input timer_t remaining);
    return remaining <= timer_t'(LookClocks);
  endfunction

  function automatic timer_t decay(input timer_t remaining);
    return (remaining > timer_t'(DfiPhases)) ? remaining - timer_t'(DfiPhases) : '0;
  endfunction

  function automatic timer_t update(input timer_t remaining, input logic load,
                                    input logic [1:0] slot, input timer_t spacing);
    timer_t decayed;
    timer_t loaded;
    decayed = decay(remaining);
    loaded  = spacing + timer_t'(slot);
    return (load && loaded > decayed) ? loaded : decayed;
  endfunction

  // a row and a column load in one cycle; the three compares run side by side
  function automatic timer_t update_both(input timer_t remaining, input logic row_load,
                                         input logic [1:0] row_offset, input timer_t row_spacing,
                                         input logic col_load, input logic [1:0] col_offset,
                                         input timer_t col_spacing);
    timer_t decayed;
    timer_t row_loaded;
    timer_t col_loaded;
    decayed = decay(remaining);
    row_loaded = row_load ? row_spacing + timer_t'(row_offset) : '0;
    col_loaded = col_load ? col_spacing + timer_t'(col_offset) : '0;
    if (col_loaded > decayed && col_loaded > row_loaded) return col_loaded;
    if (row_loaded > decayed) return row_loaded;
    return decayed;
  endfunction

  // look-ahead readiness for the ready stage; a rank that is not present is never ready
  logic [MaxRanks-1:0] hold_look;
  logic [MaxRanks-1:0] pre_rank_look;
  logic [NumBanks-1:0] pre_timer_look;

  always_comb begin
    for (int rank = 0; rank < MaxRanks; rank++) begin
      hold_look[rank] = (rank == 0 || timing.two_ranks) && !retiming &&
          look_ready(hold_timer[rank]);
      pre_rank_look[rank] = look_ready(pre_rank_timer[rank]);
      pde_look[rank] = hold_look[rank] && look_ready(entry_timer[rank]);
      sre_look[rank] = pde_look[rank];
      pdx_look[rank] = hold_look[rank] && look_ready(pd_exit_timer[rank]);
      srx_look[rank] = hold_look[rank] && look_ready(sr_exit_timer[rank]);
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      int rank;
      int group;
      rank = bank / RankBanks;
      group = rank * BankGroups + bank % BankGroups;
      pre_timer_look[bank] = look_ready(pre_timer[bank]);
      act_look[bank] = hold_look[rank] && look_ready(act_timer[bank]) &&
          look_ready(act_group_timer[group]) && look_ready(act_rank_timer[rank]) &&
          look_ready(faw_timer[rank][FawDepth-1]);
      pre_look[bank] = hold_look[rank] && pre_rank_look[rank] && pre_timer_look[bank];
      trcd_look[bank] = hold_look[rank] && look_ready(col_timer[bank]);
      rd_look[bank] = hold_look[rank] && look_ready(col_timer[bank]) &&
          look_ready(rd_group_timer[group]) && look_ready(rd_rank_timer[rank]);
      wr_look[bank] = hold_look[rank] && look_ready(col_timer[bank]) &&
          look_ready(wr_group_timer[group]) && look_ready(wr_rank_timer[rank]);
    end
    for (int rank = 0; rank < MaxRanks; rank++) begin
      preab_look[rank] = hold_look[rank] && pre_rank_look[rank] &&
          (&pre_timer_look[rank*RankBanks+:RankBanks]);
      refab_look[rank] = hold_look[rank];
      for (int bank = rank * RankBanks; bank < (rank + 1) * RankBanks; bank++) begin
        refab_look[rank] &= look_ready(act_timer[bank]);
      end
    end
    for (int index = 0; index < RankIndexes; index++) begin
      int rank;
      rank = index / BanksPerGroup;
      refsb_look[index] = hold_look[rank] && look_ready(act_rank_timer[rank]) &&
          look_ready(faw_timer[rank][FawDepth-1]);
      for (int group = 0; group < BankGroups; group++) begin
        refsb_look[index] &= look_ready(act_timer[index*BankGroups+group]) &&
            look_ready(act_group_timer[rank*BankGroups+group]);
      end
    end
  end

  // exact legality for the next cycle
  int col_rank;
  int row_rank;
  logic [GroupBits-1:0] col_group;
  logic [GroupBits-1:0] row_group;
  logic [RankIndexBits-1:0] row_index;
  slots_t [MaxRanks-1:0] hold_legal;
  slots_t col_legal;
  slots_t row_legal;
  slots_t act_common;
  logic row_two_clock;
  logic row_meets_col;

  assign col_rank  = eph_rank_of(col_bank);
  assign row_rank  = eph_rank_of(row_bank);
  assign col_group = group_of(col_bank);
  assign row_group = group_of(row_bank);
  assign row_index = row_bank[BankBits-1:BankGroupBits];

  always_comb begin
    for (int rank = 0; rank < MaxRanks; rank++) hold_legal[rank] = legal_slots(hold_timer[rank]);
  end

  always_comb begin
    col_legal = legal_slots(col_timer[col_bank]) & hold_legal[col_rank];
    if (col_write) begin
      col_legal &= legal_slots(wr_group_timer[col_group]) & legal_slots(wr_rank_timer[col_rank]);
    end else begin
      col_legal &= legal_slots(rd_group_timer[col_group]) & legal_slots(rd_rank_timer[col_rank]);
    end
  end

  always_comb begin
    act_common = legal_slots(act_rank_timer[row_rank]) &
        legal_slots(faw_timer[row_rank][FawDepth-1]);
    row_legal = '0;
    unique case (row_cmd)
      CmdAct: begin
        row_legal = act_common & legal_slots(act_timer[row_bank]) &
            legal_slots(act_group_timer[row_group]);
      end
      CmdPre: begin
        row_legal = legal_slots(pre_timer[row_bank]) & legal_slots(pre_rank_timer[row_rank]);
      end
      CmdPreab: begin
        row_legal = legal_slots(pre_rank_timer[row_rank]);
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (bank / RankBanks == row_rank) row_legal &= legal_slots(pre_timer[bank]);
        end
      end
      CmdRefsb: begin
        row_legal = act_common;
        for (int group = 0; group < BankGroups; group++) begin
          row_legal &= legal_slots(act_timer[{row_index, BankGroupBits'(group)}]) &
              legal_slots(act_group_timer[row_rank*BankGroups+group]);
        end
      end
      CmdRefab: begin
        row_legal = '1;
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (bank / RankBanks == row_rank) row_legal &= legal_slots(act_timer[bank]);
        end
      end
      CmdPde, CmdSre: row_legal = legal_slots(entry_timer[row_rank]);
      CmdPdx: row_legal = legal_slots(pd_exit_timer[row_rank]);
      CmdSrx: row_legal = legal_slots(sr_exit_timer[row_rank]);
      default: row_legal = '0;
    endcase
    row_legal &= hold_legal[row_rank];
  end

  // A row command may not share its bank with the same cycle's column command. PREab and REFab
  // meet only a column command of their own rank, but a power command keeps every column command
  // out of its cycle, because the other rank terminates the bus for it.
  always_comb begin
    row_two_clock = eph_two_clock(row_cmd);
    unique case (row_cmd)
      CmdAct, CmdPre: row_meets_col = col_valid && (col_bank == row_bank);
      CmdRefsb: row_meets_col = col_valid && (col_bank[BankBits-1:BankGroupBits] == row_index);
      CmdPreab, CmdRefab: row_meets_col = col_valid && (col_rank == row_rank);
      CmdPde, CmdPdx, CmdSre, CmdSrx: row_meets_col = col_valid;
      default: row_meets_col = 1'b1;
    endcase
  end

  // nothing is placed while a new set is taken in
  logic col_offer;
  logic row_offer;
  logic block_next;

  assign col_offer = col_valid && !retiming;
  assign row_offer = row_valid && !retiming;

  eph_slot_place u_slot_place (
      .block_first(block_first),
      .col_valid(col_offer),
      .col_legal(col_legal),
      .row_valid(row_offer),
      .row_first(row_first),
      .row_two_clock(row_two_clock),
      .row_meets_col(row_meets_col),
      .row_legal(row_legal),
      .col_ok(col_ok),
      .col_slot(col_slot),
      .row_ok(row_ok),
      .row_slot(row_slot),
      .block_next(block_next)
  );

  // timer updates for the placed commands
  logic   rd_fire;
  logic   wr_fire;
  logic   act_fire;
  logic   pre_fire;
  logic   preab_fire;
  logic   refsb_fire;
  logic   refab_fire;
  logic   pde_fire;
  logic   pdx_fire;
  logic   sre_fire;
  logic   srx_fire;
  logic   entry_load;
  timer_t entry_spacing;
  timer_t hold_spacing;

  assign rd_fire = col_ok && !col_write;
  assign wr_fire = col_ok && col_write;
  assign act_fire = row_ok && row_cmd == CmdAct;
  assign pre_fire = row_ok && row_cmd == CmdPre;
  assign preab_fire = row_ok && row_cmd == CmdPreab;
  assign refsb_fire = row_ok && row_cmd == CmdRefsb;
  assign refab_fire = row_ok && row_cmd == CmdRefab;
  assign pde_fire = row_ok && row_cmd == CmdPde;
  assign pdx_fire = row_ok && row_cmd == CmdPdx;
  assign sre_fire = row_ok && row_cmd == CmdSre;
  assign srx_fire = row_ok && row_cmd == CmdSrx;
  assign entry_load = pre_fire || preab_fire || refsb_fire || refab_fire;

  always_comb begin
    unique case (row_cmd)
      CmdRefab: entry_spacing = timer_t'(timing.trfc);
      CmdRefsb: entry_spacing = timer_t'(timing.trfcsb);
      default:  entry_spacing = timer_t'(timing.trp);
    endcase
    unique case (row_cmd)
      CmdPdx:  hold_spacing = timer_t'(timing.txp);
      CmdSrx:  hold_spacing = timer_t'(timing.txs);
      default: hold_spacing = timer_t'(timing.tcpded);
    endcase
  end

  // The power state timers are left out of the init flush. The init table plays no power command,
  // and loading tXS would hold the first command after init for longer than tRFC. A new set
  // reloads them, because a power command may precede it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_exit_timer <= '0;
      sr_exit_timer <= '0;
      hold_timer <= '0;
    end else if (retime_flush) begin
      pd_exit_timer <= {MaxRanks{flush_pd_exit}};
      sr_exit_timer <= {MaxRanks{flush_sr_exit}};
      hold_timer <= {MaxRanks{flush_hold}};
    end else begin
      for (int rank = 0; rank < MaxRanks; rank++) begin
        logic own;
        own = row_rank == rank;
        pd_exit_timer[rank] <= update(
            pd_exit_timer[rank], pde_fire && own, row_slot, timer_t'(timing.tpd)
        );
        sr_exit_timer[rank] <= update(
            sr_exit_timer[rank], sre_fire && own, row_slot, timer_t'(timing.tcsr)
        );
        hold_timer[rank] <= update(
            hold_timer[rank],
            (pde_fire || pdx_fire || sre_fire || srx_fire) && own,
            row_slot,
            hold_spacing
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_timer <= '0;
      col_timer <= '0;
      pre_timer <= '0;
      act_group_timer <= '0;
      rd_group_timer <= '0;
      wr_group_timer <= '0;
      act_rank_timer <= '0;
      rd_rank_timer <= '0;
      wr_rank_timer <= '0;
      pre_rank_timer <= '0;
      faw_timer <= '0;
      entry_timer <= '0;
      block_first <= 1'b0;
    end else if (timer_flush) begin
      act_timer <= {NumBanks{flush_act}};
      col_timer <= {NumBanks{flush_col}};
      pre_timer <= {NumBanks{flush_pre}};
      act_group_timer <= {RankGroups{flush_act_group}};
      rd_group_timer <= {RankGroups{flush_rd_group}};
      wr_group_timer <= {RankGroups{flush_wr_group}};
      act_rank_timer <= {MaxRanks{flush_act_rank}};
      rd_rank_timer <= {MaxRanks{flush_rd_load}};
      wr_rank_timer <= {MaxRanks{flush_wr_load}};
      pre_rank_timer <= {MaxRanks{FlushPreToPre}};
      faw_timer <= {(MaxRanks * FawDepth) {flush_faw}};
      entry_timer <= {MaxRanks{flush_entry}};
      block_first <= 1'b1;
    end else begin
      block_first <= block_next;

      for (int rank = 0; rank < MaxRanks; rank++) begin
        entry_timer[rank] <= update_both(
            entry_timer[rank],
            entry_load && row_rank == rank,
            row_slot,
            entry_spacing,
            wr_fire && col_rank == rank,
            col_slot,
            wr_to_pre
        );
      end

      for (int bank = 0; bank < NumBanks; bank++) begin
        logic own_row;
        logic own_col;
        logic own_index;
        logic own_rank;
        own_row   = row_bank == BankBits'(bank);
        own_col   = col_bank == BankBits'(bank);
        own_index = row_index == RankIndexBits'(bank / BankGroups);
        own_rank  = row_rank == bank / RankBanks;
        if (act_fire && own_row) begin
          act_timer[bank] <= update(act_timer[bank], 1'b1, row_slot, timer_t'(timing.trc));
        end else if (refab_fire && own_rank) begin
          act_timer[bank] <= update(act_timer[bank], 1'b1, row_slot, timer_t'(timing.trfc));
        end else if (refsb_fire && own_index) begin
          act_timer[bank] <= update(act_timer[bank], 1'b1, row_slot, timer_t'(timing.trfcsb));
        end else begin
          act_timer[bank] <= update(
              act_timer[bank],
              (pre_fire && own_row) || (preab_fire && own_rank),
              row_slot,
              timer_t'(timing.trp)
          );
        end

        col_timer[bank] <= update(
            col_timer[bank], act_fire && own_row, row_slot, timer_t'(timing.trcd)
        );

        if (act_fire && own_row) begin
          pre_timer[bank] <= update(pre_timer[bank], 1'b1, row_slot, timer_t'(timing.tras));
        end else if (wr_fire && own_col) begin
          pre_timer[bank] <= update(pre_timer[bank], 1'b1, col_slot, wr_to_pre);
        end else begin
          pre_timer[bank] <=
              update(pre_timer[bank], rd_fire && own_col, col_slot, timer_t'(timing.trtp));
        end
      end

      for (int group = 0; group < RankGroups; group++) begin
        logic own_row;
        logic own_col;
        logic own_rank;
        own_row  = row_group == GroupBits'(group);
        own_col  = col_group == GroupBits'(group);
        own_rank = row_rank == group / BankGroups;
        act_group_timer[group] <= update(
            act_group_timer[group],
            (act_fire && own_row) || (refsb_fire && own_rank),
            row_slot,
            timer_t'(timing.trrd_l)
        );
        if (wr_fire && own_col) begin
          rd_group_timer[group] <= update(rd_group_timer[group], 1'b1, col_slot, wr_to_rd_l);
          wr_group_timer[group] <= update(
              wr_group_timer[group], 1'b1, col_slot, timer_t'(timing.tccd_l_wr)
          );
        end else begin
          rd_group_timer[group] <= update(
              rd_group_timer[group], rd_fire && own_col, col_slot, timer_t'(timing.tccd_l)
          );
          wr_group_timer[group] <= update(
              wr_group_timer[group], rd_fire && own_col, col_slot, rd_to_wr_group
          );
        end
      end

      for (int rank = 0; rank < MaxRanks; rank++) begin
        logic own_row;
        logic own_col;
        own_row = row_rank == rank;
        own_col = col_rank == rank;
        if (refsb_fire && own_row) begin
          act_rank_timer[rank] <= update(act_rank_timer[rank], 1'b1, row_slot, refsb_to_act);
        end else begin
          act_rank_timer[rank] <=
              update(act_rank_timer[rank], act_fire && own_row, row_slot, timer_t'(timing.trrd_s));
        end

        pre_rank_timer[rank] <= update(
            pre_rank_timer[rank], (pre_fire || preab_fire) && own_row, row_slot, PreToPre
        );

        // a column command of the other rank loads the rank-switch spacings
        if (wr_fire) begin
          rd_rank_timer[rank] <= update(
              rd_rank_timer[rank],
              1'b1,
              col_slot,
              own_col ? wr_to_rd_s : timer_t'(timing.rank_wr_rd)
          );
          wr_rank_timer[rank] <= update(
              wr_rank_timer[rank],
              1'b1,
              col_slot,
              own_col ? timer_t'(timing.tccd_s) : timer_t'(timing.rank_wr_wr)
          );
        end else begin
          rd_rank_timer[rank] <= update(
              rd_rank_timer[rank],
              rd_fire,
              col_slot,
              own_col ? timer_t'(timing.tccd_s) : timer_t'(timing.rank_rd_rd)
          );
          wr_rank_timer[rank] <= update(
              wr_rank_timer[rank],
              rd_fire,
              col_slot,
              own_col ? rd_to_wr : timer_t'(timing.rank_rd_wr)
          );
        end

        // the oldest of the last four activates gates the next one
        if ((act_fire || refsb_fire) && own_row) begin
          faw_timer[rank][0] <= timer_t'(timing.tfaw) + timer_t'(row_slot);
          for (int position = 1; position < FawDepth; position++) begin
            faw_timer[rank][position] <= decay(faw_timer[rank][position-1]);
          end
        end else begin
          for (int position = 0; position < FawDepth; position++) begin
            faw_timer[rank][position] <= decay(faw_timer[rank][position]);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as a plain signal, which lint takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  // reference clock stamps of the last commands, for the checks below
  localparam int StampWidth = 32;
  typedef logic [StampWidth-1:0] stamp_t;

  stamp_t cycle_count;
  stamp_t col_time;
  stamp_t row_time;
  stamp_t flush_time;
  stamp_t [NumBanks-1:0] last_act;
  stamp_t [NumBanks-1:0] last_pre;
  stamp_t [NumBanks-1:0] last_rd;
  stamp_t [NumBanks-1:0] last_wr;
  stamp_t [RankIndexes-1:0] last_refsb;
  stamp_t [MaxRanks-1:0] last_refab;
  stamp_t [MaxRanks-1:0] last_rank_pre;
  stamp_t [MaxRanks-1:0] last_pde;
  stamp_t [MaxRanks-1:0] last_pdx;
  stamp_t [MaxRanks-1:0] last_sre;
  stamp_t [MaxRanks-1:0] last_srx;
  logic [NumBanks-1:0] seen_act;
  logic [NumBanks-1:0] seen_pre;
  logic [NumBanks-1:0] seen_rd;
  logic [NumBanks-1:0] seen_wr;
  logic [RankIndexes-1:0] seen_refsb;
  logic [MaxRanks-1:0] seen_refab;
  logic [MaxRanks-1:0] seen_rank_pre;
  logic [MaxRanks-1:0] seen_pde;
  logic [MaxRanks-1:0] seen_pdx;
  logic [MaxRanks-1:0] seen_sre;
  logic [MaxRanks-1:0] seen_srx;
  logic [MaxRanks-1:0] power_down;
  logic [MaxRanks-1:0] self_refresh;
  logic [NumBanks-1:0] row_covers;

  assign col_time   = (cycle_count + 1) * DfiPhases + stamp_t'(col_slot);
  assign row_time   = (cycle_count + 1) * DfiPhases + stamp_t'(row_slot);
  assign flush_time = (cycle_count + 1) * DfiPhases + stamp_t'(DfiPhases - 1);

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      row_covers[bank] = (preab_fire && row_rank == bank / RankBanks) ||
          (pre_fire && row_bank == BankBits'(bank));
    end
  end

  // a flush stamps every bank command and refresh, as the engine's timers take it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      last_act <= '0;
      last_pre <= '0;
      last_rd <= '0;
      last_wr <= '0;
      last_refsb <= '0;
      last_refab <= '0;
      last_rank_pre <= '0;
      seen_act <= '0;
      seen_pre <= '0;
      seen_rd <= '0;
      seen_wr <= '0;
      seen_refsb <= '0;
      seen_refab <= '0;
      seen_rank_pre <= '0;
    end else if (flush) begin
      cycle_count <= cycle_count + 1;
      last_act <= {NumBanks{flush_time}};
      last_pre <= {NumBanks{flush_time}};
      last_rd <= {NumBanks{flush_time}};
      last_wr <= {NumBanks{flush_time}};
      last_refsb <= {RankIndexes{flush_time}};
      last_refab <= {MaxRanks{flush_time}};
      last_rank_pre <= {MaxRanks{flush_time}};
      seen_act <= '1;
      seen_pre <= '1;
      seen_rd <= '1;
      seen_wr <= '1;
      seen_refsb <= '1;
      seen_refab <= '1;
      seen_rank_pre <= '1;
    end else begin
      cycle_count <= cycle_count + 1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (act_fire && row_bank == BankBits'(bank)) begin
          last_act[bank] <= row_time;
          seen_act[bank] <= 1'b1;
        end
        if (row_covers[bank]) begin
          last_pre[bank] <= row_time;
          seen_pre[bank] <= 1'b1;
        end
        if (rd_fire && col_bank == BankBits'(bank)) begin
          last_rd[bank] <= col_time;
          seen_rd[bank] <= 1'b1;
        end
        if (wr_fire && col_bank == BankBits'(bank)) begin
          last_wr[bank] <= col_time;
          seen_wr[bank] <= 1'b1;
        end
      end
      if (refsb_fire) begin
        last_refsb[row_index] <= row_time;
        seen_refsb[row_index] <= 1'b1;
      end
      if (refab_fire) begin
        last_refab[row_rank] <= row_time;
        seen_refab[row_rank] <= 1'b1;
      end
      if (pre_fire || preab_fire) begin
        last_rank_pre[row_rank] <= row_time;
        seen_rank_pre[row_rank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pde <= '0;
      last_pdx <= '0;
      last_sre <= '0;
      last_srx <= '0;
      seen_pde <= '0;
      seen_pdx <= '0;
      seen_sre <= '0;
      seen_srx <= '0;
      power_down <= '0;
      self_refresh <= '0;
    end else begin
      if (pde_fire) begin
        last_pde[row_rank]   <= row_time;
        seen_pde[row_rank]   <= 1'b1;
        power_down[row_rank] <= 1'b1;
      end
      if (pdx_fire) begin
        last_pdx[row_rank]   <= row_time;
        seen_pdx[row_rank]   <= 1'b1;
        power_down[row_rank] <= 1'b0;
      end
      if (sre_fire) begin
        last_sre[row_rank] <= row_time;
        seen_sre[row_rank] <= 1'b1;
        self_refresh[row_rank] <= 1'b1;
      end
      if (srx_fire) begin
        last_srx[row_rank] <= row_time;
        seen_srx[row_rank] <= 1'b1;
        self_refresh[row_rank] <= 1'b0;
      end
    end
  end

  eph_timing_trcd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      col_ok && seen_act[col_bank] |-> col_time - last_act[col_bank] >= stamp_t'(timing.trcd));

  eph_timing_trp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      act_fire && seen_pre[row_bank] |-> row_time - last_pre[row_bank] >= stamp_t'(timing.trp));

  eph_timing_trc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      act_fire && seen_act[row_bank] |-> row_time - last_act[row_bank] >= stamp_t'(timing.trc));

  eph_timing_trfc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      act_fire && seen_refab[row_rank] |->
      row_time - last_refab[row_rank] >= stamp_t'(timing.trfc));

  eph_timing_trfcsb :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      act_fire && seen_refsb[row_index] |->
      row_time - last_refsb[row_index] >= stamp_t'(timing.trfcsb));

  logic [NumBanks-1:0] pre_allowed;
  logic [MaxRanks-1:0] rank_pre_allowed;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      pre_allowed[bank] = (!seen_act[bank] || row_time - last_act[bank] >= stamp_t'(timing.tras)) &&
          (!seen_rd[bank] || row_time - last_rd[bank] >= stamp_t'(timing.trtp)) &&
          (!seen_wr[bank] || row_time - last_wr[bank] >=
           stamp_t'(timing.tcwl) + BurstPhases + stamp_t'(timing.twr));
    end
    for (int rank = 0; rank < MaxRanks; rank++) begin
      rank_pre_allowed[rank] = &pre_allowed[rank*RankBanks+:RankBanks];
    end
  end

  eph_timing_tras :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pre_fire && seen_act[row_bank] |->
      row_time - last_act[row_bank] >= stamp_t'(timing.tras));

  eph_timing_trtp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pre_fire && seen_rd[row_bank] |-> row_time - last_rd[row_bank] >= stamp_t'(timing.trtp));

  eph_timing_write_to_pre :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pre_fire && seen_wr[row_bank] |->
      row_time - last_wr[row_bank] >= stamp_t'(timing.tcwl) + BurstPhases + stamp_t'(timing.twr));

  eph_timing_preab :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      preab_fire |-> rank_pre_allowed[row_rank]);

  eph_timing_tppd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pre_fire || preab_fire) && seen_rank_pre[row_rank] |->
      row_time - last_rank_pre[row_rank] >= stamp_t'(PreToPre));

  // power entry: tRP, tRFC, tRFCsb and write recovery passed on every bank of the rank
  function automatic logic entry_allowed(input stamp_t time_placed, input int rank);
    logic allowed;
    allowed = !seen_refab[rank] || time_placed - last_refab[rank] >= stamp_t'(timing.trfc);
    for (int index = rank * BanksPerGroup; index < (rank + 1) * BanksPerGroup; index++) begin
      allowed &= !seen_refsb[index] || time_placed - last_refsb[index] >= stamp_t'(timing.trfcsb);
    end
    for (int bank = rank * RankBanks; bank < (rank + 1) * RankBanks; bank++) begin
      allowed &= (!seen_pre[bank] || time_placed - last_pre[bank] >= stamp_t'(timing.trp)) &&
          (!seen_wr[bank] || time_placed - last_wr[bank] >=
           stamp_t'(timing.tcwl) + BurstPhases + stamp_t'(timing.twr));
    end
    return allowed;
  endfunction

  function automatic stamp_t longest(input stamp_t first, input stamp_t second);
    return (first > second) ? first : second;
  endfunction

  // every command keeps tCPDED after PDE and SRE, tXP after PDX and tXS after SRX of its rank
  function automatic logic power_settled(input stamp_t time_placed, input int rank);
    return (!seen_pde[rank] || time_placed - last_pde[rank] >= stamp_t'(timing.tcpded)) &&
        (!seen_sre[rank] || time_placed - last_sre[rank] >= stamp_t'(timing.tcpded)) &&
        (!seen_pdx[rank] || time_placed - last_pdx[rank] >= stamp_t'(timing.txp)) &&
        (!seen_srx[rank] || time_placed - last_srx[rank] >= stamp_t'(timing.txs));
  endfunction

  // The stamp functions are evaluated into signals first, because a function called inside an
  // assertion reads the stamps already updated at the same edge in some simulators.
  stamp_t look_time;

  logic [MaxRanks-1:0] any_look;
  logic entry_clear_row;
  logic [MaxRanks-1:0] entry_clear_look;
  logic settled_col;
  logic settled_row;
  logic [MaxRanks-1:0] settled_look;

  assign look_time = (cycle_count + stamp_t'(LookCycles) + 1) * DfiPhases - 1;

  always_comb begin
    entry_clear_row = entry_allowed(row_time, row_rank);
    settled_col = power_settled(col_time, col_rank);
    settled_row = power_settled(row_time, row_rank);
    for (int rank = 0; rank < MaxRanks; rank++) begin
      entry_clear_look[rank] = entry_allowed(look_time, rank);
      settled_look[rank] = power_settled(look_time, rank);
      any_look[rank] = |{act_look[rank*RankBanks+:RankBanks], pre_look[rank*RankBanks+:RankBanks],
                         rd_look[rank*RankBanks+:RankBanks], wr_look[rank*RankBanks+:RankBanks],
                         trcd_look[rank*RankBanks+:RankBanks],
                         refsb_look[rank*BanksPerGroup+:BanksPerGroup], refab_look[rank],
                         preab_look[rank], pde_look[rank], sre_look[rank], pdx_look[rank],
                         srx_look[rank]};
    end
  end

  eph_timing_power_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pde_fire || sre_fire |-> entry_clear_row);

  eph_timing_power_down_exit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pdx_fire && seen_pde[row_rank] |->
      row_time - last_pde[row_rank] >= longest(
      stamp_t'(timing.tpd), stamp_t'(timing.tcpded)
  ));

  eph_timing_self_refresh_exit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      srx_fire && seen_sre[row_rank] |->
      row_time - last_sre[row_rank] >= longest(
      stamp_t'(timing.tcsr), stamp_t'(timing.tcpded)
  ));

  eph_timing_col_power_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) col_ok |-> settled_col);

  eph_timing_row_power_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) row_ok |-> settled_row);

  // the engine does not hold other commands in a power state; the scheduler must not offer them
  eph_timing_only_exit_in_power_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(col_ok && power_down[col_rank]) && !(row_ok && power_down[row_rank] && row_cmd != CmdPdx));

  eph_timing_only_exit_in_self_refresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(col_ok && self_refresh[col_rank]) &&
      !(row_ok && self_refresh[row_rank] && row_cmd != CmdSrx));

  eph_timing_exit_from_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!pdx_fire || power_down[row_rank]) && (!srx_fire || self_refresh[row_rank]));

  eph_timing_power_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pde_fire || pdx_fire || sre_fire || srx_fire) |-> !col_ok);

  eph_timing_quiet_while_retiming :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retiming |-> !col_ok && !row_ok && any_look == '0);

  eph_timing_no_slot_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      col_ok && row_ok |-> row_slot != col_slot && {1'b0, row_slot} != {1'b0, col_slot} + 3'd1 &&
      !(row_two_clock && {1'b0, col_slot} == {1'b0, row_slot} + 3'd1));

  eph_timing_first_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      block_first |-> !(col_ok && col_slot == 2'd0) && !(row_ok && row_slot == 2'd0));

  eph_timing_row_apart_from_col :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) row_ok && col_ok |-> !row_meets_col);

  // the urgent owner's row command takes its earliest legal slot
  slots_t owner_free;
  logic [1:0] owner_slot;
  always_comb begin
    owner_free = row_legal;
    if (block_first) owner_free[0] = 1'b0;
    owner_slot = '0;
    for (int slot = DfiPhases - 1; slot >= 0; slot--) begin
      if (owner_free[slot]) owner_slot = 2'(slot);
    end
  end

  eph_timing_row_first_earliest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      row_first && row_offer && owner_free != '0 |-> row_ok && row_slot == owner_slot);

  // readiness reported for slot 3 of the last cycle the look-ahead covers
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_look
    eph_timing_look_trcd :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (rd_look[bank] || wr_look[bank] || trcd_look[bank]) && seen_act[bank] |->
        look_time - last_act[bank] >= stamp_t'(timing.trcd));

    eph_timing_look_trp :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        act_look[bank] && seen_pre[bank] |-> look_time - last_pre[bank] >= stamp_t'(timing.trp));

    eph_timing_look_trc :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        act_look[bank] && seen_act[bank] |-> look_time - last_act[bank] >= stamp_t'(timing.trc));

    eph_timing_look_tras :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pre_look[bank] && seen_act[bank] |-> look_time - last_act[bank] >= stamp_t'(timing.tras));

    eph_timing_look_trtp :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pre_look[bank] && seen_rd[bank] |-> look_time - last_rd[bank] >= stamp_t'(timing.trtp));

    eph_timing_look_write_to_pre :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pre_look[bank] && seen_wr[bank] |->
        look_time - last_wr[bank] >= stamp_t'(timing.tcwl) + BurstPhases + stamp_t'(timing.twr));
  end

  for (genvar rank = 0; rank < MaxRanks; rank++) begin : g_rank
    eph_timing_look_tppd :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (preab_look[rank] || (|pre_look[rank*RankBanks+:RankBanks])) && seen_rank_pre[rank] |->
        look_time - last_rank_pre[rank] >= stamp_t'(PreToPre));

    eph_timing_look_power_entry :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pde_look[rank] || sre_look[rank] |-> entry_clear_look[rank]);

    eph_timing_look_power_settled :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        any_look[rank] |-> settled_look[rank]);

    eph_timing_look_power_down_exit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pdx_look[rank] && seen_pde[rank] |->
        look_time - last_pde[rank] >= longest(
        stamp_t'(timing.tpd), stamp_t'(timing.tcpded)
    ));

    eph_timing_look_self_refresh_exit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        srx_look[rank] && seen_sre[rank] |->
        look_time - last_sre[rank] >= longest(
        stamp_t'(timing.tcsr), stamp_t'(timing.tcpded)
    ));
  end

  // a column command after the other rank's last RD and WR
  if (MaxRanks > 1) begin : g_switch
    stamp_t [MaxRanks-1:0] last_rank_rd;
    stamp_t [MaxRanks-1:0] last_rank_wr;
    logic   [MaxRanks-1:0] seen_rank_rd;
    logic   [MaxRanks-1:0] seen_rank_wr;
    logic   [RankBits-1:0] other;

    assign other = ~RankBits'(col_rank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_rank_rd <= '0;
        last_rank_wr <= '0;
        seen_rank_rd <= '0;
        seen_rank_wr <= '0;
      end else if (flush) begin
        last_rank_rd <= {MaxRanks{flush_time}};
        last_rank_wr <= {MaxRanks{flush_time}};
        seen_rank_rd <= '1;
        seen_rank_wr <= '1;
      end else begin
        if (rd_fire) begin
          last_rank_rd[col_rank] <= col_time;
          seen_rank_rd[col_rank] <= 1'b1;
        end
        if (wr_fire) begin
          last_rank_wr[col_rank] <= col_time;
          seen_rank_wr[col_rank] <= 1'b1;
        end
      end
    end

    eph_timing_rank_rd_rd :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rd_fire && seen_rank_rd[other] |->
        col_time - last_rank_rd[other] >= stamp_t'(timing.rank_rd_rd));

    eph_timing_rank_wr_rd :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rd_fire && seen_rank_wr[other] |->
        col_time - last_rank_wr[other] >= stamp_t'(timing.rank_wr_rd));

    eph_timing_rank_wr_wr :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wr_fire && seen_rank_wr[other] |->
        col_time - last_rank_wr[other] >= stamp_t'(timing.rank_wr_wr));

    eph_timing_rank_rd_wr :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wr_fire && seen_rank_rd[other] |->
        col_time - last_rank_rd[other] >= stamp_t'(timing.rank_rd_wr));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

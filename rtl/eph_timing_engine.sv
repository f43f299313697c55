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
    // refresh interval and power-down timings belong to the refresh unit
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_timing_t timing,
    // not yet used: the init flush and power commands are not built
    input logic flush,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pde_look,
    output logic sre_look,
    output logic pdx_look,
    output logic srx_look,

    output logic [NumBanks-1:0] act_look,
    output logic [NumBanks-1:0] pre_look,
    output logic [NumBanks-1:0] rd_look,
    output logic [NumBanks-1:0] wr_look,
    output logic [NumBanks-1:0] trcd_look,
    output logic [BanksPerGroup-1:0] refsb_look,
    output logic refab_look,
    output logic preab_look,

    input logic col_valid,
    input logic col_write,
    input logic [BankBits-1:0] col_bank,
    input logic row_valid,
    input eph_cmd_e row_cmd,
    input logic [BankBits-1:0] row_bank,

    output logic col_ok,
    output logic [1:0] col_slot,
    output logic row_ok,
    output logic [1:0] row_slot
);

  localparam int TimerWidth = 11;
  localparam int BankIndexes = BanksPerGroup;
  localparam int FawDepth = 4;
  localparam int LookClocks = DfiPhases * LookCycles + DfiPhases - 1;

  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [DfiPhases-1:0] slots_t;

  // remaining clocks from slot 0 of the current cycle
  timer_t [NumBanks-1:0] act_timer;
  timer_t [NumBanks-1:0] col_timer;
  timer_t [NumBanks-1:0] pre_timer;
  timer_t [BankGroups-1:0] act_group_timer;
  timer_t [BankGroups-1:0] rd_group_timer;
  timer_t [BankGroups-1:0] wr_group_timer;
  timer_t act_rank_timer;
  timer_t rd_rank_timer;
  timer_t wr_rank_timer;
  timer_t [FawDepth-1:0] faw_timer;
  logic block_first;

  // derived spacings, registered from the static timing set; they reset to a value above any
  // real spacing, so that a command in the first cycle after reset is never placed early
  localparam timer_t SpacingReset = timer_t'(1) << (TimerWidth - 1);
  timer_t rd_to_wr;
  timer_t wr_to_rd_s;
  timer_t wr_to_rd_l;
  timer_t wr_to_pre;
  timer_t refsb_to_act;
  timer_t rd_to_wr_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_to_wr <= SpacingReset;
      wr_to_rd_s <= SpacingReset;
      wr_to_rd_l <= SpacingReset;
      wr_to_pre <= SpacingReset;
      refsb_to_act <= SpacingReset;
      rd_to_wr_group <= SpacingReset;
    end else begin
      rd_to_wr <= timer_t'(timing.tcl) + timer_t'(10) - timer_t'(timing.tcwl);
      wr_to_rd_s <= timer_t'(timing.tcwl) + timer_t'(BurstPhases) + timer_t'(timing.twtr_s);
      wr_to_rd_l <= timer_t'(timing.tcwl) + timer_t'(BurstPhases) + timer_t'(timing.twtr_l);
      wr_to_pre <= timer_t'(timing.tcwl) + timer_t'(BurstPhases) + timer_t'(timing.twr);
      refsb_to_act <= (timing.trefsbrd > timing.trrd_s) ? timer_t'(timing.trefsbrd) :
          timer_t'(timing.trrd_s);
      rd_to_wr_group <= (timing.tccd_l > timing.tcl + 8'd10 - timing.tcwl) ?
          timer_t'(timing.tccd_l) : timer_t'(timing.tcl) + timer_t'(10) - timer_t'(timing.tcwl);
    end
  end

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

  assign pde_look = 1'b0;
  assign sre_look = 1'b0;
  assign pdx_look = 1'b0;
  assign srx_look = 1'b0;

  // look-ahead readiness for the ready stage
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      act_look[bank] = look_ready(act_timer[bank]) && look_ready(act_group_timer[bank%BankGroups])
          && look_ready(act_rank_timer) && look_ready(faw_timer[FawDepth-1]);
      pre_look[bank] = look_ready(pre_timer[bank]);
      trcd_look[bank] = look_ready(col_timer[bank]);
      rd_look[bank] = look_ready(col_timer[bank]) && look_ready(rd_group_timer[bank%BankGroups]) &&
          look_ready(rd_rank_timer);
      wr_look[bank] = look_ready(col_timer[bank]) && look_ready(wr_group_timer[bank%BankGroups]) &&
          look_ready(wr_rank_timer);
    end
    preab_look = &pre_look;
    refab_look = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      refab_look &= look_ready(act_timer[bank]);
    end
    for (int index = 0; index < BankIndexes; index++) begin
      refsb_look[index] = look_ready(act_rank_timer) && look_ready(faw_timer[FawDepth-1]);
      for (int group = 0; group < BankGroups; group++) begin
        refsb_look[index] &= look_ready(act_timer[index*BankGroups+group]) &&
            look_ready(act_group_timer[group]);
      end
    end
  end

  // exact legality for the next cycle
  logic [BankGroupBits-1:0] col_group;
  logic [BankGroupBits-1:0] row_group;
  logic [BankIndexBits-1:0] row_index;
  slots_t col_legal;
  slots_t row_legal;
  slots_t act_common;
  logic row_two_clock;
  logic row_meets_col;

  assign col_group = col_bank[BankGroupBits-1:0];
  assign row_group = row_bank[BankGroupBits-1:0];
  assign row_index = row_bank[BankBits-1:BankGroupBits];

  always_comb begin
    col_legal = legal_slots(col_timer[col_bank]);
    if (col_write) begin
      col_legal &= legal_slots(wr_group_timer[col_group]) & legal_slots(wr_rank_timer);
    end else begin
      col_legal &= legal_slots(rd_group_timer[col_group]) & legal_slots(rd_rank_timer);
    end
  end

  always_comb begin
    act_common = legal_slots(act_rank_timer) & legal_slots(faw_timer[FawDepth-1]);
    row_legal  = '0;
    unique case (row_cmd)
      CmdAct: begin
        row_legal = act_common & legal_slots(act_timer[row_bank]) &
            legal_slots(act_group_timer[row_group]);
      end
      CmdPre:  row_legal = legal_slots(pre_timer[row_bank]);
      CmdPreab: begin
        row_legal = '1;
        for (int bank = 0; bank < NumBanks; bank++) row_legal &= legal_slots(pre_timer[bank]);
      end
      CmdRefsb: begin
        row_legal = act_common;
        for (int group = 0; group < BankGroups; group++) begin
          row_legal &= legal_slots(act_timer[{row_index, BankGroupBits'(group)}]) &
              legal_slots(act_group_timer[group]);
        end
      end
      CmdRefab: begin
        row_legal = '1;
        for (int bank = 0; bank < NumBanks; bank++) row_legal &= legal_slots(act_timer[bank]);
      end
      default: row_legal = '0;
    endcase
  end

  // a row command may not share its bank with the same cycle's column command
  always_comb begin
    row_two_clock = eph_two_clock(row_cmd);
    unique case (row_cmd)
      CmdAct, CmdPre: row_meets_col = col_valid && (col_bank == row_bank);
      CmdRefsb: row_meets_col = col_valid && (col_bank[BankBits-1:BankGroupBits] == row_index);
      CmdPreab, CmdRefab: row_meets_col = col_valid;
      default: row_meets_col = 1'b1;
    endcase
  end

  logic block_next;

  eph_slot_place u_slot_place (
      .block_first(block_first),
      .col_valid(col_valid),
      .col_legal(col_legal),
      .row_valid(row_valid),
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
  logic rd_fire;
  logic wr_fire;
  logic act_fire;
  logic pre_fire;
  logic preab_fire;
  logic refsb_fire;
  logic refab_fire;

  assign rd_fire = col_ok && !col_write;
  assign wr_fire = col_ok && col_write;
  assign act_fire = row_ok && row_cmd == CmdAct;
  assign pre_fire = row_ok && row_cmd == CmdPre;
  assign preab_fire = row_ok && row_cmd == CmdPreab;
  assign refsb_fire = row_ok && row_cmd == CmdRefsb;
  assign refab_fire = row_ok && row_cmd == CmdRefab;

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
      faw_timer <= '0;
      block_first <= 1'b0;
    end else begin
      block_first <= block_next;

      for (int bank = 0; bank < NumBanks; bank++) begin
        logic own_row;
        logic own_col;
        logic own_index;
        own_row   = row_bank == BankBits'(bank);
        own_col   = col_bank == BankBits'(bank);
        own_index = row_index == BankIndexBits'(bank / BankGroups);
        if (act_fire && own_row) begin
          act_timer[bank] <= update(act_timer[bank], 1'b1, row_slot, timer_t'(timing.trc));
        end else if (refab_fire) begin
          act_timer[bank] <= update(act_timer[bank], 1'b1, row_slot, timer_t'(timing.trfc));
        end else if (refsb_fire && own_index) begin
          act_timer[bank] <= update(act_timer[bank], 1'b1, row_slot, timer_t'(timing.trfcsb));
        end else begin
          act_timer[bank] <= update(act_timer[bank], (pre_fire && own_row) || preab_fire, row_slot,
                                    timer_t'(timing.trp));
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

      for (int group = 0; group < BankGroups; group++) begin
        logic own_row;
        logic own_col;
        own_row = row_group == BankGroupBits'(group);
        own_col = col_group == BankGroupBits'(group);
        act_group_timer[group] <= update(
            act_group_timer[group],
            (act_fire && own_row) || refsb_fire,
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

      if (refsb_fire) begin
        act_rank_timer <= update(act_rank_timer, 1'b1, row_slot, refsb_to_act);
      end else begin
        act_rank_timer <= update(act_rank_timer, act_fire, row_slot, timer_t'(timing.trrd_s));
      end

      if (wr_fire) begin
        rd_rank_timer <= update(rd_rank_timer, 1'b1, col_slot, wr_to_rd_s);
        wr_rank_timer <= update(wr_rank_timer, 1'b1, col_slot, timer_t'(timing.tccd_s));
      end else begin
        rd_rank_timer <= update(rd_rank_timer, rd_fire, col_slot, timer_t'(timing.tccd_s));
        wr_rank_timer <= update(wr_rank_timer, rd_fire, col_slot, rd_to_wr);
      end

      // the oldest of the last four activates gates the next one
      if (act_fire || refsb_fire) begin
        faw_timer[0] <= timer_t'(timing.tfaw) + timer_t'(row_slot);
        for (int position = 1; position < FawDepth; position++) begin
          faw_timer[position] <= decay(faw_timer[position-1]);
        end
      end else begin
        for (int position = 0; position < FawDepth; position++) begin
          faw_timer[position] <= decay(faw_timer[position]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // disable iff reads the reset as a plain signal, which lint takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  // reference clock stamps of the last command per bank, for the checks below
  localparam int StampWidth = 32;
  typedef logic [StampWidth-1:0] stamp_t;

  stamp_t cycle_count;
  stamp_t col_time;
  stamp_t row_time;
  stamp_t [NumBanks-1:0] last_act;
  stamp_t [NumBanks-1:0] last_pre;
  stamp_t [NumBanks-1:0] last_rd;
  stamp_t [NumBanks-1:0] last_wr;
  logic [NumBanks-1:0] seen_act;
  logic [NumBanks-1:0] seen_pre;
  logic [NumBanks-1:0] seen_rd;
  logic [NumBanks-1:0] seen_wr;
  logic [NumBanks-1:0] row_covers;

  assign col_time = (cycle_count + 1) * DfiPhases + stamp_t'(col_slot);
  assign row_time = (cycle_count + 1) * DfiPhases + stamp_t'(row_slot);

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      row_covers[bank] = preab_fire || (pre_fire && row_bank == BankBits'(bank));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      last_act <= '0;
      last_pre <= '0;
      last_rd <= '0;
      last_wr <= '0;
      seen_act <= '0;
      seen_pre <= '0;
      seen_rd <= '0;
      seen_wr <= '0;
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
    end
  end

  eph_timing_trcd :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_ok && seen_act[col_bank] |-> col_time - last_act[col_bank] >= stamp_t'(timing.trcd));

  eph_timing_trp :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_fire && seen_pre[row_bank] |-> row_time - last_pre[row_bank] >= stamp_t'(timing.trp));

  eph_timing_trc :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_fire && seen_act[row_bank] |-> row_time - last_act[row_bank] >= stamp_t'(timing.trc));

  logic [NumBanks-1:0] pre_allowed;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      pre_allowed[bank] = (!seen_act[bank] || row_time - last_act[bank] >= stamp_t'(timing.tras)) &&
          (!seen_rd[bank] || row_time - last_rd[bank] >= stamp_t'(timing.trtp)) &&
          (!seen_wr[bank] || row_time - last_wr[bank] >=
           stamp_t'(timing.tcwl) + BurstPhases + stamp_t'(timing.twr));
    end
  end

  eph_timing_tras :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_fire && seen_act[row_bank] |->
      row_time - last_act[row_bank] >= stamp_t'(timing.tras));

  eph_timing_trtp :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_fire && seen_rd[row_bank] |-> row_time - last_rd[row_bank] >= stamp_t'(timing.trtp));

  eph_timing_write_to_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_fire && seen_wr[row_bank] |->
      row_time - last_wr[row_bank] >= stamp_t'(timing.tcwl) + BurstPhases + stamp_t'(timing.twr));

  eph_timing_preab :
  assert property (@(posedge clk) disable iff (!rst_n) preab_fire |-> &pre_allowed);

  eph_timing_no_slot_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_ok && row_ok |-> row_slot != col_slot && {1'b0, row_slot} != {1'b0, col_slot} + 3'd1 &&
      !(row_two_clock && {1'b0, col_slot} == {1'b0, row_slot} + 3'd1));

  eph_timing_first_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_first |-> !(col_ok && col_slot == 2'd0) && !(row_ok && row_slot == 2'd0));

  eph_timing_row_apart_from_col :
  assert property (@(posedge clk) disable iff (!rst_n) row_ok && col_ok |-> !row_meets_col);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

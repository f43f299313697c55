module eph_sched_pick
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqDepth = CFG.wq_depth,
    localparam int RqDepth = eph_rq_entries(CFG)
) (
    input logic clk,
    input logic rst_n,
    // only the column and activate spacings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic hold,
    // the engine takes in a changed set and places nothing
    input logic retiming,
    input logic mode_write,
    input logic owner_valid,
    input logic owner_read,
    input logic [EntryBits-1:0] owner_entry,
    input logic [BankBits-1:0] owner_bank,

    // ready stage registers
    input logic [WqDepth-1:0] wq_col,
    input logic [WqDepth-1:0][1:0] wq_col_class,
    input logic [WqDepth-1:0] wq_row,
    input logic [WqDepth-1:0][1:0] wq_row_class,
    input logic [RqDepth-1:0] rq_col,
    input logic [RqDepth-1:0][1:0] rq_col_class,
    input logic [RqDepth-1:0] rq_row,
    input logic [RqDepth-1:0][1:0] rq_row_class,
    input eph_row_pick_t ref_pick,
    input eph_row_pick_t pwr_pick,

    // queue state
    input eph_dram_addr_t [WqDepth-1:0] wq_addr,
    input logic [WqDepth-1:0][WqDepth-1:0] wq_older,
    input eph_dram_addr_t [RqDepth-1:0] rq_addr,
    input logic [RqDepth-1:0][RqDepth-1:0] rq_older,
    input logic [NumBanks-1:0] bank_open,

    // commands on the DFI outputs, and the flops that place them in their slots
    // the masks need only the commands' entries and banks, the slots only the commands
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_col_pick_t dfi_col,
    input eph_row_pick_t dfi_row,
    input eph_dfi_cmd_t [DfiPhases-1:0] dfi_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // select 3 registers
    output eph_col_pick_t s3_col,
    output eph_row_pick_t s3_row,
    output logic s3_row_first
);

  // Pipeline positions, for a pick that select 1 makes in cycle t (it reaches the DFI in t + 3):
  // the ready stage behind it saw the timers and banks of every command on the DFI up to t - 1,
  // and the queues up to t - 2. The commands it did not see are kept apart from it in two ways.
  // Per-entry masks, registered in t - 1 from the DFI outputs, select 3 and select 2's choice,
  // hold back the entries whose bank, or for a column command whose bank group, meets a command
  // on the DFI in t - 1, t or t + 1. Select 2, in t + 1, then passes the pick only if its
  // earliest legal clock falls in t + 3 given the column commands and ACTs on the DFI in t and
  // t + 1 and in select 3, so select 3 never holds a column or activate choice that it cannot
  // place while select 1 masks it.

  // spacings that decide which in-flight column commands mask others of their bank group
  logic wr_group_long;
  logic rd_group_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_group_long <= 1'b1;
      rd_group_long <= 1'b1;
    end else begin
      wr_group_long <= timing.tccd_l_wr > 8'd12 ||
          10'(timing.tcwl) + 10'(BurstPhases) + 10'(timing.twtr_l) > 10'd12;
      rd_group_long <= timing.tccd_l > 8'd12 || 10'(timing.tcl) + 10'd10 > 10'(timing.tcwl) + 10'd12;
    end
  end

  // Slots of an in-flight command from which a spacing reaches past a placement cycle `gap`
  // cycles later: slot + spacing > 4 gap + 3. Select 3's slot is not known yet, so it counts as
  // slot 3.
  typedef struct packed {
    logic select3;
    logic [DfiPhases-1:0] outputs;
    logic [DfiPhases-1:0] earlier;
  } late_t;

  function automatic late_t late_slots(input logic [9:0] spacing);
    late_t late;
    logic [DfiPhases-1:0] select3_slots;
    for (int slot = 0; slot < DfiPhases; slot++) begin
      select3_slots[slot] = 11'(spacing) + 11'(slot) > 11'(2 * DfiPhases - 1);
      late.outputs[slot] = 11'(spacing) + 11'(slot) > 11'(3 * DfiPhases - 1);
      late.earlier[slot] = 11'(spacing) + 11'(slot) > 11'(4 * DfiPhases - 1);
    end
    late.select3 = select3_slots[DfiPhases-1];
    return late;
  endfunction

  // each spacing reads a few fields of the set
  /* verilator lint_off UNUSEDSIGNAL */

  // rank spacing from a column command to the next, by {other rank, from WR, to WR}
  function automatic logic [9:0] col_spacing(input eph_timing_t set, input logic [2:0] kind);
    unique case (kind)
      3'b000, 3'b011: return 10'(set.tccd_s);
      3'b001: return 10'(set.tcl) + 10'd10 - 10'(set.tcwl);
      3'b010: return 10'(set.tcwl) + 10'(BurstPhases) + 10'(set.twtr_s);
      3'b100: return 10'(set.rank_rd_rd);
      3'b101: return 10'(set.rank_rd_wr);
      3'b110: return 10'(set.rank_wr_rd);
      default: return 10'(set.rank_wr_wr);
    endcase
  endfunction

  // ACT spacings within a rank
  localparam int ActOtherGroup = 0;
  localparam int ActSameGroup = 1;
  localparam int ActAfterRefsb = 2;

  // The fourth-last ACT of a rank is at least 3 tRRD_S before the last one, so tFAW reaches at
  // most tFAW - 3 tRRD_S past the last ACT. An ACT to the same group or a REFsb waits tRRD_L
  // after an ACT, and every ACT tRRD_L and tREFSBRD after a REFsb.
  function automatic logic [9:0] act_spacing(input eph_timing_t set, input int kind);
    logic [9:0] window;
    logic [9:0] spacing;
    window = (10'(set.tfaw) > 10'd3 * 10'(set.trrd_s)) ? 10'(set.tfaw) - 10'd3 * 10'(set.trrd_s) :
        '0;
    unique case (kind)
      ActOtherGroup: spacing = 10'(set.trrd_s);
      ActSameGroup: spacing = 10'(set.trrd_l);
      default: spacing = (set.trefsbrd > set.trrd_l) ? 10'(set.trefsbrd) : 10'(set.trrd_l);
    endcase
    return (window > spacing) ? window : spacing;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  late_t [7:0] col_late;
  late_t [2:0] act_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_late <= '1;
      act_late <= '1;
    end else begin
      for (int kind = 0; kind < 8; kind++) col_late[kind] <= late_slots(col_spacing(timing, 3'(kind)));
      for (int kind = 0; kind < 3; kind++) act_late[kind] <= late_slots(act_spacing(timing, kind));
    end
  end

  logic [NumBanks-1:0] busy_banks;
  logic ref_busy;
  logic any_busy;
  logic group_long;
  eph_col_pick_t wq_col_next;
  eph_col_pick_t rq_col_next;
  eph_row_pick_t wq_row_next;
  eph_row_pick_t rq_row_next;
  logic [WqDepth-1:0] wq_owner;
  logic [RqDepth-1:0] rq_owner;
  logic wq_row_owner;
  logic rq_row_owner;
  eph_col_pick_t col_choice;
  eph_row_pick_t row_choice;
  logic owner_row;

  // the urgent owner's entry, one-hot per queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_owner <= '0;
      rq_owner <= '0;
    end else begin
      wq_owner <= '0;
      rq_owner <= '0;
      if (owner_valid && !owner_read) wq_owner[owner_entry[$clog2(WqDepth)-1:0]] <= 1'b1;
      if (owner_valid && owner_read) rq_owner[owner_entry[$clog2(RqDepth)-1:0]] <= 1'b1;
    end
  end

  // select 1 and the fields of select 2, one per queue
  eph_sched_queue_pick #(
      .Depth(WqDepth),
      .Write(1'b1)
  ) u_write_pick (
      .clk(clk),
      .rst_n(rst_n),
      .col(wq_col),
      .col_class(wq_col_class),
      .row(wq_row),
      .row_class(wq_row_class),
      .addr(wq_addr),
      .older(wq_older),
      .bank_open(bank_open),
      .col_choice(col_choice),
      .row_choice(row_choice),
      .s3_col(s3_col),
      .s3_row(s3_row),
      .dfi_col(dfi_col),
      .dfi_row(dfi_row),
      .group_long(group_long),
      .col_next(wq_col_next),
      .owner(wq_owner),
      .row_next(wq_row_next),
      .row_owner(wq_row_owner)
  );

  eph_sched_queue_pick #(
      .Depth(RqDepth),
      .Write(1'b0)
  ) u_read_pick (
      .clk(clk),
      .rst_n(rst_n),
      .col(rq_col),
      .col_class(rq_col_class),
      .row(rq_row),
      .row_class(rq_row_class),
      .addr(rq_addr),
      .older(rq_older),
      .bank_open(bank_open),
      .col_choice(col_choice),
      .row_choice(row_choice),
      .s3_col(s3_col),
      .s3_row(s3_row),
      .dfi_col(dfi_col),
      .dfi_row(dfi_row),
      .group_long(group_long),
      .col_next(rq_col_next),
      .owner(rq_owner),
      .row_next(rq_row_next),
      .row_owner(rq_row_owner)
  );

  // the refresh candidate shows a REFsb from the cycle after its index closes until it is placed
  logic refsb_wait;
  logic refsb_urgent;

  assign refsb_wait = ref_pick.cmd == CmdRefsb;
  assign refsb_urgent = ref_pick.cls == ClassUrgent;

  // the refresh and power candidates wait while a command to one of their banks, another
  // refresh or, for power, any command is in flight
  eph_row_pick_t s2_ref;
  eph_row_pick_t s2_pwr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_ref <= '0;
      s2_pwr <= '0;
    end else begin
      s2_ref <= ref_pick;
      if (ref_busy || (eph_cmd_banks(1'b1, ref_pick.cmd, ref_pick.bank) & busy_banks) != '0) begin
        s2_ref.valid <= 1'b0;
      end
      s2_pwr <= pwr_pick;
      if (any_busy) s2_pwr.valid <= 1'b0;
    end
  end

  // only the command and bank of a pick decide whether it meets another
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic act_like(input eph_row_pick_t pick);
    return pick.valid && pick.cmd inside {CmdAct, CmdRefsb};
  endfunction

  // a row command that meets select 3's commands in one of its banks
  function automatic logic row_drop(input eph_row_pick_t pick, input eph_col_pick_t col3,
                                    input eph_row_pick_t row3);
    logic [NumBanks-1:0] banks;
    banks = eph_cmd_banks(1'b1, pick.cmd, pick.bank);
    return (banks & (eph_cmd_banks(row3.valid, row3.cmd, row3.bank) |
                     eph_cmd_banks(col3.valid, CmdRd, col3.bank))) != '0;
  endfunction

  // the ACT spacing from an in-flight ACT or REFsb to one of group `group` (a REFsb counts as
  // every group)
  function automatic int act_kind(input eph_row_pick_t earlier_act, input logic refsb,
                                  input logic [BankGroupBits-1:0] group);
    if (earlier_act.cmd == CmdRefsb) return ActAfterRefsb;
    if (refsb || earlier_act.bank[BankGroupBits-1:0] == group) return ActSameGroup;
    return ActOtherGroup;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slots of the commands on the DFI outputs
  logic [DfiPhases-1:0] dfi_col_slot;
  logic [DfiPhases-1:0] dfi_act_slot;

  always_comb begin
    for (int slot = 0; slot < DfiPhases; slot++) begin
      dfi_col_slot[slot] = dfi_cmd[slot].cmd inside {CmdRd, CmdWr};
      dfi_act_slot[slot] = dfi_cmd[slot].cmd inside {CmdAct, CmdRefsb};
    end
  end

  // Choices that an in-flight command keeps out of their placement cycle, by rank and, for an
  // ACT, bank group. The terms of the command that was on the DFI outputs a cycle earlier are
  // registered for both directions of the column command.
  logic [MaxRanks-1:0] col_late_rank;
  logic [MaxRanks-1:0][BankGroups-1:0] act_late_group;
  logic [MaxRanks-1:0] refsb_late_rank;
  logic [MaxRanks-1:0][1:0] col_late_earlier;
  logic [MaxRanks-1:0][BankGroups-1:0] act_late_earlier;
  logic [MaxRanks-1:0] refsb_late_earlier;

  always_comb begin
    for (int rank = 0; rank < MaxRanks; rank++) begin
      logic s3_act;
      logic dfi_act;
      s3_act = act_like(s3_row) && eph_rank_of(s3_row.bank) == rank;
      dfi_act = act_like(dfi_row) && eph_rank_of(dfi_row.bank) == rank;

      col_late_rank[rank] = col_late_earlier[rank][mode_write] ||
          (s3_col.valid && col_late[{eph_rank_of(s3_col.bank) != rank,
                                          s3_col.write, mode_write}].select3) ||
          (dfi_col.valid && (col_late[{eph_rank_of(dfi_col.bank) != rank, dfi_col.write,
                                       mode_write}].outputs & dfi_col_slot) != '0);

      for (int group = 0; group < BankGroups; group++) begin
        act_late_group[rank][group] = act_late_earlier[rank][group] ||
            (s3_act && act_late[act_kind(s3_row, 1'b0, BankGroupBits'(group))].select3) ||
            (dfi_act && (act_late[act_kind(dfi_row, 1'b0, BankGroupBits'(group))].outputs &
                         dfi_act_slot) != '0);
      end
      refsb_late_rank[rank] = refsb_late_earlier[rank] ||
          (s3_act && act_late[act_kind(s3_row, 1'b1, '0)].select3) ||
          (dfi_act && (act_late[act_kind(dfi_row, 1'b1, '0)].outputs & dfi_act_slot) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_late_earlier <= '0;
      act_late_earlier <= '0;
      refsb_late_earlier <= '0;
    end else begin
      for (int rank = 0; rank < MaxRanks; rank++) begin
        logic dfi_act;
        dfi_act = act_like(dfi_row) && eph_rank_of(dfi_row.bank) == rank;
        for (int write = 0; write < 2; write++) begin
          col_late_earlier[rank][write] <= dfi_col.valid &&
              (col_late[{eph_rank_of(dfi_col.bank) != rank, dfi_col.write, write == 1}].earlier &
               dfi_col_slot) != '0;
        end
        for (int group = 0; group < BankGroups; group++) begin
          act_late_earlier[rank][group] <= dfi_act &&
              (act_late[act_kind(dfi_row, 1'b0, BankGroupBits'(group))].earlier &
               dfi_act_slot) != '0;
        end
        refsb_late_earlier[rank] <= dfi_act &&
            (act_late[act_kind(dfi_row, 1'b1, '0)].earlier & dfi_act_slot) != '0;
      end
    end
  end

  // a row choice that an in-flight ACT or REFsb keeps out of its placement cycle
  function automatic logic act_late_pick(input eph_row_pick_t pick);
    if (!act_like(pick)) return 1'b0;
    if (pick.cmd == CmdRefsb) return refsb_late_rank[eph_rank_of(pick.bank)];
    return act_late_group[eph_rank_of(pick.bank)][pick.bank[BankGroupBits-1:0]];
  endfunction

  always_comb begin
    eph_col_pick_t col;
    eph_row_pick_t wq_row_ok;
    eph_row_pick_t rq_row_ok;
    eph_row_pick_t ref_ok;
    eph_row_pick_t pwr_ok;
    eph_row_pick_t request;
    logic take_write;

    // the column command of the current mode, unless it meets select 3's commands or has no
    // legal slot in its placement cycle
    col = mode_write ? wq_col_next : rq_col_next;
    if (col_late_rank[eph_rank_of(col.bank)] || (s3_col.valid &&
        col.bank[BankGroupBits-1:0] == s3_col.bank[BankGroupBits-1:0])) begin
      col.valid = 1'b0;
    end
    if (eph_cmd_meets(col.bank, s3_row.valid, s3_row.cmd, s3_row.bank)) begin
      col.valid = 1'b0;
    end

    wq_row_ok = wq_row_next;
    rq_row_ok = rq_row_next;

    // Once a REFsb's banks are closed no ACT goes until it is placed, because an ACT picked while
    // the REFsb waits for tRP can push it back by tRRD_L again and again. The urgent owner's ACT
    // still goes ahead of a REFsb that is not urgent, as it does among row commands.
    if (refsb_wait && wq_row_next.cmd == CmdAct &&
        eph_refresh_first(refsb_urgent, 1'b1, wq_row_next.cls == ClassUrgent))
      wq_row_ok.valid = 1'b0;
    if (refsb_wait && rq_row_next.cmd == CmdAct &&
        eph_refresh_first(refsb_urgent, 1'b1, rq_row_next.cls == ClassUrgent))
      rq_row_ok.valid = 1'b0;

    ref_ok = s2_ref;
    pwr_ok = s2_pwr;
    if (row_drop(wq_row_next, s3_col, s3_row) || act_late_pick(wq_row_next)) begin
      wq_row_ok.valid = 1'b0;
    end
    if (row_drop(rq_row_next, s3_col, s3_row) || act_late_pick(rq_row_next)) begin
      rq_row_ok.valid = 1'b0;
    end
    if (row_drop(s2_ref, s3_col, s3_row) || act_late_pick(s2_ref) ||
        eph_is_refresh(s3_row.valid, s3_row.cmd)) begin
      ref_ok.valid = 1'b0;
    end
    if (s3_col.valid || s3_row.valid) pwr_ok.valid = 1'b0;

    // Urgent first, then owned, current and other. Two urgent requests go the urgent owner's
    // way, since each queue's oldest urgent request is the owner whenever its command is ready,
    // and any other tie goes to the current mode. An old capture write goes first among writes
    // only, so in Read it ranks as other.
    if (!mode_write && wq_row_ok.cls == ClassReserved) wq_row_ok.cls = ClassOther;
    if (wq_row_ok.valid && rq_row_ok.valid) begin
      if (wq_row_ok.cls == ClassUrgent && rq_row_ok.cls == ClassUrgent && owner_valid) begin
        take_write = !owner_read;
      end else begin
        take_write = (wq_row_ok.cls > rq_row_ok.cls) ||
            (wq_row_ok.cls == rq_row_ok.cls && mode_write);
      end
    end else begin
      take_write = wq_row_ok.valid;
    end
    request = take_write ? wq_row_ok : rq_row_ok;

    // power first, then refresh unless only the request is urgent
    if (pwr_ok.valid) begin
      row_choice = pwr_ok;
    end else if (ref_ok.valid && eph_refresh_first(
            ref_ok.cls == ClassUrgent, request.valid, request.cls == ClassUrgent
        )) begin
      row_choice = ref_ok;
    end else begin
      row_choice = request;
    end

    // A power command goes alone. No column command goes beside the urgent owner's PRE or ACT,
    // because a column command placed first could take the row command's only legal slots, and
    // a dropped column pick is picked again unmasked.
    owner_row = (wq_row_ok.valid && wq_row_owner) || (rq_row_ok.valid && rq_row_owner);
    col_choice = col;
    if (owner_row || (row_choice.valid && row_choice.src == SrcPower)) col_choice.valid = 1'b0;

    // A hold or a changed set stops the pipeline here, and select 3 places what it already
    // holds. The in-flight masks see the stop, so select 1 picks the same requests again.
    if (hold || retiming) begin
      col_choice.valid = 1'b0;
      row_choice.valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_col <= '0;
      s3_row <= '0;
    end else begin
      s3_col <= col_choice;
      s3_row <= row_choice;
    end
  end

  // A PRE or ACT that passed select 2 before its request became the urgent owner, or that another
  // request of the owner's queue makes in the owner's bank, had a column command passed beside it.
  // Select 3 places a row command of the owner's queue in the owner's bank first, matched against
  // the owner of its own cycle.
  assign s3_row_first = s3_row.src == SrcQueue && owner_valid && s3_row.write == !owner_read &&
      s3_row.bank == owner_bank;

  // in-flight masks for the next select 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_banks <= '0;
      ref_busy <= 1'b0;
      any_busy <= 1'b0;
    end else begin
      busy_banks <= eph_cmd_banks(row_choice.valid, row_choice.cmd, row_choice.bank) |
          eph_cmd_banks(s3_row.valid, s3_row.cmd, s3_row.bank) |
          eph_cmd_banks(dfi_row.valid, dfi_row.cmd, dfi_row.bank) |
          eph_cmd_banks(col_choice.valid, CmdRd, col_choice.bank) |
          eph_cmd_banks(s3_col.valid, CmdRd, s3_col.bank) |
          eph_cmd_banks(dfi_col.valid, CmdRd, dfi_col.bank);
      ref_busy <= eph_is_refresh(row_choice.valid, row_choice.cmd) ||
          eph_is_refresh(s3_row.valid, s3_row.cmd) ||
          eph_is_refresh(dfi_row.valid, dfi_row.cmd);
      any_busy <= row_choice.valid || s3_row.valid || dfi_row.valid || col_choice.valid ||
          s3_col.valid || dfi_col.valid;
    end
  end

  assign group_long = s3_col.write ? wr_group_long : rd_group_long;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // no ACT is chosen while a REFsb waits, but the urgent owner's ahead of a REFsb that is not urgent
  eph_sched_refsb_act_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      refsb_wait && eph_refresh_first(refsb_urgent, 1'b1, row_choice.cls == ClassUrgent) |->
      !(row_choice.valid && row_choice.cmd == CmdAct));

  // no column command passes beside the urgent owner's row command
  eph_sched_owner_row_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      row_choice.valid && row_choice.src == SrcQueue && owner_row |-> !col_choice.valid);

  // nothing passes select 2 under a hold or while the engine takes in a changed set
  eph_sched_stop_at_select2 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold || retiming |-> !col_choice.valid && !row_choice.valid);

  // a refresh PRE is not picked again while it is on its way to the DFI
  eph_sched_ref_pre_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s2_ref.valid && s2_ref.cmd == CmdPre |->
      !(s3_row.valid && s3_row.src == SrcRefresh && s3_row.cmd == CmdPre &&
        s3_row.bank == s2_ref.bank) &&
      !(dfi_row.valid && dfi_row.src == SrcRefresh && dfi_row.cmd == CmdPre &&
        dfi_row.bank == s2_ref.bank));
`endif

endmodule

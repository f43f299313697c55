module eph_scheduler
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqDepth = CFG.wq_depth,
    localparam int RqDepth = CFG.rq_depth,
    localparam int WqIndexWidth = $clog2(CFG.wq_depth),
    localparam int RqIndexWidth = $clog2(CFG.rq_depth)
) (
    input logic clk,
    input logic rst_n,
    input eph_timing_t timing,
    input eph_policy_t policy,
    input logic hold,
    output logic quiet,

    input logic [WqDepth-1:0] wq_pending,
    input eph_dram_addr_t [WqDepth-1:0] wq_addr,
    input logic [WqDepth-1:0] wq_row_hit,
    input logic [WqDepth-1:0][WqDepth-1:0] wq_older,
    input logic [WqDepth-1:0] wq_urgent,
    input logic [WqDepth-1:0] wq_aged,
    input logic [WqIndexWidth:0] wq_count,

    input logic [RqDepth-1:0] rq_pending,
    input logic [RqDepth-1:0] rq_blocked,
    input eph_dram_addr_t [RqDepth-1:0] rq_addr,
    input logic [RqDepth-1:0] rq_row_hit,
    input logic [RqDepth-1:0][RqDepth-1:0] rq_older,
    input logic [RqDepth-1:0] rq_urgent,
    input logic [RqDepth-1:0] rq_aged,
    input logic [RqIndexWidth:0] rq_count,

    output logic col_issue_valid,
    output eph_col_issue_t col_issue,
    output logic [NumBanks-1:0] bank_open,
    output logic [NumBanks-1:0][RowBits-1:0] bank_row,
    output logic bank_evt_valid,
    output eph_bank_evt_t bank_evt,

    input logic ref_valid,
    input eph_ref_req_t ref_req,
    output logic ref_done_valid,
    output eph_ref_req_t ref_done,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_urgent_index,
    output logic [BanksPerGroup-1:0] index_busy,
    output logic queues_empty,

    // power requests, placed like a refresh; pwr_hold leaves only them
    // not yet used: the power unit is not wired
    /* verilator lint_off UNUSEDSIGNAL */
    input logic pwr_valid,
    input eph_cmd_e pwr_cmd,
    input logic pwr_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pwr_done,

    // bank changes played from the init table, and the timer flush at its end
    /* verilator lint_off UNUSEDSIGNAL */
    input logic init_evt_valid,
    input eph_bank_evt_t init_evt,
    input logic init_flush,
    /* verilator lint_on UNUSEDSIGNAL */

    output eph_dfi_cmd_t [DfiPhases-1:0] dfi_cmd,
    output eph_sched_evt_t evt
);

  localparam int EntryWidth = $bits(col_issue.entry);
  localparam int RqCountWidth = RqIndexWidth + 1;
  localparam logic [1:0] ClassUrgent = 2'd3;

  // one placed command pair, kept for the in-flight masks
  typedef struct packed {
    logic col_valid;
    logic col_write;
    logic [EntryWidth-1:0] col_entry;
    logic [BankBits-1:0] col_bank;
    logic [RowBits-1:0] col_row;
    logic row_valid;
    eph_cmd_e row_cmd;
    logic [BankBits-1:0] row_bank;
  } placed_t;

  // column pick
  typedef struct packed {
    logic valid;
    logic write;
    logic [EntryWidth-1:0] entry;
    logic [BankBits-1:0] bank;
    logic [RowBits-1:0] row;
    logic [ColBits-1:0] col;
  } col_pick_t;

  // row pick of one queue, or of the refresh request
  typedef struct packed {
    logic valid;
    logic [1:0] cls;
    logic act;
    eph_cmd_e cmd;
    logic [BankBits-1:0] bank;
    logic [RowBits-1:0] row;
  } row_pick_t;

  logic mode_write;
  logic read_armed;
  logic read_batch;
  logic write_armed;

  // second select stage registers
  col_pick_t s2_col;
  row_pick_t s2_wq_row;
  row_pick_t s2_rq_row;
  row_pick_t s2_ref;

  // timing engine
  logic [NumBanks-1:0] act_look;
  logic [NumBanks-1:0] pre_look;
  logic [NumBanks-1:0] rd_look;
  logic [NumBanks-1:0] wr_look;
  logic [NumBanks-1:0] trcd_look;
  logic [BanksPerGroup-1:0] refsb_look;
  logic refab_look;
  logic preab_look;
  logic engine_col_valid;
  logic engine_row_valid;
  eph_cmd_e engine_row_cmd;
  logic [BankBits-1:0] engine_row_bank;
  logic col_ok;
  logic [1:0] col_slot;
  logic row_ok;
  logic [1:0] row_slot;

  // bank table
  logic [NumBanks-1:0] live_open;
  logic [NumBanks-1:0][RowBits-1:0] live_row;
  eph_sched_evt_t col_class;

  // ready stage
  logic [NumBanks-1:0] wq_hit_bank;
  logic [NumBanks-1:0] wq_used_bank;
  logic [NumBanks-1:0] wq_reserve_bank;
  logic [NumBanks-1:0] wq_reserve_hit_bank;
  logic [NumBanks-1:0] wq_senior_bank;
  logic [NumBanks-1:0] rq_hit_bank;
  logic [NumBanks-1:0] rq_used_bank;
  logic [NumBanks-1:0] rq_reserve_bank;
  logic [NumBanks-1:0] rq_reserve_hit_bank;
  logic [NumBanks-1:0] rq_senior_bank;
  logic [NumBanks-1:0] senior_reserved_bank;
  logic [NumBanks-1:0] hold_bank;
  logic [NumBanks-1:0] current_bank;
  logic [NumBanks-1:0] reserved_bank;
  logic [NumBanks-1:0] reserved_hit_bank;
  logic [NumBanks-1:0] refresh_hold_bank;
  logic [WqDepth-1:0] wq_col_cand;
  logic [WqDepth-1:0] wq_row_cand;
  logic [WqDepth-1:0][1:0] wq_row_class;
  logic [RqDepth-1:0] rq_col_cand;
  logic [RqDepth-1:0] rq_row_cand;
  logic [RqDepth-1:0][1:0] rq_row_class;
  row_pick_t ref_cand;

  assign pwr_done = 1'b0;

  // not yet used: the power commands are not built
  /* verilator lint_off UNUSEDSIGNAL */
  logic pde_look;
  logic sre_look;
  logic pdx_look;
  logic srx_look;
  /* verilator lint_on UNUSEDSIGNAL */

  eph_timing_engine #(
      .CFG(CFG)
  ) u_timing_engine (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .flush(init_flush),
      .pde_look(pde_look),
      .sre_look(sre_look),
      .pdx_look(pdx_look),
      .srx_look(srx_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .rd_look(rd_look),
      .wr_look(wr_look),
      .trcd_look(trcd_look),
      .refsb_look(refsb_look),
      .refab_look(refab_look),
      .preab_look(preab_look),
      .col_valid(engine_col_valid),
      .col_write(s2_col.write),
      .col_bank(s2_col.bank),
      .row_valid(engine_row_valid),
      .row_cmd(engine_row_cmd),
      .row_bank(engine_row_bank),
      .col_ok(col_ok),
      .col_slot(col_slot),
      .row_ok(row_ok),
      .row_slot(row_slot)
  );

  eph_sched_ready #(
      .Depth(WqDepth)
  ) u_write_ready (
      .pending(wq_pending),
      .addr(wq_addr),
      .row_hit(wq_row_hit),
      .urgent(wq_urgent),
      .aged(wq_aged),
      .current(mode_write),
      .reserve_all(1'b0),
      .reserve_aged(write_armed),
      .bank_open(bank_open),
      .col_look(wr_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .hit_bank(wq_hit_bank),
      .used_bank(wq_used_bank),
      .reserve_bank(wq_reserve_bank),
      .reserve_hit_bank(wq_reserve_hit_bank),
      .senior_bank(wq_senior_bank),
      .hold_bank(hold_bank),
      .current_bank(current_bank),
      .reserved_bank(reserved_bank),
      .reserved_hit_bank(reserved_hit_bank),
      .senior_reserved_bank(senior_reserved_bank),
      .col_cand(wq_col_cand),
      .row_cand(wq_row_cand),
      .row_class(wq_row_class)
  );

  eph_sched_ready #(
      .Depth(RqDepth)
  ) u_read_ready (
      .pending(rq_pending),
      .addr(rq_addr),
      .row_hit(rq_row_hit),
      .urgent(rq_urgent),
      .aged(rq_aged),
      .current(!mode_write),
      .reserve_all(read_armed || read_batch),
      .reserve_aged(1'b0),
      .bank_open(bank_open),
      .col_look(rd_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .hit_bank(rq_hit_bank),
      .used_bank(rq_used_bank),
      .reserve_bank(rq_reserve_bank),
      .reserve_hit_bank(rq_reserve_hit_bank),
      .senior_bank(rq_senior_bank),
      .hold_bank(hold_bank),
      .current_bank(current_bank),
      .reserved_bank(reserved_bank),
      .reserved_hit_bank(reserved_hit_bank),
      .senior_reserved_bank(senior_reserved_bank),
      .col_cand(rq_col_cand),
      .row_cand(rq_row_cand),
      .row_class(rq_row_class)
  );

  // only the current mode's hits hold a row open
  assign hold_bank = mode_write ? wq_hit_bank : rq_hit_bank;
  assign current_bank = mode_write ? wq_used_bank : rq_used_bank;
  assign reserved_bank = wq_reserve_bank | rq_reserve_bank;
  assign reserved_hit_bank = wq_reserve_hit_bank | rq_reserve_hit_bank;
  assign refresh_hold_bank = hold_bank | reserved_hit_bank;
  assign senior_reserved_bank = wq_senior_bank | rq_senior_bank;

  // A REFsb waits only for the current mode's hits and reserved hits, because other-mode hits
  // would hold it, and every ACT to its index, until the next mode switch. A REFab stalls the
  // whole bus, so it waits until no hit of either mode is left.
  always_comb begin
    logic [BankGroups-1:0] index_open;
    logic [BankIndexBits-1:0] index;
    logic [BankBits-1:0] bank;
    bank = '0;
    ref_cand = '0;
    ref_cand.cls = ref_req.urgent ? ClassUrgent : 2'd0;
    index = ref_req.index;
    index_open = bank_open[index*BankGroups+:BankGroups];
    if (ref_valid && ref_req.all) begin
      if (bank_open != '0) begin
        ref_cand.cmd   = CmdPreab;
        ref_cand.valid = preab_look && (ref_req.urgent || (wq_hit_bank | rq_hit_bank) == '0);
      end else begin
        ref_cand.cmd   = CmdRefab;
        ref_cand.valid = refab_look;
      end
    end else if (ref_valid) begin
      if (index_open != '0) begin
        ref_cand.cmd = CmdPre;
        for (int group = BankGroups - 1; group >= 0; group--) begin
          bank = {index, BankGroupBits'(group)};
          if (index_open[group] && pre_look[bank] && (ref_req.urgent || !refresh_hold_bank[bank])) begin
            ref_cand.valid = 1'b1;
            ref_cand.bank  = bank;
          end
        end
      end else begin
        ref_cand.cmd   = CmdRefsb;
        ref_cand.bank  = {index, BankGroupBits'(0)};
        ref_cand.valid = refsb_look[index];
      end
    end
  end

  // summaries for the mode decision
  logic write_any;
  logic write_aged_any;
  logic write_aged_miss;
  logic write_aged_hit;
  logic write_urgent_hit;
  logic write_urgent_ready;
  logic read_wait_any;
  logic [RqCountWidth-1:0] read_wait_count;
  logic [RqCountWidth-1:0] read_hit_count;
  logic read_miss_any;
  logic read_aged_any;
  logic read_urgent_hit;
  logic read_urgent_ready;

  always_comb begin
    write_any = |wq_pending;
    write_aged_any = 1'b0;
    write_aged_miss = 1'b0;
    write_aged_hit = 1'b0;
    write_urgent_hit = 1'b0;
    write_urgent_ready = 1'b0;
    for (int entry = 0; entry < WqDepth; entry++) begin
      logic [BankBits-1:0] bank;
      bank = eph_bank_id(wq_addr[entry].bg, wq_addr[entry].bank);
      if (wq_pending[entry] && wq_aged[entry]) begin
        write_aged_any = 1'b1;
        if (wq_row_hit[entry]) write_aged_hit = 1'b1;
        else write_aged_miss = 1'b1;
      end
      if (wq_pending[entry] && wq_urgent[entry] && wq_row_hit[entry]) begin
        write_urgent_hit = 1'b1;
        if (trcd_look[bank]) write_urgent_ready = 1'b1;
      end
    end
  end

  always_comb begin
    read_wait_any = 1'b0;
    read_wait_count = '0;
    read_hit_count = '0;
    read_miss_any = 1'b0;
    read_aged_any = 1'b0;
    read_urgent_hit = 1'b0;
    read_urgent_ready = 1'b0;
    for (int entry = 0; entry < RqDepth; entry++) begin
      logic [BankBits-1:0] bank;
      logic waiting;
      bank = eph_bank_id(rq_addr[entry].bg, rq_addr[entry].bank);
      waiting = rq_pending[entry] && !ref_pending_index[rq_addr[entry].bank];
      read_wait_any |= waiting;
      read_wait_count += RqCountWidth'(waiting);
      read_hit_count += RqCountWidth'(rq_pending[entry] && rq_row_hit[entry]);
      read_miss_any |= waiting && !rq_row_hit[entry];
      read_aged_any |= waiting && rq_aged[entry];
      if (rq_pending[entry] && rq_urgent[entry] && rq_row_hit[entry]) begin
        read_urgent_hit = 1'b1;
        if (trcd_look[bank]) read_urgent_ready = 1'b1;
      end
    end
  end

  // ready stage registers
  logic [WqDepth-1:0] s1_wq_col;
  logic [WqDepth-1:0] s1_wq_row;
  logic [WqDepth-1:0][1:0] s1_wq_class;
  logic [RqDepth-1:0] s1_rq_col;
  logic [RqDepth-1:0] s1_rq_row;
  logic [RqDepth-1:0][1:0] s1_rq_class;
  row_pick_t s1_ref;
  logic [WqIndexWidth:0] mode_wq_count;
  logic mode_write_any;
  logic mode_write_aged_any;
  logic mode_write_aged_miss;
  logic mode_write_aged_hit;
  logic mode_write_urgent_hit;
  logic mode_write_urgent_ready;
  logic mode_read_wait_any;
  logic [RqCountWidth-1:0] mode_read_wait_count;
  logic [RqCountWidth-1:0] mode_read_hit_count;
  logic mode_read_miss_any;
  logic mode_read_aged_any;
  logic mode_read_urgent_hit;
  logic mode_read_urgent_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_wq_col <= '0;
      s1_wq_row <= '0;
      s1_wq_class <= '0;
      s1_rq_col <= '0;
      s1_rq_row <= '0;
      s1_rq_class <= '0;
      s1_ref <= '0;
      mode_wq_count <= '0;
      mode_write_any <= 1'b0;
      mode_write_aged_any <= 1'b0;
      mode_write_aged_miss <= 1'b0;
      mode_write_aged_hit <= 1'b0;
      mode_write_urgent_hit <= 1'b0;
      mode_write_urgent_ready <= 1'b0;
      mode_read_wait_any <= 1'b0;
      mode_read_wait_count <= '0;
      mode_read_hit_count <= '0;
      mode_read_miss_any <= 1'b0;
      mode_read_aged_any <= 1'b0;
      mode_read_urgent_hit <= 1'b0;
      mode_read_urgent_ready <= 1'b0;
      index_busy <= '0;
      queues_empty <= 1'b1;
    end else begin
      s1_wq_col <= wq_col_cand;
      s1_wq_row <= wq_row_cand;
      s1_wq_class <= wq_row_class;
      s1_rq_col <= rq_col_cand;
      s1_rq_row <= rq_row_cand;
      s1_rq_class <= rq_row_class;
      s1_ref <= ref_cand;
      mode_wq_count <= wq_count;
      mode_write_any <= write_any;
      mode_write_aged_any <= write_aged_any;
      mode_write_aged_miss <= write_aged_miss;
      mode_write_aged_hit <= write_aged_hit;
      mode_write_urgent_hit <= write_urgent_hit;
      mode_write_urgent_ready <= write_urgent_ready;
      mode_read_wait_any <= read_wait_any;
      mode_read_wait_count <= read_wait_count;
      mode_read_hit_count <= read_hit_count;
      mode_read_miss_any <= read_miss_any;
      mode_read_aged_any <= read_aged_any;
      mode_read_urgent_hit <= read_urgent_hit;
      mode_read_urgent_ready <= read_urgent_ready;
      for (int index = 0; index < BanksPerGroup; index++) begin
        logic busy;
        busy = 1'b0;
        for (int entry = 0; entry < WqDepth; entry++) begin
          busy |= wq_pending[entry] && wq_addr[entry].bank == BankIndexBits'(index);
        end
        for (int entry = 0; entry < RqDepth; entry++) begin
          busy |= (rq_pending[entry] || rq_blocked[entry]) &&
              rq_addr[entry].bank == BankIndexBits'(index);
        end
        index_busy[index] <= busy;
      end
      queues_empty <= (wq_count == '0) && (rq_count == '0);
    end
  end

  eph_sched_mode #(
      .CFG(CFG)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .wq_count(mode_wq_count),
      .write_any(mode_write_any),
      .write_aged_any(mode_write_aged_any),
      .write_aged_miss(mode_write_aged_miss),
      .write_aged_hit(mode_write_aged_hit),
      .write_urgent_hit(mode_write_urgent_hit),
      .write_urgent_ready(mode_write_urgent_ready),
      .read_wait_any(mode_read_wait_any),
      .read_wait_count(mode_read_wait_count),
      .read_hit_count(mode_read_hit_count),
      .read_miss_any(mode_read_miss_any),
      .read_aged_any(mode_read_aged_any),
      .read_urgent_hit(mode_read_urgent_hit),
      .read_urgent_ready(mode_read_urgent_ready),
      .read_issue(col_issue_valid && !col_issue.write),
      .mode_write(mode_write),
      .read_armed(read_armed),
      .read_batch(read_batch),
      .write_armed(write_armed)
  );

  // in-flight masks for the select stages
  placed_t placed;
  // only the entry and the row command of the previous cycle are needed
  /* verilator lint_off UNUSEDSIGNAL */
  placed_t placed_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumBanks-1:0] bank_busy;
  logic [BankGroups-1:0] group_busy;
  logic [WqDepth-1:0] wq_entry_busy;
  logic [RqDepth-1:0] rq_entry_busy;
  logic ref_busy;
  logic col_spacing_long;
  logic act_spacing_long;
  logic col_busy;
  logic act_busy;

  function automatic logic [NumBanks-1:0] row_banks(input logic valid, input eph_cmd_e cmd,
                                                    input logic [BankBits-1:0] bank);
    logic [NumBanks-1:0] banks;
    banks = '0;
    if (valid) begin
      unique case (cmd)
        CmdAct, CmdPre: banks[bank] = 1'b1;
        CmdRefsb: banks[bank[BankBits-1:BankGroupBits]*BankGroups+:BankGroups] = '1;
        default: banks = '1;
      endcase
    end
    return banks;
  endfunction

  function automatic logic is_refresh(input logic valid, input eph_cmd_e cmd);
    return valid && cmd inside {CmdRefsb, CmdRefab};
  endfunction

  // While the hold is on, the second stage issues nothing, so its picks mask nothing. Masking
  // them would make every pick alternate with a bubble, and a column and a row command that
  // are both ready at release would then issue in different cycles.
  logic s2_live;
  assign s2_live = !hold;

  always_comb begin
    bank_busy = row_banks(s2_live && s2_wq_row.valid, s2_wq_row.cmd, s2_wq_row.bank) |
        row_banks(s2_live && s2_rq_row.valid, s2_rq_row.cmd, s2_rq_row.bank) |
        row_banks(s2_live && s2_ref.valid, s2_ref.cmd, s2_ref.bank) |
        row_banks(placed.row_valid, placed.row_cmd, placed.row_bank) |
        row_banks(placed_last.row_valid, placed_last.row_cmd, placed_last.row_bank);
    group_busy = '0;
    if (s2_live && s2_col.valid) begin
      bank_busy[s2_col.bank] = 1'b1;
      group_busy[s2_col.bank[BankGroupBits-1:0]] = 1'b1;
    end
    if (placed.col_valid) begin
      bank_busy[placed.col_bank] = 1'b1;
      group_busy[placed.col_bank[BankGroupBits-1:0]] = 1'b1;
    end
    wq_entry_busy = '0;
    rq_entry_busy = '0;
    if (placed_last.col_valid && placed_last.col_write) begin
      wq_entry_busy[placed_last.col_entry[WqIndexWidth-1:0]] = 1'b1;
    end
    if (placed_last.col_valid && !placed_last.col_write) begin
      rq_entry_busy[placed_last.col_entry[RqIndexWidth-1:0]] = 1'b1;
    end
    // with tCCD_S or tRRD_S over one cycle, a command after the one in the second stage can
    // never issue in the next cycle, and picking it would bubble the oldest candidate every time
    col_busy = s2_live && s2_col.valid && col_spacing_long;
    act_busy = s2_live && act_spacing_long && ((s2_wq_row.valid && s2_wq_row.act) ||
                                               (s2_rq_row.valid && s2_rq_row.act) ||
                                               (s2_ref.valid && s2_ref.cmd == CmdRefsb));
    ref_busy = is_refresh(s2_live && s2_ref.valid, s2_ref.cmd) || is_refresh(
        placed.row_valid, placed.row_cmd) || is_refresh(placed_last.row_valid, placed_last.row_cmd);
  end

  // first select stage: age-matrix picks
  logic wq_col_valid;
  logic [WqDepth-1:0] wq_col_pick;
  logic rq_col_valid;
  logic [RqDepth-1:0] rq_col_pick;
  // column candidates carry no class
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] wq_col_class;
  logic [1:0] rq_col_class;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wq_row_valid;
  logic [WqDepth-1:0] wq_row_pick;
  logic [1:0] wq_row_pick_class;
  logic rq_row_valid;
  logic [RqDepth-1:0] rq_row_pick;
  logic [1:0] rq_row_pick_class;

  eph_sched_select #(
      .Depth(WqDepth),
      .UseGroupMask(1'b1)
  ) u_write_col_select (
      .cand(s1_wq_col),
      .cand_class('0),
      .older(wq_older),
      .addr(wq_addr),
      .entry_busy(wq_entry_busy),
      .bank_busy(bank_busy),
      .group_busy(group_busy),
      .bank_open(bank_open),
      .all_busy(col_busy),
      .act_busy(1'b0),
      .pick_valid(wq_col_valid),
      .pick(wq_col_pick),
      .pick_class(wq_col_class)
  );

  eph_sched_select #(
      .Depth(RqDepth),
      .UseGroupMask(1'b1)
  ) u_read_col_select (
      .cand(s1_rq_col),
      .cand_class('0),
      .older(rq_older),
      .addr(rq_addr),
      .entry_busy(rq_entry_busy),
      .bank_busy(bank_busy),
      .group_busy(group_busy),
      .bank_open(bank_open),
      .all_busy(col_busy),
      .act_busy(1'b0),
      .pick_valid(rq_col_valid),
      .pick(rq_col_pick),
      .pick_class(rq_col_class)
  );

  eph_sched_select #(
      .Depth(WqDepth),
      .UseGroupMask(1'b0)
  ) u_write_row_select (
      .cand(s1_wq_row),
      .cand_class(s1_wq_class),
      .older(wq_older),
      .addr(wq_addr),
      .entry_busy(wq_entry_busy),
      .bank_busy(bank_busy),
      .group_busy(group_busy),
      .bank_open(bank_open),
      .all_busy(1'b0),
      .act_busy(act_busy),
      .pick_valid(wq_row_valid),
      .pick(wq_row_pick),
      .pick_class(wq_row_pick_class)
  );

  eph_sched_select #(
      .Depth(RqDepth),
      .UseGroupMask(1'b0)
  ) u_read_row_select (
      .cand(s1_rq_row),
      .cand_class(s1_rq_class),
      .older(rq_older),
      .addr(rq_addr),
      .entry_busy(rq_entry_busy),
      .bank_busy(bank_busy),
      .group_busy(group_busy),
      .bank_open(bank_open),
      .all_busy(1'b0),
      .act_busy(act_busy),
      .pick_valid(rq_row_valid),
      .pick(rq_row_pick),
      .pick_class(rq_row_pick_class)
  );

  // one-hot field muxes
  col_pick_t col_next;
  row_pick_t wq_row_next;
  row_pick_t rq_row_next;
  row_pick_t ref_next;

  always_comb begin
    eph_dram_addr_t wq_col_addr;
    eph_dram_addr_t rq_col_addr;
    eph_dram_addr_t wq_row_addr;
    eph_dram_addr_t rq_row_addr;
    logic [EntryWidth-1:0] wq_col_entry;
    logic [EntryWidth-1:0] rq_col_entry;
    wq_col_addr  = '0;
    rq_col_addr  = '0;
    wq_row_addr  = '0;
    rq_row_addr  = '0;
    wq_col_entry = '0;
    rq_col_entry = '0;
    for (int entry = 0; entry < WqDepth; entry++) begin
      if (wq_col_pick[entry]) begin
        wq_col_addr |= wq_addr[entry];
        wq_col_entry |= EntryWidth'(entry);
      end
      if (wq_row_pick[entry]) wq_row_addr |= wq_addr[entry];
    end
    for (int entry = 0; entry < RqDepth; entry++) begin
      if (rq_col_pick[entry]) begin
        rq_col_addr |= rq_addr[entry];
        rq_col_entry |= EntryWidth'(entry);
      end
      if (rq_row_pick[entry]) rq_row_addr |= rq_addr[entry];
    end

    col_next = '0;
    if (mode_write) begin
      col_next.valid = wq_col_valid;
      col_next.write = 1'b1;
      col_next.entry = wq_col_entry;
      col_next.bank  = eph_bank_id(wq_col_addr.bg, wq_col_addr.bank);
      col_next.row   = wq_col_addr.row;
      col_next.col   = wq_col_addr.col;
    end else begin
      col_next.valid = rq_col_valid;
      col_next.entry = rq_col_entry;
      col_next.bank  = eph_bank_id(rq_col_addr.bg, rq_col_addr.bank);
      col_next.row   = rq_col_addr.row;
      col_next.col   = rq_col_addr.col;
    end

    wq_row_next = '0;
    wq_row_next.valid = wq_row_valid;
    wq_row_next.cls = wq_row_pick_class;
    wq_row_next.bank = eph_bank_id(wq_row_addr.bg, wq_row_addr.bank);
    wq_row_next.row = wq_row_addr.row;
    wq_row_next.act = !bank_open[wq_row_next.bank];
    wq_row_next.cmd = wq_row_next.act ? CmdAct : CmdPre;

    rq_row_next = '0;
    rq_row_next.valid = rq_row_valid;
    rq_row_next.cls = rq_row_pick_class;
    rq_row_next.bank = eph_bank_id(rq_row_addr.bg, rq_row_addr.bank);
    rq_row_next.row = rq_row_addr.row;
    rq_row_next.act = !bank_open[rq_row_next.bank];
    rq_row_next.cmd = rq_row_next.act ? CmdAct : CmdPre;

    ref_next = s1_ref;
    if (ref_busy || (s1_ref.cmd == CmdPre && bank_busy[s1_ref.bank]) ||
        (s1_ref.cmd == CmdRefsb && (act_busy ||
        (row_banks(
            1'b1, CmdRefsb, s1_ref.bank
        ) & bank_busy) != '0))) begin
      ref_next.valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_spacing_long <= 1'b1;
      act_spacing_long <= 1'b1;
    end else begin
      col_spacing_long <= timing.tccd_s > 8'(DfiPhases);
      act_spacing_long <= timing.trrd_s > 8'(DfiPhases);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_col <= '0;
      s2_wq_row <= '0;
      s2_rq_row <= '0;
      s2_ref <= '0;
    end else begin
      s2_col <= col_next;
      s2_wq_row <= wq_row_next;
      s2_rq_row <= rq_row_next;
      s2_ref <= ref_next;
    end
  end

  // second select stage: row command choice
  row_pick_t request_row;
  // class and type are spent once the row command is chosen
  /* verilator lint_off UNUSEDSIGNAL */
  row_pick_t chosen_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_for_request;
  logic row_state_ok;
  logic col_state_ok;

  always_comb begin
    logic take_write;
    if (s2_wq_row.valid && s2_rq_row.valid) begin
      take_write = (s2_wq_row.cls > s2_rq_row.cls) || (s2_wq_row.cls == s2_rq_row.cls && mode_write);
    end else begin
      take_write = s2_wq_row.valid;
    end
    request_row = take_write ? s2_wq_row : s2_rq_row;

    row_for_request = !(s2_ref.valid && (s2_ref.cls == ClassUrgent || !request_row.valid ||
                                         request_row.cls != ClassUrgent));
    chosen_row = row_for_request ? request_row : s2_ref;
  end

  // issue checks against the live bank state and refresh flags
  always_comb begin
    logic [BankIndexBits-1:0] row_index;
    row_index = chosen_row.bank[BankBits-1:BankGroupBits];
    unique case (chosen_row.cmd)
      CmdAct: begin
        row_state_ok = !live_open[chosen_row.bank] && !ref_pending_index[row_index];
      end
      CmdPre: begin
        row_state_ok = live_open[chosen_row.bank] &&
            (!row_for_request || live_row[chosen_row.bank] != chosen_row.row);
      end
      CmdPreab: row_state_ok = live_open != '0;
      CmdRefab: row_state_ok = live_open == '0 && ref_valid && ref_req.all;
      CmdRefsb: begin
        row_state_ok = live_open[row_index*BankGroups+:BankGroups] == '0 && ref_valid &&
            !ref_req.all && ref_req.index == row_index;
      end
      default:  row_state_ok = 1'b0;
    endcase
    col_state_ok = live_open[s2_col.bank] && live_row[s2_col.bank] == s2_col.row &&
        !ref_urgent_index[s2_col.bank[BankBits-1:BankGroupBits]];
  end

  assign engine_col_valid = s2_col.valid && col_state_ok && !hold;
  assign engine_row_valid = chosen_row.valid && row_state_ok && !hold;
  assign engine_row_cmd   = chosen_row.cmd;
  assign engine_row_bank  = chosen_row.bank;

  eph_bank_table u_bank_table (
      .clk(clk),
      .rst_n(rst_n),
      .evt_valid(bank_evt_valid),
      .evt(bank_evt),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .live_open(live_open),
      .live_row(live_row),
      .act_place(row_ok && engine_row_cmd == CmdAct),
      .pre_place(row_ok && engine_row_cmd == CmdPre),
      .pre_for_request(row_for_request),
      .all_place(row_ok && engine_row_cmd == CmdPreab),
      .row_bank(engine_row_bank),
      .col_place(col_ok),
      .col_bank(s2_col.bank),
      .col_class(col_class)
  );

  // The refresh unit may raise the urgent bit on the edge that places the refresh, so the echo
  // takes that bit from the request it answers instead of from a flop.
  logic ref_done_all;
  logic [BankIndexBits-1:0] ref_done_index;

  assign ref_done = '{all: ref_done_all, index: ref_done_index, urgent: ref_req.urgent};

  // issue registers; the DFI command comes straight from these flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_cmd <= '0;
      col_issue_valid <= 1'b0;
      col_issue <= '0;
      bank_evt_valid <= 1'b0;
      bank_evt <= '0;
      ref_done_valid <= 1'b0;
      ref_done_all <= 1'b0;
      ref_done_index <= '0;
      evt <= '0;
      placed <= '0;
      placed_last <= '0;
    end else begin
      for (int phase = 0; phase < DfiPhases; phase++) begin
        dfi_cmd[phase] <= '{cmd: CmdNop, default: '0};
      end
      if (col_ok) begin
        dfi_cmd[col_slot].cmd  <= s2_col.write ? CmdWr : CmdRd;
        dfi_cmd[col_slot].bg   <= s2_col.bank[BankGroupBits-1:0];
        dfi_cmd[col_slot].bank <= s2_col.bank[BankBits-1:BankGroupBits];
        dfi_cmd[col_slot].addr <= DfiAddrWidth'({s2_col.col, 4'b0});
      end
      if (row_ok) begin
        dfi_cmd[row_slot].cmd <= engine_row_cmd;
        unique case (engine_row_cmd)
          CmdAct: begin
            dfi_cmd[row_slot].bg   <= engine_row_bank[BankGroupBits-1:0];
            dfi_cmd[row_slot].bank <= engine_row_bank[BankBits-1:BankGroupBits];
            dfi_cmd[row_slot].addr <= DfiAddrWidth'(chosen_row.row);
          end
          CmdPre: begin
            dfi_cmd[row_slot].bg   <= engine_row_bank[BankGroupBits-1:0];
            dfi_cmd[row_slot].bank <= engine_row_bank[BankBits-1:BankGroupBits];
          end
          CmdRefsb: dfi_cmd[row_slot].bank <= engine_row_bank[BankBits-1:BankGroupBits];
          default:  ;
        endcase
      end

      col_issue_valid <= col_ok;
      col_issue.write <= s2_col.write;
      col_issue.phase <= col_slot;
      col_issue.entry <= s2_col.entry;
      evt <= col_class;

      bank_evt_valid <= row_ok && engine_row_cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefab};
      bank_evt.act <= engine_row_cmd == CmdAct;
      bank_evt.all <= engine_row_cmd inside {CmdPreab, CmdRefab};
      bank_evt.bank <= engine_row_bank;
      bank_evt.row <= chosen_row.row;

      ref_done_valid <= row_ok && engine_row_cmd inside {CmdRefsb, CmdRefab};
      if (row_ok && engine_row_cmd inside {CmdRefsb, CmdRefab}) begin
        ref_done_all   <= ref_req.all;
        ref_done_index <= ref_req.index;
      end

      placed.col_valid <= col_ok;
      placed.col_write <= s2_col.write;
      placed.col_entry <= s2_col.entry;
      placed.col_bank <= s2_col.bank;
      placed.col_row <= s2_col.row;
      placed.row_valid <= row_ok;
      placed.row_cmd <= engine_row_cmd;
      placed.row_bank <= engine_row_bank;
      placed_last <= placed;
    end
  end

  assign quiet = hold && !placed.col_valid && !placed.row_valid;

`ifndef SYNTHESIS
  // disable iff reads the reset as a plain signal, which lint takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  logic [BankIndexBits-1:0] placed_row_index;
  assign placed_row_index = placed.row_bank[BankBits-1:BankGroupBits];

  eph_sched_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wq_col_pick
  ) && $onehot0(
      rq_col_pick
  ) && $onehot0(
      wq_row_pick
  ) && $onehot0(
      rq_row_pick
  ));

  eph_sched_col_on_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed.col_valid |-> bank_open[placed.col_bank] &&
      bank_row[placed.col_bank] == placed.col_row);

  eph_sched_row_apart_from_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed.col_valid && placed.row_valid |->
      !(placed.row_cmd inside {CmdPreab, CmdRefab}) &&
      !(placed.row_cmd inside {CmdAct, CmdPre} && placed.row_bank == placed.col_bank) &&
      !(placed.row_cmd == CmdRefsb &&
        placed.row_bank[BankBits-1:BankGroupBits] == placed.col_bank[BankBits-1:BankGroupBits]));

  eph_sched_hold_stops_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |=> !placed.col_valid && !placed.row_valid);

  eph_sched_ref_done_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_done_valid |-> ref_valid && ref_done == ref_req);

  eph_sched_refresh_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed.row_valid && placed.row_cmd == CmdRefsb |->
      bank_open[placed_row_index*BankGroups+:BankGroups] == '0);

  eph_sched_events_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt.row_hit || evt.row_miss || evt.row_conflict) == col_issue_valid &&
      $onehot0(
      {evt.row_hit, evt.row_miss, evt.row_conflict}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

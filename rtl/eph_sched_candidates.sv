module eph_sched_candidates
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqDepth = CFG.wq_depth,
    localparam int RqDepth = CFG.rq_depth,
    localparam int WqIndexWidth = $clog2(CFG.wq_depth),
    localparam int RqIndexWidth = $clog2(CFG.rq_depth)
) (
    input logic clk,
    input logic rst_n,

    input logic [WqDepth-1:0] wq_pending,
    input eph_dram_addr_t [WqDepth-1:0] wq_addr,
    input logic [WqDepth-1:0] wq_row_hit,
    input logic [WqDepth-1:0] wq_urgent,
    input logic [WqDepth-1:0] wq_aged,
    input logic [WqIndexWidth:0] wq_count,

    input logic [RqDepth-1:0] rq_pending,
    input logic [RqDepth-1:0] rq_blocked,
    input eph_dram_addr_t [RqDepth-1:0] rq_addr,
    input logic [RqDepth-1:0] rq_row_hit,
    input logic [RqDepth-1:0] rq_urgent,
    input logic [RqDepth-1:0] rq_aged,
    input logic [RqIndexWidth:0] rq_count,

    input logic mode_write,
    input logic switch_ok,
    input logic read_reserve,
    input logic read_batch_armed,

    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0] act_look,
    input logic [NumBanks-1:0] pre_look,
    input logic [NumBanks-1:0] rd_look,
    input logic [NumBanks-1:0] wr_look,
    input logic [BanksPerGroup-1:0] refsb_look,
    input logic refab_look,
    input logic preab_look,
    input logic pde_look,
    input logic sre_look,
    input logic pdx_look,
    input logic srx_look,

    input logic ref_valid,
    input eph_ref_req_t ref_req,
    input logic ref_done_valid,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_urgent_index,

    input logic pwr_valid,
    input eph_cmd_e pwr_cmd,
    input logic pwr_hold,
    input logic pwr_done,

    // registered for select 1
    output logic [WqDepth-1:0] wq_col,
    output logic [WqDepth-1:0] wq_col_urgent,
    output logic [WqDepth-1:0] wq_row,
    output logic [WqDepth-1:0][1:0] wq_class,
    output logic [RqDepth-1:0] rq_col,
    output logic [RqDepth-1:0] rq_col_urgent,
    output logic [RqDepth-1:0] rq_row,
    output logic [RqDepth-1:0][1:0] rq_class,
    output eph_row_pick_t ref_pick,
    output eph_row_pick_t pwr_pick,

    // summaries of registered ready-stage bits for the mode state machine
    output logic write_hit,
    output logic write_urgent_hit,
    output logic write_any,
    output logic read_hit,
    output logic read_urgent_hit,
    output logic read_aged_hit,
    output logic read_miss,
    output logic [RqIndexWidth:0] read_hit_count,
    output logic read_any,
    output logic [RqIndexWidth:0] read_count,
    output logic [WqIndexWidth:0] write_count,

    output logic [BanksPerGroup-1:0] index_busy,
    output logic queues_empty,

    // this cycle's ready hits whose timers are met, for the assertions
    output logic [WqDepth-1:0] wq_timed_hit,
    output logic [RqDepth-1:0] rq_timed_hit
);

  logic [NumBanks-1:0] wq_used_bank;
  logic [NumBanks-1:0] wq_hit_bank;
  logic [NumBanks-1:0] wq_miss1_bank;
  logic [NumBanks-1:0] wq_miss2_bank;
  logic [NumBanks-1:0] wq_miss3_bank;
  logic [NumBanks-1:0] wq_hold3_bank;
  logic [NumBanks-1:0] wq_senior_hit_bank;
  logic [NumBanks-1:0] wq_hold1_bank;
  logic [NumBanks-1:0] wq_hold2_bank;
  logic [NumBanks-1:0] rq_used_bank;
  logic [NumBanks-1:0] rq_hit_bank;
  logic [NumBanks-1:0] rq_miss1_bank;
  logic [NumBanks-1:0] rq_miss2_bank;
  logic [NumBanks-1:0] rq_miss3_bank;
  logic [NumBanks-1:0] rq_hold3_bank;
  logic [NumBanks-1:0] rq_senior_hit_bank;
  logic [NumBanks-1:0] rq_hold1_bank;
  logic [NumBanks-1:0] rq_hold2_bank;
  logic [NumBanks-1:0] cur_used_bank;
  logic [NumBanks-1:0] cur_hit_bank;
  logic [NumBanks-1:0] all_miss1_bank;
  logic [NumBanks-1:0] all_miss2_bank;
  logic [NumBanks-1:0] all_miss3_bank;
  logic [NumBanks-1:0] all_hold3_bank;
  logic [NumBanks-1:0] all_senior_hit_bank;
  logic [NumBanks-1:0] all_hold1_bank;
  logic [NumBanks-1:0] all_hold2_bank;

  logic [WqDepth-1:0] wq_col_cand;
  logic [WqDepth-1:0] wq_row_cand;
  logic [WqDepth-1:0][1:0] wq_row_class;
  logic [WqDepth-1:0] wq_ready_hit;
  logic [RqDepth-1:0] rq_col_cand;
  logic [RqDepth-1:0] rq_row_cand;
  logic [RqDepth-1:0][1:0] rq_row_class;
  logic [RqDepth-1:0] rq_ready_hit;
  logic [WqDepth-1:0] write_hits;
  logic [RqDepth-1:0] read_hits;
  logic [RqDepth-1:0] read_waits;
  logic [RqDepth-1:0] read_aged;
  logic [NumBanks-1:0] read_urgent_bank;

  assign cur_used_bank  = mode_write ? wq_used_bank : rq_used_bank;
  assign cur_hit_bank   = mode_write ? wq_hit_bank : rq_hit_bank;
  assign all_miss1_bank = wq_miss1_bank | rq_miss1_bank;
  assign all_miss2_bank = wq_miss2_bank | rq_miss2_bank;
  assign all_miss3_bank = wq_miss3_bank | rq_miss3_bank;
  assign all_hold3_bank = wq_hold3_bank | rq_hold3_bank;
  assign all_senior_hit_bank = wq_senior_hit_bank | rq_senior_hit_bank;
  assign all_hold1_bank = wq_hold1_bank | rq_hold1_bank;
  assign all_hold2_bank = wq_hold2_bank | rq_hold2_bank;

  eph_sched_ready #(
      .Depth(WqDepth)
  ) u_write_ready (
      .pending(wq_pending),
      .addr(wq_addr),
      .row_hit(wq_row_hit),
      .urgent(wq_urgent),
      .aged(wq_aged),
      .current(mode_write),
      .switch_ok(switch_ok),
      .reserve_aged(switch_ok),
      .reserve_all(1'b0),
      .block(pwr_hold),
      .yield_bank(read_urgent_bank),
      .bank_open(bank_open),
      .col_look(wr_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .used_bank(wq_used_bank),
      .hit_bank(wq_hit_bank),
      .miss1_bank(wq_miss1_bank),
      .miss2_bank(wq_miss2_bank),
      .miss3_bank(wq_miss3_bank),
      .hold1_bank(wq_hold1_bank),
      .hold2_bank(wq_hold2_bank),
      .hold3_bank(wq_hold3_bank),
      .senior_hit_bank(wq_senior_hit_bank),
      .cur_used_bank(cur_used_bank),
      .cur_hit_bank(cur_hit_bank),
      .all_miss1_bank(all_miss1_bank),
      .all_miss2_bank(all_miss2_bank),
      .all_miss3_bank(all_miss3_bank),
      .all_hold1_bank(all_hold1_bank),
      .all_hold2_bank(all_hold2_bank),
      .all_hold3_bank(all_hold3_bank),
      .all_senior_hit_bank(all_senior_hit_bank),
      .col_cand(wq_col_cand),
      .row_cand(wq_row_cand),
      .row_class(wq_row_class),
      .ready_hit(wq_ready_hit),
      .timed_hit(wq_timed_hit)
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
      .switch_ok(switch_ok),
      .reserve_aged(read_reserve),
      .reserve_all(read_batch_armed),
      .block(pwr_hold),
      .yield_bank('0),
      .bank_open(bank_open),
      .col_look(rd_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .used_bank(rq_used_bank),
      .hit_bank(rq_hit_bank),
      .miss1_bank(rq_miss1_bank),
      .miss2_bank(rq_miss2_bank),
      .miss3_bank(rq_miss3_bank),
      .hold1_bank(rq_hold1_bank),
      .hold2_bank(rq_hold2_bank),
      .hold3_bank(rq_hold3_bank),
      .senior_hit_bank(rq_senior_hit_bank),
      .cur_used_bank(cur_used_bank),
      .cur_hit_bank(cur_hit_bank),
      .all_miss1_bank(all_miss1_bank),
      .all_miss2_bank(all_miss2_bank),
      .all_miss3_bank(all_miss3_bank),
      .all_hold1_bank(all_hold1_bank),
      .all_hold2_bank(all_hold2_bank),
      .all_hold3_bank(all_hold3_bank),
      .all_senior_hit_bank(all_senior_hit_bank),
      .col_cand(rq_col_cand),
      .row_cand(rq_row_cand),
      .row_class(rq_row_class),
      .ready_hit(rq_ready_hit),
      .timed_hit(rq_timed_hit)
  );

  // An urgent read takes its bank ahead of urgent writes. A read turns urgent only at age_cap,
  // so it is nearly always older than the capture writes that capture_age_cap made urgent. The
  // mask is a cycle late, to keep the read summaries off the write queue's ready path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_urgent_bank <= '0;
    else read_urgent_bank <= rq_miss3_bank | rq_hold3_bank;
  end

  // Refresh. A REFsb waits only for the current mode's hits and reserving hits, because
  // other-mode hits would hold it, and every ACT to its index, until the next mode switch. A
  // REFab stalls the whole bus, so it waits until no hit of either mode is left. An urgent
  // refresh closes its banks regardless of hits. The request seen in the cycle of its echo is
  // already served.
  eph_row_pick_t ref_cand;

  always_comb begin
    logic [BankGroups-1:0] index_open;
    logic [BankIndexBits-1:0] index;
    logic [BankBits-1:0] bank;
    logic [NumBanks-1:0] holding;
    bank = '0;
    ref_cand = '0;
    ref_cand.src = SrcRefresh;
    ref_cand.cls = ref_req.urgent ? ClassUrgent : ClassOther;
    index = ref_req.index;
    index_open = bank_open[index*BankGroups+:BankGroups];
    holding = cur_hit_bank | all_hold1_bank;
    if (ref_valid && !ref_done_valid && !pwr_hold && ref_req.all) begin
      if (bank_open != '0) begin
        ref_cand.cmd   = CmdPreab;
        ref_cand.valid = preab_look && (ref_req.urgent || (wq_hit_bank | rq_hit_bank) == '0);
      end else begin
        ref_cand.cmd   = CmdRefab;
        ref_cand.valid = refab_look;
      end
    end else if (ref_valid && !ref_done_valid && !pwr_hold) begin
      if (index_open != '0) begin
        ref_cand.cmd = CmdPre;
        for (int group = BankGroups - 1; group >= 0; group--) begin
          bank = {index, BankGroupBits'(group)};
          if (index_open[group] && pre_look[bank] && (ref_req.urgent || !holding[bank])) begin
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

  // Power: PDE and SRE first close every open bank with PREab. The request seen in the cycle
  // of pwr_done is already served.
  eph_row_pick_t pwr_cand;

  always_comb begin
    pwr_cand = '0;
    pwr_cand.src = SrcPower;
    pwr_cand.cls = ClassUrgent;
    pwr_cand.cmd = pwr_cmd;
    if (pwr_valid && !pwr_done) begin
      unique case (pwr_cmd)
        CmdPde, CmdSre: begin
          if (bank_open != '0) begin
            pwr_cand.cmd   = CmdPreab;
            pwr_cand.valid = preab_look;
          end else begin
            pwr_cand.valid = (pwr_cmd == CmdPde) ? pde_look : sre_look;
          end
        end
        CmdPdx:  pwr_cand.valid = pdx_look;
        CmdSrx:  pwr_cand.valid = srx_look;
        default: pwr_cand.valid = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_col <= '0;
      wq_col_urgent <= '0;
      wq_row <= '0;
      wq_class <= '0;
      rq_col <= '0;
      rq_col_urgent <= '0;
      rq_row <= '0;
      rq_class <= '0;
      ref_pick <= '0;
      pwr_pick <= '0;
      write_hits <= '0;
      write_any <= 1'b0;
      read_hits <= '0;
      read_waits <= '0;
      read_aged <= '0;
      read_hit_count <= '0;
      read_any <= 1'b0;
      read_count <= '0;
      write_count <= '0;
      index_busy <= '0;
      queues_empty <= 1'b1;
    end else begin
      wq_col <= wq_col_cand;
      wq_col_urgent <= wq_urgent;
      wq_row <= wq_row_cand;
      wq_class <= wq_row_class;
      rq_col <= rq_col_cand;
      rq_col_urgent <= rq_urgent;
      rq_row <= rq_row_cand;
      rq_class <= rq_row_class;
      ref_pick <= ref_cand;
      pwr_pick <= pwr_cand;
      write_hits <= wq_ready_hit;
      write_any <= |wq_pending;
      read_hits <= rq_ready_hit;
      read_waits <= rq_pending;
      read_aged <= rq_aged;
      // counted from the previous cycle's hits, off the ready stage's path
      begin
        logic [RqIndexWidth:0] hits;
        hits = '0;
        for (int entry = 0; entry < RqDepth; entry++) hits += (RqIndexWidth + 1)'(read_hits[entry]);
        read_hit_count <= hits;
      end
      read_any <= |rq_pending;
      begin
        logic [RqIndexWidth:0] count;
        count = '0;
        for (int entry = 0; entry < RqDepth; entry++) count += (RqIndexWidth + 1)'(rq_pending[entry]);
        read_count <= count;
      end
      write_count <= wq_count;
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

  // the summaries are ORs of the registered per-entry bits, off the ready stage's path
  assign write_hit = |write_hits;
  assign write_urgent_hit = |(write_hits & wq_col_urgent);
  assign read_hit = |read_hits;
  assign read_urgent_hit = |(read_hits & rq_col_urgent);
  assign read_aged_hit = |(read_hits & read_aged);
  assign read_miss = |(read_waits & ~read_hits);

endmodule

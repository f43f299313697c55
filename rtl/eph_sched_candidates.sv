module eph_sched_candidates
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqDepth = CFG.wq_depth,
    localparam int RqDepth = eph_rq_entries(CFG),
    localparam int WqIndexWidth = $clog2(CFG.wq_depth),
    localparam int RqIndexWidth = $clog2(RqDepth),
    localparam int RqCountWidth = $clog2(CFG.rq_depth) + 1,
    localparam int AgeWidth = CFG.age_width
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [WqDepth-1:0] wq_pending,
    input eph_dram_addr_t [WqDepth-1:0] wq_addr,
    input logic [WqDepth-1:0] wq_row_hit,
    input logic [WqDepth-1:0][WqDepth-1:0] wq_older,
    input logic [WqDepth-1:0] wq_urgent,
    input logic [WqDepth-1:0] wq_capture_old,
    input logic [WqDepth-1:0][AgeWidth-1:0] wq_age,
    input logic [WqIndexWidth:0] wq_count,

    input logic [RqDepth-1:0] rq_pending,
    input logic [RqDepth-1:0] rq_blocked,
    input eph_dram_addr_t [RqDepth-1:0] rq_addr,
    input logic [RqDepth-1:0] rq_row_hit,
    input logic [RqDepth-1:0][RqDepth-1:0] rq_older,
    input logic [RqDepth-1:0] rq_urgent,
    input logic [RqDepth-1:0] rq_due,
    input logic [RqDepth-1:0][AgeWidth-1:0] rq_age,
    input logic [RqCountWidth-1:0] rq_count,

    // scrub read and write-back, on the ECC build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WqDepth-1:0] wq_writeback,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic scrub_due,
    input logic [BanksPerGroup-1:0] capture_index_busy,
    input logic capturing,
    input logic [BankIndexBits-1:0] capture_next_index,

    // mode and batch
    input eph_mode_e mode,
    input logic batch_form,
    input logic join_form,
    input logic batch_drop,
    input logic [RqCountWidth-1:0] batch_size,
    input logic scrub_phase,
    input logic col_issue_valid,
    // a read leaves the batch by its entry
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_col_issue_t col_issue,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0][RowBits-1:0] bank_row,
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
    input logic [BanksPerGroup-1:0] ref_soft_index,

    input logic pwr_valid,
    input eph_cmd_e pwr_cmd,
    input logic pwr_hold,
    input logic pwr_done,

    // registered for select 1
    output logic [WqDepth-1:0] wq_col,
    output logic [WqDepth-1:0][1:0] wq_col_class,
    output logic [WqDepth-1:0] wq_row,
    output logic [WqDepth-1:0][1:0] wq_row_class,
    output logic [RqDepth-1:0] rq_col,
    output logic [RqDepth-1:0][1:0] rq_col_class,
    output logic [RqDepth-1:0] rq_row,
    output logic [RqDepth-1:0][1:0] rq_row_class,
    output eph_row_pick_t ref_pick,
    output eph_row_pick_t pwr_pick,

    // summaries for the mode state machine, from registered bits
    output logic write_hit,
    output logic write_any,
    output logic [WqIndexWidth:0] write_count,
    output logic read_hit,
    output logic read_any,
    output logic host_hit,
    output logic host_any,
    output logic read_due,
    output logic [RqCountWidth-1:0] read_count,
    output logic scrub_wanted,
    output logic batch_any,
    output logic batch_all_hit,
    output logic owner_valid,
    output logic owner_read,
    output logic owner_hit,

    output logic [BanksPerGroup-1:0] batch_index,
    output logic [BanksPerGroup-1:0] index_busy,

    // read phase admission
    output logic read_cut,
    output logic read_late,
    output logic read_near_late,
    output logic batch_late,
    output logic [RqCountWidth-1:0] eligible_count,
    output logic [BanksPerGroup-1:0] due_index,
    output logic [BanksPerGroup-1:0] read_index,
    output logic ref_due_hold,
    output logic [5:0] floor_cost,

    output logic queues_empty,

    // for the assertions: ready hits whose timers are met, batch reads waiting for a row, and
    // the urgent owner's entry
    output logic [WqDepth-1:0] wq_timed_hit,
    output logic [RqDepth-1:0] rq_timed_hit,
    output logic batch_row_wait,
    output logic [EntryBits-1:0] owner_entry,
    output logic [BankBits-1:0] owner_bank
);

  // the scrub read is the last entry on the ECC build, never urgent and never waiting for
  // admission, refresh or power
  localparam logic [RqDepth-1:0] Scrub = (CFG.ecc != 0) ? {1'b1, (RqDepth - 1)'(0)} : '0;
  localparam logic [RqDepth-1:0] Host = ~Scrub;

  logic mode_write;
  logic [RqDepth-1:0] rq_host_urgent;
  logic [RqDepth-1:0] last;

  assign mode_write = mode != ModeRead;
  assign rq_host_urgent = rq_urgent & Host;
  assign last = scrub_phase ? '0 : Scrub;

  // urgent owner: each queue's oldest urgent entry, then the one accepted first, a read on a tie
  logic write_oldest_valid;
  logic [WqDepth-1:0] write_oldest_select;
  logic [WqIndexWidth-1:0] write_oldest_entry;
  logic [BankBits-1:0] write_oldest_bank;
  logic [RowBits-1:0] write_oldest_row;
  logic read_oldest_valid;
  logic [RqDepth-1:0] read_oldest_select;
  logic [RqIndexWidth-1:0] read_oldest_entry;
  logic [BankBits-1:0] read_oldest_bank;
  logic [RowBits-1:0] read_oldest_row;
  logic [RowBits-1:0] owner_row;
  logic [NumBanks-1:0] urgent_bank;
  logic owner_open;

  eph_sched_oldest #(
      .Depth(WqDepth)
  ) u_write_oldest (
      .clk(clk),
      .rst_n(rst_n),
      .pending(wq_pending),
      .urgent(wq_urgent),
      .older(wq_older),
      .addr(wq_addr),
      .valid(write_oldest_valid),
      .select(write_oldest_select),
      .entry(write_oldest_entry),
      .entry_bank(write_oldest_bank),
      .entry_row(write_oldest_row)
  );

  eph_sched_oldest #(
      .Depth(RqDepth)
  ) u_read_oldest (
      .clk(clk),
      .rst_n(rst_n),
      .pending(rq_pending),
      .urgent(rq_host_urgent),
      .older(rq_older),
      .addr(rq_addr),
      .valid(read_oldest_valid),
      .select(read_oldest_select),
      .entry(read_oldest_entry),
      .entry_bank(read_oldest_bank),
      .entry_row(read_oldest_row)
  );

  // Order across the queues. read_after[r][w] is set when read r was accepted after write w.
  // The ages saturate at 4,095 and cannot order two requests that both waited that long, so the
  // acceptance is taken from an occupied entry's first cycle, the only one in which its age is
  // zero. A write's column clears then, and a read's row copies which writes are older.
  logic [RqDepth-1:0] read_fresh;
  logic [WqDepth-1:0] write_fresh;
  logic [RqDepth-1:0][WqDepth-1:0] read_after;
  logic read_later;

  always_comb begin
    for (int entry = 0; entry < RqDepth; entry++) read_fresh[entry] = rq_age[entry] == '0;
    for (int entry = 0; entry < WqDepth; entry++) write_fresh[entry] = wq_age[entry] == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_after <= '0;
    end else begin
      for (int read = 0; read < RqDepth; read++) begin
        for (int write = 0; write < WqDepth; write++) begin
          read_after[read][write] <= !write_fresh[write] &&
              (read_fresh[read] || read_after[read][write]);
        end
      end
    end
  end

  always_comb begin
    read_later = 1'b0;
    for (int read = 0; read < RqDepth; read++) begin
      read_later |= read_oldest_select[read] && (read_after[read] & write_oldest_select) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= 1'b0;
      owner_read  <= 1'b0;
      owner_entry <= '0;
      owner_bank  <= '0;
      owner_row   <= '0;
      urgent_bank <= '0;
    end else begin
      logic read_first;
      logic [BankBits-1:0] bank;
      read_first = read_oldest_valid && (!write_oldest_valid || !read_later);
      bank = read_first ? read_oldest_bank : write_oldest_bank;
      owner_valid <= read_oldest_valid || write_oldest_valid;
      owner_read  <= read_first;
      owner_entry <= read_first ? EntryBits'(read_oldest_entry) : EntryBits'(write_oldest_entry);
      owner_bank  <= bank;
      owner_row   <= read_first ? read_oldest_row : write_oldest_row;
      urgent_bank <= '0;
      if (read_oldest_valid || write_oldest_valid) urgent_bank[bank] <= 1'b1;
    end
  end

  assign owner_open = bank_open[owner_bank] && bank_row[owner_bank] == owner_row;

  // read batch and admission
  logic [RqDepth-1:0][BankBits-1:0] rq_bank;
  logic [RqDepth-1:0] batch;
  logic [NumBanks-1:0] batch_bank;
  logic [NumBanks-1:0] batch_hit_bank;
  logic [NumBanks-1:0] wq_hit_bank;

  eph_sched_batch #(
      .CFG(CFG)
  ) u_batch (
      .clk(clk),
      .rst_n(rst_n),
      .rq_pending(rq_pending),
      .rq_addr(rq_addr),
      .rq_row_hit(rq_row_hit),
      .rq_older(rq_older),
      .rq_due(rq_due),
      .rq_age(rq_age),
      .rq_bank(rq_bank),
      .mode(mode),
      .batch_form(batch_form),
      .join_form(join_form),
      .batch_drop(batch_drop),
      .batch_size(batch_size),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .ref_req(ref_req),
      .ref_valid(ref_valid),
      .ref_pending_index(ref_pending_index),
      .ref_soft_index(ref_soft_index),
      .wq_hit_bank(wq_hit_bank),
      .scrub_phase(scrub_phase),
      .scrub_due(scrub_due),
      .capture_index_busy(capture_index_busy),
      .capturing(capturing),
      .capture_next_index(capture_next_index),
      .scrub_wanted(scrub_wanted),
      .batch(batch),
      .batch_bank(batch_bank),
      .batch_hit_bank(batch_hit_bank),
      .batch_any(batch_any),
      .batch_all_hit(batch_all_hit),
      .batch_index(batch_index),
      .read_cut(read_cut),
      .read_late(read_late),
      .read_near_late(read_near_late),
      .batch_late(batch_late),
      .eligible_count(eligible_count),
      .due_index(due_index),
      .read_index(read_index),
      .ref_due_hold(ref_due_hold),
      .floor_cost(floor_cost)
  );

  // ready stage, one per queue
  // only the read entries' banks are used here; the write queue's serve its own ready stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WqDepth-1:0][BankBits-1:0] wq_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumBanks-1:0] wq_used_bank;
  logic [NumBanks-1:0] rq_used_bank;
  logic [NumBanks-1:0] rq_hit_bank;
  logic [NumBanks-1:0] cur_used_bank;
  logic [NumBanks-1:0] cur_hit_bank;
  logic [WqDepth-1:0] write_hits;
  logic [RqDepth-1:0] read_hits;
  logic write_owner_hit;
  logic read_owner_hit;

  assign cur_used_bank = mode_write ? wq_used_bank : rq_used_bank;
  assign cur_hit_bank  = mode_write ? wq_hit_bank : rq_hit_bank;

  eph_sched_ready #(
      .Depth(WqDepth)
  ) u_write_ready (
      .clk(clk),
      .rst_n(rst_n),
      .pending(wq_pending),
      .addr(wq_addr),
      .row_hit(wq_row_hit),
      .urgent(wq_urgent),
      .first(wq_capture_old),
      .batch('0),
      .last('0),
      .current(mode_write),
      .block(pwr_hold),
      .owner_here(owner_valid && !owner_read),
      .owner_entry(owner_entry[WqIndexWidth-1:0]),
      .urgent_bank(urgent_bank),
      .owner_open(owner_open),
      .batch_bank(batch_bank),
      .batch_hit_bank(batch_hit_bank),
      .bank_open(bank_open),
      .col_look(wr_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .used_bank(wq_used_bank),
      .hit_bank(wq_hit_bank),
      .cur_used_bank(cur_used_bank),
      .cur_hit_bank(cur_hit_bank),
      .col(wq_col),
      .col_class(wq_col_class),
      .row(wq_row),
      .row_class(wq_row_class),
      .hit(write_hits),
      .owner_hit(write_owner_hit),
      .timed_hit(wq_timed_hit),
      .bank(wq_bank)
  );

  eph_sched_ready #(
      .Depth(RqDepth)
  ) u_read_ready (
      .clk(clk),
      .rst_n(rst_n),
      .pending(rq_pending),
      .addr(rq_addr),
      .row_hit(rq_row_hit),
      .urgent(rq_host_urgent),
      .first('0),
      .batch(batch),
      .last(last),
      .current(!mode_write),
      .block(pwr_hold),
      .owner_here(owner_valid && owner_read),
      .owner_entry(owner_entry[RqIndexWidth-1:0]),
      .urgent_bank(urgent_bank),
      .owner_open(owner_open),
      .batch_bank(batch_bank),
      .batch_hit_bank(batch_hit_bank),
      .bank_open(bank_open),
      .col_look(rd_look),
      .act_look(act_look),
      .pre_look(pre_look),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .used_bank(rq_used_bank),
      .hit_bank(rq_hit_bank),
      .cur_used_bank(cur_used_bank),
      .cur_hit_bank(cur_hit_bank),
      .col(rq_col),
      .col_class(rq_col_class),
      .row(rq_row),
      .row_class(rq_row_class),
      .hit(read_hits),
      .owner_hit(read_owner_hit),
      .timed_hit(rq_timed_hit),
      .bank(rq_bank)
  );

  // a batch read waits for its row until it is a ready hit with the timers of its RD met
  assign batch_row_wait = (batch & rq_pending & ~rq_timed_hit) != '0;

  // refresh and power candidates
  eph_sched_refresh_power u_refresh_power (
      .clk(clk),
      .rst_n(rst_n),
      .bank_open(bank_open),
      .pre_look(pre_look),
      .refsb_look(refsb_look),
      .refab_look(refab_look),
      .preab_look(preab_look),
      .pde_look(pde_look),
      .sre_look(sre_look),
      .pdx_look(pdx_look),
      .srx_look(srx_look),
      .wq_hit_bank(wq_hit_bank),
      .rq_hit_bank(rq_hit_bank),
      .cur_hit_bank(cur_hit_bank),
      .batch_hit_bank(batch_hit_bank),
      .urgent_bank(urgent_bank),
      .owner_open(owner_open),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_done_valid(ref_done_valid),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .pwr_hold(pwr_hold),
      .pwr_done(pwr_done),
      .ref_pick(ref_pick),
      .pwr_pick(pwr_pick)
  );

  // a queued scrub write-back is not work for the power unit or the refresh unit
  logic [WqIndexWidth:0] writeback_count;

  if (CFG.ecc != 0) begin : g_writeback
    assign writeback_count = (WqIndexWidth + 1)'((wq_writeback & wq_pending) != '0);
  end else begin : g_no_writeback
    assign writeback_count = '0;
  end

  // summaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_any <= 1'b0;
      write_count <= '0;
      read_any <= 1'b0;
      host_any <= 1'b0;
      read_due <= 1'b0;
      read_count <= '0;
      index_busy <= '0;
      queues_empty <= 1'b1;
    end else begin
      write_any <= |wq_pending;
      write_count <= wq_count;
      read_any <= |rq_pending;
      host_any <= |(rq_pending & Host);
      read_due <= |(rq_pending & rq_due & Host);
      begin
        logic [RqCountWidth-1:0] count;
        count = '0;
        for (int entry = 0; entry < RqDepth; entry++) begin
          count += RqCountWidth'(rq_pending[entry] && Host[entry]);
        end
        read_count <= count;
      end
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
      queues_empty <= (wq_count == writeback_count) && (rq_count == '0);
    end
  end

  // ORs of registered bits, off the ready stage's path
  assign write_hit = |write_hits;
  assign read_hit  = |read_hits;
  assign host_hit  = |(read_hits & Host);
  assign owner_hit = write_owner_hit || read_owner_hit;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Acceptance stamps, exact for waits of any length: an entry's stamp follows the cycle count
  // less its age until the age saturates, and is then kept.
  longint stamp_cycle;
  longint write_stamp[WqDepth];
  longint read_stamp[RqDepth];
  longint owner_stamp;
  logic owner_live;
  logic older_left;
  int older_entry;
  longint older_stamp;
  logic [1:0][WqDepth-1:0] wq_urgent_past;
  logic [1:0][RqDepth-1:0] rq_urgent_past;
  logic [RqDepth-1:0][WqDepth-1:0] order_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_cycle <= 0;
    end else begin
      stamp_cycle <= stamp_cycle + 1;
      for (int entry = 0; entry < WqDepth; entry++) begin
        if (wq_age[entry] != '1) write_stamp[entry] <= stamp_cycle - longint'(wq_age[entry]);
      end
      for (int entry = 0; entry < RqDepth; entry++) begin
        if (rq_age[entry] != '1) read_stamp[entry] <= stamp_cycle - longint'(rq_age[entry]);
      end
    end
  end

  // the owner is found from flags two cycles old, so only requests urgent since then count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_urgent_past <= '0;
      rq_urgent_past <= '0;
    end else begin
      wq_urgent_past <= {wq_urgent_past[0], wq_urgent};
      rq_urgent_past <= {rq_urgent_past[0], rq_host_urgent};
    end
  end

  always_comb begin
    logic [WqDepth-1:0] write_counted;
    logic [RqDepth-1:0] read_counted;
    write_counted = wq_urgent & wq_urgent_past[0] & wq_urgent_past[1];
    read_counted = rq_host_urgent & rq_urgent_past[0] & rq_urgent_past[1];
    owner_live = owner_valid && (owner_read ? rq_host_urgent[owner_entry[RqIndexWidth-1:0]] :
                                              wq_urgent[owner_entry[WqIndexWidth-1:0]]);
    owner_stamp = owner_read ? read_stamp[owner_entry[RqIndexWidth-1:0]] :
                               write_stamp[owner_entry[WqIndexWidth-1:0]];
    older_left = 1'b0;
    older_entry = -1;
    older_stamp = 0;
    for (int entry = 0; entry < WqDepth; entry++) begin
      if (write_counted[entry] && write_stamp[entry] < owner_stamp) begin
        older_left  = 1'b1;
        older_entry = entry;
        older_stamp = write_stamp[entry];
      end
    end
    for (int entry = 0; entry < RqDepth; entry++) begin
      if (read_counted[entry] && (read_stamp[entry] < owner_stamp ||
                                  (!owner_read && read_stamp[entry] == owner_stamp))) begin
        older_left  = 1'b1;
        older_entry = 100 + entry;
        older_stamp = read_stamp[entry];
      end
    end
  end

  // the order bit of every pending pair past its first cycle matches the stamps
  always_comb begin
    for (int read = 0; read < RqDepth; read++) begin
      for (int write = 0; write < WqDepth; write++) begin
        order_wrong[read][write] = rq_pending[read] && wq_pending[write] && !read_fresh[read] &&
            !write_fresh[write] &&
            read_after[read][write] != (read_stamp[read] > write_stamp[write]);
      end
    end
  end

  eph_sched_order_stamps :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_wrong == '0);

  // the urgent owner, while it waits, is the urgent request of both queues accepted first
  eph_sched_owner_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) owner_live |-> !older_left)
  else
    $error(
        "owner %s entry %0d accepted at %0d is not the first urgent request: entry %0d at %0d",
        owner_read ? "read" : "write",
        owner_entry,
        owner_stamp,
        older_entry,
        older_stamp
    );

  // the scrub read is never the urgent owner, and at most one write-back is queued. A freed entry
  // keeps its write-back mark until the entry is taken again, so only pending entries count.
  eph_sched_scrub_not_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      owner_valid && owner_read |-> !Scrub[owner_entry[RqIndexWidth-1:0]]);

  eph_sched_one_writeback :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) CFG.ecc == 0 || $onehot0(
      wq_writeback & wq_pending
  ));
`endif

endmodule

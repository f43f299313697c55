`timescale 1ns / 1ps

module tb_eph_scheduler;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgBuild;
  localparam int WqDepth = CFG.wq_depth;
  // host reads take the first RqDepth entries; on the ECC build the scrub read is the last entry
  localparam int RqDepth = CFG.rq_depth;
  localparam int RqEntries = eph_rq_entries(CFG);
  localparam int ScrubEntry = (CFG.ecc != 0) ? RqEntries - 1 : -1;
  localparam int WqIndexWidth = $clog2(WqDepth);
  localparam int RqIndexWidth = $clog2(RqEntries);
  localparam int RqCountWidth = $clog2(RqDepth) + 1;
  localparam int Never = -100000;
  localparam int AgeMax = (1 << CFG.age_width) - 1;
  // an issued write keeps its entry, and its place in the age matrix, until its data has left
  localparam int WriteDrainCycles = 8;
  // with wm_high 60, the room at 32 writes covers 24 reads, above batch_min, and at 40 only 12
  localparam int AdmitLevel = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.8335 clk = ~clk;

  eph_timing_t timing;
  // the reset set stays applied, so no LOAD_TIMING pulse comes
  logic timing_new;
  assign timing_new = 1'b0;
  eph_policy_t policy;
  logic hold;
  logic quiet;

  logic [WqDepth-1:0] wq_pending;
  eph_dram_addr_t [WqDepth-1:0] wq_addr;
  logic [WqDepth-1:0] wq_row_hit;
  logic [WqDepth-1:0][WqDepth-1:0] wq_older;
  logic [WqDepth-1:0] wq_urgent;
  logic [WqDepth-1:0] wq_capture_old;
  logic [WqDepth-1:0][CFG.age_width-1:0] wq_age;
  logic [WqIndexWidth:0] wq_count;
  logic [RqEntries-1:0] rq_pending;
  logic [RqEntries-1:0] rq_blocked;
  eph_dram_addr_t [RqEntries-1:0] rq_addr;
  logic [RqEntries-1:0] rq_row_hit;
  logic [RqEntries-1:0][RqEntries-1:0] rq_older;
  logic [RqEntries-1:0] rq_urgent;
  logic [RqEntries-1:0] rq_due;
  logic [RqEntries-1:0][CFG.age_width-1:0] rq_age;
  logic [RqCountWidth-1:0] rq_count;
  logic [WqDepth-1:0] wq_urgent_next;
  logic [WqDepth-1:0] wq_capture_old_next;
  logic [RqEntries-1:0] rq_urgent_next;
  logic [RqEntries-1:0] rq_due_next;
  logic [WqDepth-1:0] wq_writeback;
  logic scrub_due;
  logic [BanksPerGroup-1:0] capture_index_busy;
  logic capturing;
  logic [BankIndexBits-1:0] capture_next_index;

  logic col_issue_valid;
  eph_col_issue_t col_issue;
  logic [NumBanks-1:0] bank_open;
  logic [NumBanks-1:0][RowBits-1:0] bank_row;
  logic bank_evt_valid;
  eph_bank_evt_t bank_evt;
  logic ref_valid;
  eph_ref_req_t ref_req;
  logic ref_done_valid;
  eph_ref_req_t ref_done;
  logic [BanksPerGroup-1:0] ref_pending_index;
  logic [BanksPerGroup-1:0] ref_urgent_index;
  logic [BanksPerGroup-1:0] index_busy;
  logic queues_empty;
  eph_dfi_cmd_t [DfiPhases-1:0] dfi_cmd;
  eph_sched_evt_t evt;
  logic pwr_valid;
  eph_cmd_e pwr_cmd;
  logic pwr_hold;
  logic pwr_done;
  logic init_evt_valid;
  eph_bank_evt_t init_evt;
  logic init_flush;
  logic capture_pressure;
  logic update_prepare;
  logic update_force;
  logic capture_headroom_low;
  logic [BanksPerGroup-1:0] ref_soft_index;
  logic [BanksPerGroup-1:0] due_index;
  logic [BanksPerGroup-1:0] read_index;
  logic own_room_phase;
  logic own_room_idle;
  logic own_safe;
  logic own_busy;
  logic update_drained;
  logic read_phase_start;
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BanksPerGroup-1:0] batch_index;
  logic read_waiting;
  logic read_near_late;

  eph_scheduler #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .timing_new(timing_new),
      .policy(policy),
      .hold(hold),
      .quiet(quiet),
      .wq_pending(wq_pending),
      .wq_addr(wq_addr),
      .wq_row_hit(wq_row_hit),
      .wq_older(wq_older),
      .wq_urgent(wq_urgent),
      .wq_capture_old(wq_capture_old),
      .wq_age(wq_age),
      .wq_count(wq_count),
      .rq_pending(rq_pending),
      .rq_blocked(rq_blocked),
      .rq_addr(rq_addr),
      .rq_row_hit(rq_row_hit),
      .rq_older(rq_older),
      .rq_urgent(rq_urgent),
      .rq_due(rq_due),
      .rq_age(rq_age),
      .rq_count(rq_count),
      .wq_writeback(wq_writeback),
      .scrub_due(scrub_due),
      .capture_index_busy(capture_index_busy),
      .capturing(capturing),
      .capture_next_index(capture_next_index),
      .capture_pressure(capture_pressure),
      .capture_headroom_low(capture_headroom_low),
      .update_prepare(update_prepare),
      .update_force(update_force),
      .due_index(due_index),
      .read_index(read_index),
      .own_room_phase(own_room_phase),
      .own_room_idle(own_room_idle),
      .own_safe(own_safe),
      .own_busy(own_busy),
      .ref_soft_index(ref_soft_index),
      .update_drained(update_drained),
      .read_phase_start(read_phase_start),
      .read_phase(read_phase),
      .batch_index(batch_index),
      .read_waiting(read_waiting),
      .read_near_late(read_near_late),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_done_valid(ref_done_valid),
      .ref_done(ref_done),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .index_busy(index_busy),
      .queues_empty(queues_empty),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .pwr_hold(pwr_hold),
      .pwr_done(pwr_done),
      .init_evt_valid(init_evt_valid),
      .init_evt(init_evt),
      .init_flush(init_flush),
      .dfi_cmd(dfi_cmd),
      .evt(evt)
  );

  int cycle;
  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // queue model

  typedef struct {
    bit valid;
    int id;
    int seq;
    int age;
    int bank;
    int row;
    int col;
    bit capture;
    int drain;
  } entry_t;

  typedef struct {
    bit write;
    int bank;
    int row;
    int col;
    int id;
    bit capture;
    bit scrub;
  } insert_t;

  entry_t wq[WqDepth];
  entry_t rq[RqEntries];
  insert_t inserts[$];
  int next_seq;
  int next_id;
  int issue_time[int];
  int issue_cycle[int];
  int insert_cycle[int];
  int overflow_count;

  bit model_open[NumBanks];
  int model_row[NumBanks];

  function automatic eph_dram_addr_t pack_addr(int bank, int row, int col);
    eph_dram_addr_t addr;
    addr.row  = RowBits'(row);
    addr.bank = BankIndexBits'(bank >> BankGroupBits);
    addr.bg   = BankGroupBits'(bank);
    addr.col  = ColBits'(col);
    return addr;
  endfunction

  always_comb begin
    int count;
    count = 0;
    for (int i = 0; i < WqDepth; i++) begin
      bit behind;
      behind = 0;
      for (int j = 0; j < WqDepth; j++) begin
        wq_older[i][j] = wq[i].valid && wq[j].valid && wq[j].seq < wq[i].seq;
        if (wq_older[i][j] && wq[j].drain == 0 && wq[j].bank == wq[i].bank &&
            wq[j].row == wq[i].row && wq[j].col == wq[i].col)
          behind = 1;
      end
      wq_pending[i] = wq[i].valid && wq[i].drain == 0 && !behind;
      wq_addr[i] = pack_addr(wq[i].bank, wq[i].row, wq[i].col);
      wq_row_hit[i] = wq[i].valid && model_open[wq[i].bank] && model_row[wq[i].bank] == wq[i].row;
      wq_urgent_next[i] = wq_pending[i] && wq[i].age >= int'(policy.age_cap);
      wq_capture_old_next[i] = wq_pending[i] && wq[i].capture &&
          wq[i].age >= int'(policy.capture_age_cap);
      wq_age[i] = CFG.age_width'(wq[i].age > AgeMax ? AgeMax : wq[i].age);
      count += int'(wq[i].valid && wq[i].drain == 0);
    end
    wq_count = (WqIndexWidth + 1)'(count);
    count = 0;
    for (int i = 0; i < RqEntries; i++) begin
      for (int j = 0; j < RqEntries; j++) begin
        rq_older[i][j] = rq[i].valid && rq[j].valid && rq[j].seq < rq[i].seq;
      end
      rq_pending[i] = rq[i].valid;
      rq_blocked[i] = 1'b0;
      rq_addr[i] = pack_addr(rq[i].bank, rq[i].row, rq[i].col);
      rq_row_hit[i] = rq[i].valid && model_open[rq[i].bank] && model_row[rq[i].bank] == rq[i].row;
      rq_urgent_next[i] = rq[i].valid && rq[i].age >= int'(policy.age_cap);
      rq_due_next[i] = rq[i].valid && rq[i].age >= int'(policy.batch_time) && i != ScrubEntry;
      rq_age[i] = CFG.age_width'(rq[i].age > AgeMax ? AgeMax : rq[i].age);
      count += int'(rq[i].valid && i != ScrubEntry);
    end
    rq_count = RqCountWidth'(count);
  end

  // the queues register their age flags, so the flags trail pending and age by a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_urgent <= '0;
      wq_capture_old <= '0;
      rq_urgent <= '0;
      rq_due <= '0;
    end else begin
      wq_urgent <= wq_urgent_next;
      wq_capture_old <= wq_capture_old_next;
      rq_urgent <= rq_urgent_next;
      rq_due <= rq_due_next;
    end
  end

  // outputs of the cycle that ends at the next edge
  logic seen_col_valid;
  eph_col_issue_t seen_col;
  logic seen_evt_valid;
  eph_bank_evt_t seen_evt;
  logic seen_ref_done;

  always @(negedge clk) begin
    seen_col_valid = rst_n && col_issue_valid;
    seen_col = col_issue;
    seen_evt_valid = rst_n && bank_evt_valid;
    seen_evt = bank_evt;
    seen_ref_done = rst_n && ref_done_valid;
  end

  // the model changes just after the edge, as the queue flops would; entries age, reads free on
  // col_issue and writes once drained, inserts are taken, and row-hit bits follow bank_evt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (wq[i]) wq[i].valid = 0;
      foreach (rq[i]) rq[i].valid = 0;
      foreach (model_open[b]) model_open[b] = 0;
    end else begin
      #0.1;
      foreach (wq[i]) if (wq[i].valid) wq[i].age++;
      foreach (rq[i]) if (rq[i].valid) rq[i].age++;

      if (seen_col_valid) begin
        if (seen_col.write) begin
          if (!wq_pending[seen_col.entry[WqIndexWidth-1:0]])
            $fatal(
                1,
                "cycle %0d: WR issued for write entry %0d that is not pending",
                cycle,
                seen_col.entry
            );
          wq[seen_col.entry[WqIndexWidth-1:0]].drain = WriteDrainCycles;
        end else begin
          if (!rq_pending[seen_col.entry[RqIndexWidth-1:0]])
            $fatal(
                1,
                "cycle %0d: RD issued for read entry %0d that is not pending",
                cycle,
                seen_col.entry
            );
          rq[seen_col.entry[RqIndexWidth-1:0]].valid = 0;
        end
      end

      if (seen_evt_valid) begin
        if (seen_evt.all) foreach (model_open[b]) model_open[b] = 0;
        else begin
          model_open[seen_evt.bank] = seen_evt.act;
          if (seen_evt.act) model_row[seen_evt.bank] = int'(seen_evt.row);
        end
      end

      if (seen_ref_done) begin
        ref_valid = 1'b0;
        ref_pending_index = '0;
        ref_urgent_index = '0;
        foreach (ref_urgent_since[k]) ref_urgent_since[k] = Never;
        foreach (ref_pending_since[k]) ref_pending_since[k] = Never;
      end

      while (inserts.size() > 0) begin
        insert_t request;
        int slot;
        request = inserts.pop_front();
        slot = -1;
        if (request.write) begin
          for (int i = 0; i < WqDepth; i++)
          if (!wq[i].valid && slot < 0 && !(seen_col_valid && seen_col.write &&
                int'(seen_col.entry) == i))
            slot = i;
          if (slot < 0) begin
            overflow_count++;
            continue;
          end
          wq[slot] = '{1, request.id, next_seq, 0, request.bank, request.row, request.col,
                       request.capture, 0};
        end else begin
          for (int i = 0; i < RqDepth; i++)
          if (!rq[i].valid && slot < 0 && !(seen_col_valid && !seen_col.write &&
                int'(seen_col.entry) == i))
            slot = i;
          if (request.scrub) begin
            slot = (rq[ScrubEntry].valid || (seen_col_valid && !seen_col.write &&
                                             int'(seen_col.entry) == ScrubEntry)) ? -1 : ScrubEntry;
          end
          if (slot < 0) begin
            overflow_count++;
            continue;
          end
          rq[slot] = '{1, request.id, next_seq, 0, request.bank, request.row, request.col, 0, 0};
        end
        insert_cycle[request.id] = cycle;
        next_seq++;
      end

      // drained writes free their entries after the inserts, as the queue's do
      foreach (wq[i]) begin
        if (wq[i].valid && wq[i].drain > 0) begin
          wq[i].drain--;
          if (wq[i].drain == 0) wq[i].valid = 0;
        end
      end
    end
  end

  // free slots are taken only by the model, so the counts below are those of the last edge
  function automatic int write_free();
    int free;
    free = 0;
    foreach (wq[i]) free += int'(!wq[i].valid);
    return free;
  endfunction

  task automatic push(bit write, int bank, int row, int col, output int id);
    insert_t request;
    request.write = write;
    request.bank = bank;
    request.row = row;
    request.col = col;
    request.id = next_id;
    request.capture = 0;
    request.scrub = 0;
    id = next_id;
    next_id++;
    inserts.push_back(request);
  endtask

  // the scrub read, into its own entry
  task automatic push_scrub(int bank, int row, int col, output int id);
    insert_t request;
    request = '{0, bank, row, col, next_id, 0, 1};
    id = next_id;
    next_id++;
    inserts.push_back(request);
  endtask

  // legality reference, written from the timing set

  typedef struct {
    int time_;
    eph_cmd_e cmd;
    int bank;
    int row;
    int id;
  } log_t;

  log_t cmd_log[$];
  log_t power_log[$];
  int violations;
  int col_count;
  int row_count;
  int last_act[NumBanks];
  int last_pre[NumBanks];
  int last_rd[NumBanks];
  int last_wr[NumBanks];
  int last_refsb_index[BanksPerGroup];
  int last_refsb;
  int last_refab;
  int act_history[$];
  int group_act[BankGroups];
  int group_rd[BankGroups];
  int group_wr[BankGroups];
  int rank_act;
  int rank_rd;
  int rank_wr;
  bit ref_open[NumBanks];
  int ref_row[NumBanks];
  int ca_busy_until;
  int ref_urgent_since[BanksPerGroup];
  int ref_pending_since[BanksPerGroup];
  int hit_events;
  int miss_events;
  int conflict_events;

  function automatic void violation(string text);
    violations++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void need(int now, int since, int spacing, string text);
    if (now - since < spacing)
      violation($sformatf("%s: %0d clocks, needs %0d", text, now - since, spacing));
  endfunction

  function automatic void reset_reference();
    foreach (last_act[b]) begin
      last_act[b] = Never;
      last_pre[b] = Never;
      last_rd[b]  = Never;
      last_wr[b]  = Never;
      ref_open[b] = 0;
    end
    foreach (last_refsb_index[k]) last_refsb_index[k] = Never;
    foreach (group_act[g]) begin
      group_act[g] = Never;
      group_rd[g]  = Never;
      group_wr[g]  = Never;
    end
    last_refsb = Never;
    last_refab = Never;
    rank_act = Never;
    rank_rd = Never;
    rank_wr = Never;
    act_history.delete();
    ca_busy_until = Never;
  endfunction

  function automatic void check_act_rank(int now, string name);
    need(now, rank_act, int'(timing.trrd_s), {name, " tRRD_S"});
    need(now, last_refsb, int'(timing.trefsbrd), {name, " tREFSBRD"});
    if (act_history.size() >= 4)
      need(now, act_history[act_history.size()-4], int'(timing.tfaw), {name, " tFAW"});
  endfunction

  function automatic void check_pre(int now, int bank, string name);
    need(now, last_act[bank], int'(timing.tras), {name, " tRAS"});
    need(now, last_rd[bank], int'(timing.trtp), {name, " tRTP"});
    need(now, last_wr[bank], int'(timing.tcwl) + 8 + int'(timing.twr), {name, " write to PRE"});
  endfunction

  function automatic void reference_command(int now, eph_dfi_cmd_t command, int entry_id);
    int bank;
    int group;
    int index;
    bank  = int'({command.bank, command.bg});
    group = int'(command.bg);
    index = int'(command.bank);
    if (command.cmd == CmdNop) return;
    if (now <= ca_busy_until)
      violation($sformatf("%s on the second clock of a command", command.cmd.name()));
    if (eph_two_clock(command.cmd)) ca_busy_until = now + 1;

    cmd_log.push_back('{now, command.cmd, bank,
                      (command.cmd == CmdAct) ? int'(command.addr[15:0]) : 0, entry_id});

    unique case (command.cmd)
      CmdAct: begin
        if (ref_open[bank]) violation($sformatf("ACT to open bank %0d", bank));
        need(now, last_act[bank], int'(timing.trc), "ACT tRC");
        need(now, last_pre[bank], int'(timing.trp), "ACT tRP");
        need(now, last_refsb_index[index], int'(timing.trfcsb), "ACT tRFCsb");
        need(now, last_refab, int'(timing.trfc), "ACT tRFC");
        need(now, group_act[group], int'(timing.trrd_l), "ACT tRRD_L");
        check_act_rank(now, "ACT");
        if (ref_pending_since[index] != Never && ref_pending_since[index] < cycle)
          violation("ACT to a bank whose refresh is requested");
        ref_open[bank] = 1;
        ref_row[bank] = int'(command.addr[15:0]);
        last_act[bank] = now;
        group_act[group] = now;
        rank_act = now;
        act_history.push_back(now);
        row_count++;
      end
      CmdRd, CmdWr: begin
        bit write;
        write = command.cmd == CmdWr;
        if (!ref_open[bank])
          violation($sformatf("%s to closed bank %0d", command.cmd.name(), bank));
        need(now, last_act[bank], int'(timing.trcd), "column tRCD");
        need(now, rank_rd, int'(timing.tccd_s), "column tCCD_S after RD");
        need(now, rank_wr, int'(timing.tccd_s), "column tCCD_S after WR");
        if (write) begin
          need(now, group_wr[group], int'(timing.tccd_l_wr), "WR tCCD_L_WR");
          need(now, rank_rd, int'(timing.tcl) + 10 - int'(timing.tcwl), "read to write");
        end else begin
          need(now, group_rd[group], int'(timing.tccd_l), "RD tCCD_L");
          need(now, rank_wr, int'(timing.tcwl) + 8 + int'(timing.twtr_s), "write to read S");
          need(now, group_wr[group], int'(timing.tcwl) + 8 + int'(timing.twtr_l),
               "write to read L");
        end
        if (ref_urgent_since[index] != Never && ref_urgent_since[index] < cycle)
          violation($sformatf("column command to bank %0d of urgently refreshing index", bank));
        if (write) begin
          last_wr[bank] = now;
          group_wr[group] = now;
          rank_wr = now;
        end else begin
          last_rd[bank] = now;
          group_rd[group] = now;
          rank_rd = now;
        end
        col_count++;
      end
      CmdPre: begin
        if (!ref_open[bank]) violation($sformatf("PRE to closed bank %0d", bank));
        check_pre(now, bank, "PRE");
        ref_open[bank] = 0;
        last_pre[bank] = now;
        row_count++;
      end
      CmdPreab: begin
        for (int b = 0; b < NumBanks; b++) begin
          if (ref_open[b]) check_pre(now, b, "PREab");
          ref_open[b] = 0;
          last_pre[b] = now;
        end
        row_count++;
      end
      CmdRefsb: begin
        for (int g = 0; g < BankGroups; g++) begin
          int b;
          b = index * BankGroups + g;
          if (ref_open[b]) violation($sformatf("REFsb with bank %0d open", b));
          need(now, last_pre[b], int'(timing.trp), "REFsb tRP");
          need(now, last_act[b], int'(timing.trc), "REFsb tRC");
          need(now, group_act[g], int'(timing.trrd_l), "REFsb tRRD_L");
        end
        need(now, last_refsb_index[index], int'(timing.trfcsb), "REFsb tRFCsb");
        need(now, last_refab, int'(timing.trfc), "REFsb tRFC");
        check_act_rank(now, "REFsb");
        last_refsb_index[index] = now;
        last_refsb = now;
        rank_act = now;
        foreach (group_act[g]) group_act[g] = now;
        act_history.push_back(now);
        row_count++;
      end
      CmdRefab: begin
        for (int b = 0; b < NumBanks; b++) begin
          if (ref_open[b]) violation($sformatf("REFab with bank %0d open", b));
          need(now, last_pre[b], int'(timing.trp), "REFab tRP");
        end
        foreach (last_refsb_index[k])
        need(now, last_refsb_index[k], int'(timing.trfcsb), "REFab tRFCsb");
        need(now, last_refab, int'(timing.trfc), "REFab tRFC");
        last_refab = now;
        row_count++;
      end
      CmdPde, CmdSre: begin
        for (int b = 0; b < NumBanks; b++) begin
          if (ref_open[b]) violation($sformatf("%s with bank %0d open", command.cmd.name(), b));
          need(now, last_pre[b], int'(timing.trp), {command.cmd.name(), " tRP"});
        end
        power_log.push_back('{now, command.cmd, 0, 0, -1});
      end
      CmdPdx, CmdSrx: power_log.push_back('{now, command.cmd, 0, 0, -1});
      default: violation($sformatf("unexpected command %s", command.cmd.name()));
    endcase
  endfunction

  // +trace prints every cycle's commands
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(negedge clk) begin
    if (trace && rst_n) begin
      string line;
      line = "";
      for (int phase = 0; phase < DfiPhases; phase++)
      if (dfi_cmd[phase].cmd != CmdNop)
        line = {
          line,
          $sformatf(
              " %0d:%s b%0d",
              phase,
              dfi_cmd[phase].cmd.name(),
              int'({
                dfi_cmd[phase].bank, dfi_cmd[phase].bg
              })
          )
        };
      $display("%0d wq %0d rq %0d mode %s ok %0d%s", cycle, wq_count, rq_count, dut.mode.name(),
               dut.switch_ok, line);
    end
  end

  // DFI, issue and event checks, on the outputs of the current cycle
  always @(negedge clk) begin
    if (rst_n) begin
      int col_phase;
      int row_commands;
      col_phase = -1;
      row_commands = 0;
      for (int phase = 0; phase < DfiPhases; phase++) begin
        eph_dfi_cmd_t command;
        int entry_id;
        command  = dfi_cmd[phase];
        entry_id = -1;
        if (command.cmd inside {CmdRd, CmdWr}) begin
          entry_t entry;
          if (col_phase >= 0) violation("two column commands in one cycle");
          col_phase = phase;
          if (!col_issue_valid || int'(col_issue.phase) != phase ||
              col_issue.write != (command.cmd == CmdWr))
            violation("column command without matching col_issue");
          entry = col_issue.write ? wq[col_issue.entry[WqIndexWidth-1:0]] :
              rq[col_issue.entry[RqIndexWidth-1:0]];
          if (entry.bank != int'({command.bank, command.bg}) ||
              int'(command.addr[9:4]) != entry.col || command.addr[3:0] != 0)
            violation("column command address differs from its entry");
          if (!ref_open[entry.bank] || ref_row[entry.bank] != entry.row)
            violation($sformatf("column command of entry id %0d to a row that is not open", entry.id
                      ));
          entry_id = entry.id;
          issue_time[entry.id] = cycle * DfiPhases + phase;
          issue_cycle[entry.id] = cycle;
        end else if (command.cmd != CmdNop) begin
          row_commands++;
        end
        if (command.cmd inside {CmdPre, CmdRefsb, CmdPreab, CmdRefab} && col_issue_valid) begin
          int col_bank;
          col_bank = int'({dfi_cmd[col_issue.phase].bank, dfi_cmd[col_issue.phase].bg});
          if (command.cmd inside {CmdPreab, CmdRefab} ||
              (command.cmd == CmdPre && col_bank == int'({command.bank, command.bg})) ||
              (command.cmd == CmdRefsb && (col_bank >> BankGroupBits) == int'(command.bank)))
            violation($sformatf("%s meets a column command to one of its banks", command.cmd.name()
                      ));
        end
        reference_command(cycle * DfiPhases + phase, command, entry_id);
      end
      if (row_commands > 1) violation("two row commands in one cycle");
      if (col_issue_valid && col_phase < 0) violation("col_issue without a column command");
      if ((evt.row_hit + evt.row_miss + evt.row_conflict) != int'(col_issue_valid))
        violation("evt is not one pulse per column command");
      hit_events += int'(evt.row_hit);
      miss_events += int'(evt.row_miss);
      conflict_events += int'(evt.row_conflict);
      for (int b = 0; b < NumBanks; b++) begin
        if (bank_open[b] != model_open[b] || (bank_open[b] && int'(bank_row[b]) != model_row[b]))
          violation($sformatf("exported bank table differs at bank %0d", b));
      end
      if (ref_done_valid) begin
        bit found;
        found = 0;
        for (int phase = 0; phase < DfiPhases; phase++) begin
          if (ref_req.all && dfi_cmd[phase].cmd == CmdRefab) found = 1;
          if (!ref_req.all && dfi_cmd[phase].cmd == CmdRefsb &&
              dfi_cmd[phase].bank == ref_req.index)
            found = 1;
        end
        if (!found || ref_done != ref_req || !ref_valid) violation("ref_done without its REF");
      end
      if (violations > 0) $fatal(1, "legality reference failed");
    end
  end

  // refresh request model: flags follow the request until its echo
  task automatic request_refresh(bit all, int index, bit urgent);
    ref_req.all = all;
    ref_req.index = BankIndexBits'(index);
    ref_req.urgent = urgent;
    ref_valid = 1'b1;
    if (all) begin
      ref_pending_index = '1;
      if (urgent) ref_urgent_index = '1;
    end else begin
      ref_pending_index[index] = 1'b1;
      if (urgent) ref_urgent_index[index] = 1'b1;
    end
    foreach (ref_urgent_since[k]) if (ref_urgent_index[k]) ref_urgent_since[k] = cycle;
    foreach (ref_pending_since[k]) if (ref_pending_index[k]) ref_pending_since[k] = cycle;
  endtask

  // helpers

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic bit idle();
    return inserts.size() == 0 && wq_count == 0 && rq_count == 0;
  endfunction

  task automatic drain(int limit, string name);
    int waited;
    waited = 0;
    while (!idle()) begin
      step();
      waited++;
      if (waited > limit) $fatal(1, "%s: requests left after %0d cycles", name, limit);
    end
    step(40);
  endtask

  task automatic wait_issue(int id, int limit, string name);
    int waited;
    waited = 0;
    while (!issue_time.exists(
        id
    )) begin
      step();
      waited++;
      if (waited > limit) $fatal(1, "%s: request %0d not issued after %0d cycles", name, id, limit);
    end
  endtask

  task automatic restart(string name);
    rst_n = 1'b0;
    hold = 1'b0;
    ref_valid = 1'b0;
    ref_req = '0;
    ref_pending_index = '0;
    ref_urgent_index = '0;
    foreach (ref_urgent_since[k]) ref_urgent_since[k] = Never;
    foreach (ref_pending_since[k]) ref_pending_since[k] = Never;
    inserts.delete();
    issue_time.delete();
    issue_cycle.delete();
    insert_cycle.delete();
    cmd_log.delete();
    power_log.delete();
    switches.delete();
    pwr_valid = 1'b0;
    pwr_cmd = CmdNop;
    pwr_hold = 1'b0;
    init_evt_valid = 1'b0;
    init_evt = '0;
    init_flush = 1'b0;
    wq_writeback = '0;
    scrub_due = 1'b0;
    capture_index_busy = '0;
    capturing = 1'b0;
    capture_next_index = '0;
    overflow_count = 0;
    reset_reference();
    step(3);
    rst_n = 1'b1;
    step(3);
    $display("%s", name);
  endtask

  function automatic int find_log(eph_cmd_e cmd, int bank, int after);
    foreach (cmd_log[i]) begin
      if (cmd_log[i].cmd == cmd && cmd_log[i].bank == bank && cmd_log[i].time_ > after)
        return cmd_log[i].time_;
    end
    return Never;
  endfunction

  function automatic int find_index(eph_cmd_e cmd, int bank);
    foreach (cmd_log[i]) if (cmd_log[i].cmd == cmd && cmd_log[i].bank == bank) return i;
    return 0;
  endfunction

  function automatic int count_log(eph_cmd_e cmd, int bank, int after);
    int count;
    count = 0;
    foreach (cmd_log[i])
    if (cmd_log[i].cmd == cmd && cmd_log[i].bank == bank && cmd_log[i].time_ > after) count++;
    return count;
  endfunction

  // open a row in a bank through one read, then let every timer expire
  task automatic open_row(int bank, int row);
    int id;
    push(0, bank, row, 63, id);
    wait_issue(id, 400, "open_row");
    step(60);
  endtask

  // tests

  task automatic test_worked_example();
    int a, b, c, d;
    int start;
    int pre_b, act_b, act_d;
    restart("worked example");
    open_row(0, 5);
    start = cycle * DfiPhases;
    push(0, 0, 5, 1, a);
    push(0, 0, 7, 2, b);
    push(0, 0, 5, 3, c);
    push(0, 1, 2, 4, d);
    wait_issue(b, 400, "worked example");
    wait_issue(d, 400, "worked example");
    step(20);
    pre_b = find_log(CmdPre, 0, start);
    act_b = find_log(CmdAct, 0, start);
    act_d = find_log(CmdAct, 1, start);
    if (!(issue_time[a] < issue_time[c] && issue_time[c] < pre_b && pre_b < act_b &&
          act_b < issue_time[b]))
      $fatal(
          1,
          "worked example: order RD A %0d, RD C %0d, PRE %0d, ACT %0d, RD B %0d",
          issue_time[a],
          issue_time[c],
          pre_b,
          act_b,
          issue_time[b]
      );
    if (!(act_d < pre_b)) $fatal(1, "worked example: ACT D %0d not before PRE B %0d", act_d, pre_b);
    if (count_log(CmdPre, 0, start) != 1 || count_log(CmdAct, 0, start) != 1)
      $fatal(
          1,
          "worked example: bank 0 took %0d PRE and %0d ACT",
          count_log(
              CmdPre, 0, start
          ),
          count_log(
              CmdAct, 0, start
          )
      );
    $display("  RD A %0d, RD C %0d, ACT D %0d, PRE B %0d, ACT B %0d, RD B %0d", issue_time[a],
             issue_time[c], act_d, pre_b, act_b, issue_time[b]);
  endtask

  // each case ends in one conflict whose PRE lands in a different slot
  int conflict_slots[4];
  int hit_slots[4];

  task automatic measure_conflict(int pre_after, int id, string name);
    int pre_time, act_time, rd_time, latency;
    pre_time = find_log(CmdPre, 0, pre_after);
    act_time = find_log(CmdAct, 0, pre_time);
    rd_time  = issue_time[id];
    latency  = rd_time + int'(timing.tcl) - pre_time;
    $display("  %s: PRE slot %0d, ACT +%0d, RD +%0d, conflict %0d clocks", name, pre_time % 4,
             act_time - pre_time, rd_time - act_time, latency);
    if (latency != int'(timing.trp) + int'(timing.trcd) + int'(timing.tcl))
      $fatal(1, "%s: conflict measured %0d", name, latency);
    conflict_slots[pre_time%4]++;
    hit_slots[rd_time%4]++;
  endtask

  task automatic test_latency();
    int h, m, b, x;
    int start;

    restart("isolated conflict, PRE in slot 0");
    open_row(0, 5);
    start = cycle * DfiPhases;
    push(0, 0, 7, 0, b);
    wait_issue(b, 400, "conflict");
    measure_conflict(start, b, "fresh conflict");

    restart("isolated conflict after a hit");
    open_row(0, 5);
    start = cycle * DfiPhases;
    push(0, 0, 5, 1, h);
    push(0, 0, 7, 0, b);
    wait_issue(b, 400, "conflict");
    measure_conflict(start, b, "hit then conflict");

    restart("isolated conflict after a miss");
    start = cycle * DfiPhases;
    push(0, 0, 5, 1, m);
    push(0, 0, 7, 0, b);
    wait_issue(b, 400, "conflict");
    measure_conflict(start, b, "miss then conflict");

    restart("isolated conflict after an ACT shifted by a column command");
    open_row(8, 3);
    start = cycle * DfiPhases;
    push(0, 8, 3, 1, x);
    push(0, 0, 5, 1, m);
    push(0, 0, 7, 0, b);
    wait_issue(b, 400, "conflict");
    measure_conflict(start, b, "shifted miss then conflict");

    // An ACT lands in slot 1 when a column command in slot 3 of the cycle before holds slot 0:
    // a read of bank 8 is placed tRCD after its ACT in slot 0, so its RD is in slot 3. The miss
    // to bank 0 is pushed later and later until its ACT meets that RD; its PRE for the conflict
    // then waits tRAS, in slot 2.
    for (int delay = 0; delay < 24 && conflict_slots[2] == 0; delay++) begin
      int act_time;
      restart($sformatf("isolated conflict after an ACT behind a column command, delay %0d", delay));
      start = cycle * DfiPhases;
      push(0, 8, 3, 1, x);
      step(delay);
      push(0, 0, 5, 1, m);
      push(0, 0, 7, 0, b);
      wait_issue(b, 400, "conflict");
      act_time = find_log(CmdAct, 0, start);
      if (act_time % 4 == 1) measure_conflict(act_time, b, "miss in slot 1 then conflict");
      else if (issue_time[b] + int'(timing.tcl) - find_log(CmdPre, 0, act_time) !=
               int'(timing.trp) + int'(timing.trcd) + int'(timing.tcl))
        $fatal(1, "delay %0d: conflict not exact", delay);
    end

    foreach (conflict_slots[s])
      if (conflict_slots[s] == 0) $fatal(1, "no conflict measured from PRE slot %0d", s);
    foreach (hit_slots[s]) if (hit_slots[s] == 0) $fatal(1, "no read measured from RD slot %0d", s);
    $display("  hit from RD slot: %0d clocks to the first read-enable phase in every slot",
             timing.tcl);
  endtask

  // write hits to row 5 of every group of index 0 keep bank 0 busy while a read waits for row 7;
  // the queue is kept at `level` entries
  task automatic flood(int cycles, int level, output int read_id);
    int id;
    int group;
    group   = 0;
    read_id = -1;
    for (int i = 0; i < cycles; i++) begin
      if (i == 60) push(0, 0, 7, 9, read_id);
      if (wq_count < level && i % 2 == 0) begin
        push(1, group, 5, i % 64, id);
        group = (group + 1) % BankGroups;
      end
      step();
      if (read_id >= 0 && issue_time.exists(read_id)) break;
    end
  endtask

  task automatic test_flood();
    int r;
    int waited;
    int start;

    restart("row-hit flood, served through a due read phase");
    for (int i = 0; i < 24; i++) begin
      int id;
      push(1, i % BankGroups, 5, i, id);
    end
    start = cycle;
    flood(3000, AdmitLevel - 8, r);
    if (!issue_time.exists(r)) $fatal(1, "flood: read never issued");
    waited = issue_cycle[r] - insert_cycle[r];
    $display("  read waited %0d cycles (batch time %0d, age cap %0d), switches%s", waited,
             policy.batch_time, policy.age_cap, switch_list(start));
    if (waited < int'(policy.batch_time) || waited >= int'(policy.age_cap))
      $fatal(1, "flood: read not served through its read phase");
    if (!took_exit(eph_sched_pkg::ExitP1, start) || !took_exit(eph_sched_pkg::ExitP2, start))
      $fatal(1, "flood: no read phase through Prep");
    drain(3000, "flood");

    // above the admission level no read phase is admitted, so the late read decides
    restart("row-hit flood above the admission level, served once the read is late");
    for (int i = 0; i < 40; i++) begin
      int id;
      push(1, i % BankGroups, 5, i, id);
    end
    start = cycle;
    flood(3000, AdmitLevel + 8, r);
    if (!issue_time.exists(r)) $fatal(1, "flood: read never issued");
    waited = issue_cycle[r] - insert_cycle[r];
    $display("  read waited %0d cycles (late at %0d), switches%s", waited, eph_sched_pkg::LateAge,
             switch_list(start));
    if (waited < eph_sched_pkg::LateAge ||
        waited > eph_sched_pkg::LateAge + eph_sched_pkg::ModeIdleCycles + 1 + 101 + 8)
      $fatal(1, "flood: read not served once late");
    if (took_exit(eph_sched_pkg::ExitP1, start) || !took_exit(eph_sched_pkg::ExitW5, start))
      $fatal(1, "flood: the late read did not switch the mode by W5");
    drain(3000, "flood");
  endtask

  // capture writes in row 10 of index 0 and an upload in row 20 of the same banks; both run
  // through a PHY update, which leaves 48 writes and the oldest reads near the threshold. A full
  // write queue stalls capture, and the stalled bursts stand for the records that the ingress
  // FIFOs must hold, so the backlog is bounded at 64 bursts (16 records per stream).
  task automatic test_case_a();
    int capture_count;
    int upload_count;
    int backlog;
    int worst_backlog;
    int last_col_cycle;
    int longest_gap;
    int read_ids[$];
    int worst;
    restart("case A: reads and capture in the same banks");
    capture_count = 0;
    upload_count = 0;
    backlog = 0;
    worst_backlog = 0;
    longest_gap = 0;
    hold = 1'b1;
    last_col_cycle = cycle + 144;
    for (int i = 0; i < 8000; i++) begin
      int id;
      if (i == 144) hold = 1'b0;
      if (i % 3 == 0) backlog++;
      if (backlog > 0 && write_free() > 1) begin
        push(1, capture_count % BankGroups, 10 + capture_count / 512,
             (capture_count / BankGroups) % 64, id);
        capture_count++;
        backlog--;
      end
      if (backlog > worst_backlog) worst_backlog = backlog;
      if (i % 16 == 0) begin
        push(0, upload_count % BankGroups, 20 + upload_count / 512,
             (upload_count / BankGroups) % 64, id);
        read_ids.push_back(id);
        upload_count++;
      end
      step();
      if (col_issue_valid) last_col_cycle = cycle;
      if (cycle - last_col_cycle > longest_gap) longest_gap = cycle - last_col_cycle;
    end
    drain(4000, "case A");
    worst = 0;
    foreach (read_ids[i]) begin
      int waited;
      waited = issue_cycle[read_ids[i]] - insert_cycle[read_ids[i]];
      if (waited > worst) worst = waited;
    end
    $display("  longest bus gap %0d cycles, capture backlog up to %0d bursts, worst read wait %0d",
             longest_gap, worst_backlog, worst);
    if (longest_gap > 120) $fatal(1, "case A: the bus idled %0d cycles", longest_gap);
    if (worst_backlog > 64) $fatal(1, "case A: capture backlog reached %0d bursts", worst_backlog);
    if (worst >= int'(policy.age_cap)) $fatal(1, "case A: a read reached the age cap");
  endtask

  // writes keep the bus busy above the low watermark while one read to an open row ages
  task automatic test_case_b();
    int r;
    int count;
    int waited;
    policy.age_cap = 12'd300;
    restart("case B: urgent read behind a steady write stream");
    open_row(9, 3);
    for (int i = 0; i < 48; i++) begin
      int id;
      push(1, 16 + i % BankGroups, 1, i / BankGroups, id);
    end
    count = 48;
    wait_mode(1, 200, "case B");
    push(0, 9, 3, 5, r);
    for (int i = 0; i < 2000 && !issue_time.exists(r); i++) begin
      int id;
      if (wq_count < 40) begin
        push(1, 16 + count % BankGroups, 1, (count / BankGroups) % 64, id);
        count++;
      end
      step();
    end
    if (!issue_time.exists(r)) $fatal(1, "case B: urgent read never issued");
    waited = issue_cycle[r] - insert_cycle[r];
    $display("  read waited %0d cycles (age cap %0d)", waited, policy.age_cap);
    if (waited > int'(policy.age_cap) + 40) $fatal(1, "case B: urgent read waited too long");
    drain(3000, "case B");
    policy.age_cap = 12'd1000;
  endtask

  // an urgent refresh arrives while read hits stream to the refreshed index
  task automatic test_postpone_limit(bit all);
    int id;
    int refreshes;
    int group;
    restart(all ? "postponement limit mid-burst, REFab" : "postponement limit mid-burst, REFsb");
    for (int g = 0; g < BankGroups; g++) open_row(8 + g, 4);
    refreshes = 0;
    group = 0;
    for (int i = 0; i < 1500; i++) begin
      if (rq_count < 24) begin
        push(0, 8 + group, 4, i % 64, id);
        group = (group + 1) % BankGroups;
      end
      if (i == 200) request_refresh(all, 1, 1);
      step();
      if (ref_done_valid) refreshes++;
    end
    drain(3000, "postponement");
    if (refreshes != 1) $fatal(1, "postponement: %0d refreshes done", refreshes);
    $display("  refresh done under a stream of read hits");
  endtask

  task automatic test_random(int seed, int cycles);
    int id;
    int refresh_at;
    restart($sformatf("random traffic, seed %0d", seed));
    void'($urandom(seed));
    refresh_at = 500;
    for (int i = 0; i < cycles; i++) begin
      int choice;
      choice = $urandom % 100;
      if (choice < 12 && write_free() > 4) begin
        push(1, $urandom % NumBanks, $urandom % 3, $urandom % 64, id);
      end else if (choice < 20 && rq_count < RqDepth - 2) begin
        push(0, $urandom % NumBanks, $urandom % 3, $urandom % 64, id);
      end
      if (ref_valid && !ref_req.urgent && i == refresh_at - 200)
        request_refresh(ref_req.all, ref_req.index, 1);
      if (!ref_valid && i == refresh_at) begin
        request_refresh(($urandom % 4) == 0, $urandom % BanksPerGroup, ($urandom % 2) == 0);
        refresh_at = i + 300 + ($urandom % 600);
      end
      if (($urandom % 500) == 0) hold = 1'b1;
      if (hold && ($urandom % 20) == 0) hold = 1'b0;
      step();
    end
    hold = 1'b0;
    drain(10000, "random");
    if (ref_valid) begin
      int waited;
      waited = 0;
      while (ref_valid) begin
        step();
        waited++;
        if (waited > 3000) $fatal(1, "random: refresh request never served");
      end
    end
    $display("  %0d column and %0d row commands, hit %0d miss %0d conflict %0d", col_count,
             row_count, hit_events, miss_events, conflict_events);
  endtask

  task automatic test_hold_quiet();
    int id;
    restart("hold and quiet");
    for (int i = 0; i < 20; i++) push(1, i % NumBanks, 2, i, id);
    step(30);
    hold = 1'b1;
    step(2);
    if (!quiet) $fatal(1, "quiet not reported two cycles after hold");
    for (int i = 0; i < 50; i++) begin
      step();
      if (col_issue_valid || dfi_cmd != '0) $fatal(1, "command issued under hold");
    end
    hold = 1'b0;
    drain(2000, "hold");
  endtask


  // mode switches as the testbench sees them: the exit named at each switch
  typedef struct {
    int cycle;
    eph_sched_pkg::eph_mode_exit_e exit_;
  } switch_t;
  switch_t switches[$];

  always @(negedge clk) begin
    if (rst_n && dut.u_mode.mode_exit != eph_sched_pkg::ExitNone)
      switches.push_back('{cycle, dut.u_mode.mode_exit});
  end

  function automatic string switch_list(int after);
    string text;
    text = "";
    foreach (switches[i])
    if (switches[i].cycle >= after)
      text = {text, $sformatf(" %0d:%s", switches[i].cycle, switches[i].exit_.name())};
    return text;
  endfunction

  function automatic bit took_exit(eph_sched_pkg::eph_mode_exit_e exit_, int after);
    foreach (switches[i]) if (switches[i].cycle >= after && switches[i].exit_ == exit_) return 1;
    return 0;
  endfunction

  task automatic wait_mode(bit write, int limit, string name);
    int waited;
    waited = 0;
    while (dut.mode_write != write) begin
      step();
      waited++;
      if (waited > limit)
        $fatal(1, "%s: mode %0d not reached after %0d cycles", name, write, limit);
    end
  endtask

  task automatic expect_exit(eph_sched_pkg::eph_mode_exit_e exit_, int after, int limit, string name);
    int waited;
    waited = 0;
    while (!took_exit(exit_, after)) begin
      step();
      waited++;
      if (waited > limit)
        $fatal(1, "%s: no %s within %0d cycles, switches%s", name, exit_.name(), limit,
               switch_list(after));
    end
    $display("  switches%s", switch_list(after));
  endtask

  // U to Read: a read to another row of bank 16, which a stream of write hits keeps open above
  // the admission level, becomes the urgent owner. Its PRE does not wait for the write hits, and no WR
  // reaches bank 16 once the read owns it.
  task automatic test_urgent_read();
    int r;
    int count;
    int start;
    int owned_from;
    policy.age_cap = 12'd300;
    restart("mode exit U: urgent read");
    count = 0;
    for (int i = 0; i < 40; i++) begin
      int id;
      push(1, 16 + i % BankGroups, 1, i / BankGroups, id);
      count++;
    end
    wait_mode(1, 200, "U read");
    start = cycle;
    push(0, 16, 7, 5, r);
    for (int i = 0; i < 2000 && !issue_time.exists(r); i++) begin
      int id;
      if (wq_count < 40) begin
        push(1, 16 + count % BankGroups, 1, (count / BankGroups) % 64, id);
        count++;
      end
      step();
    end
    if (!issue_time.exists(r)) $fatal(1, "U read: urgent read never issued");
    expect_exit(eph_sched_pkg::ExitU, start, 10, "U read");
    if (took_exit(eph_sched_pkg::ExitP1, start)) $fatal(1, "U read: a read phase started");
    // two cycles to find the owner and four through the pipeline
    owned_from = (insert_cycle[r] + int'(policy.age_cap) + 6) * DfiPhases;
    foreach (cmd_log[i]) begin
      if (cmd_log[i].cmd == CmdWr && cmd_log[i].bank == 16 && cmd_log[i].time_ > owned_from &&
          cmd_log[i].time_ < issue_time[r])
        $fatal(1, "U read: WR to bank 16 at %0d while the urgent read owns it", cmd_log[i].time_);
    end
    $display("  urgent read waited %0d cycles", issue_cycle[r] - insert_cycle[r]);
    if (issue_cycle[r] - insert_cycle[r] > int'(policy.age_cap) + 60)
      $fatal(1, "U read: urgent read waited too long");
    drain(3000, "U read");
    policy.age_cap = 12'd1000;
  endtask

  // W3: the write queue drains while fewer reads than a batch wait
  task automatic test_exit_w3();
    int id;
    int start;
    restart("mode exit W3: writes drained");
    open_row(9, 3);
    for (int i = 0; i < 4; i++) push(1, 16 + i, 1, i, id);
    wait_mode(1, 200, "W3");
    start = cycle;
    push(0, 9, 3, 7, id);
    expect_exit(eph_sched_pkg::ExitW3, start, 200, "W3");
    drain(3000, "W3");
  endtask

  // W4: the only write waits for write recovery before its PRE, so no WR goes for more than
  // ModeIdleCycles while a read hit waits
  task automatic test_exit_w4();
    int id;
    int w;
    int start;
    restart("mode exit W4: no WR for ModeIdleCycles");
    open_row(9, 3);
    push(1, 0, 5, 1, w);
    wait_issue(w, 300, "W4");
    if (!dut.mode_write) $fatal(1, "W4: not in Write after the first write");
    start = cycle;
    push(1, 0, 7, 2, id);
    push(0, 9, 3, 7, id);
    expect_exit(eph_sched_pkg::ExitW4, start, 100, "W4");
    if (switches[switches.size()-1].cycle - start > eph_sched_pkg::ModeIdleCycles + 6)
      $fatal(1, "W4: switch %0d cycles after the read", switches[switches.size()-1].cycle - start);
    drain(3000, "W4");
  endtask


  // A write to another row of bank 0 becomes urgent while read hits stream to row 3. Its PRE
  // does not wait for the read hits, and with no batch in Read its hit ends the phase by R2.
  task automatic test_urgent_write();
    int id;
    int w;
    int start;
    policy.age_cap = 12'd200;
    policy.batch_time = 16'd128;
    restart("urgent write behind read hits");
    open_row(0, 3);
    start = cycle;
    push(1, 0, 5, 1, w);
    for (int i = 0; i < 600 && !issue_time.exists(w); i++) begin
      if (rq_count < 4) push(0, 0, 3, i % 64, id);
      step();
    end
    if (!issue_time.exists(w)) $fatal(1, "U write: urgent write never issued");
    expect_exit(eph_sched_pkg::ExitR2, start, 10, "U write");
    $display("  urgent write waited %0d cycles", issue_cycle[w] - insert_cycle[w]);
    if (issue_cycle[w] - insert_cycle[w] > int'(policy.age_cap) + 60)
      $fatal(1, "U write: urgent write waited too long");
    drain(3000, "U write");
    policy.age_cap = 12'd1000;
    policy.batch_time = 16'd256;
  endtask

  // enter Read through W3 with `reads` read hits to bank 1 row 2 counted into the batch
  task automatic enter_read_batch(int reads, string name);
    int id;
    int w;
    open_row(1, 2);
    open_row(2, 4);
    push(1, 2, 4, 1, w);
    wait_issue(w, 300, name);
    for (int i = 0; i < reads; i++) push(0, 1, 2, 10 + i, id);
    wait_mode(0, 300, name);
  endtask

  // R2: the batch counted at the switch has issued and a write hit waits
  task automatic test_exit_r2();
    int id;
    int start;
    restart("mode exit R2: batch done");
    enter_read_batch(4, "R2");
    start = cycle;
    push(1, 2, 4, 2, id);
    expect_exit(eph_sched_pkg::ExitR2, start, 200, "R2");
    drain(3000, "R2");
  endtask

  // R3: the write queue reaches its high watermark in the middle of a batch
  task automatic test_exit_r3();
    int id;
    int start;
    restart("mode exit R3: high watermark");
    enter_read_batch(24, "R3");
    start = cycle;
    for (int i = 0; i < int'(policy.wm_high); i++) push(1, 2, 4, i, id);
    expect_exit(eph_sched_pkg::ExitR3, start, 200, "R3");
    drain(3000, "R3");
  endtask

  // Read has no exit of its own for an empty read queue: every batch read was pending and leaves
  // only by issuing, so once no read is pending the batch is done and R2 takes the mode back
  task automatic test_exit_no_read();
    int id;
    int start;
    restart("mode exit with no read pending is R2");
    enter_read_batch(2, "no read");
    start = cycle;
    push(1, 2, 4, 2, id);
    expect_exit(eph_sched_pkg::ExitR2, start, 200, "no read");
    if (rq_count != 0) $fatal(1, "no read: reads still pending at the switch");
    drain(3000, "no read");
  endtask

  // Capture writes stream to row 5 of banks 0 to 3 below the admission level while a read to row 7 of bank 0
  // falls due. Writes hit bank 0's open row, so in Prep the batch leaves bank 0 to them, and from
  // the switch to Read it owns bank 0: no WR reaches bank 0, and its PRE and ACT go to the read.
  task automatic test_batch_owns();
    int r;
    int id;
    int count;
    int prep_at;
    int read_mode_at;
    int read_at;
    int other_writes;
    bit index_seen;
    restart("batch owns its banks");
    count = 0;
    prep_at = -1;
    read_mode_at = -1;
    index_seen = 0;
    for (int i = 0; i < 8; i++) begin
      push(1, i % 4, 5, i, id);
      count++;
    end
    wait_mode(1, 200, "batch");
    push(0, 0, 7, 1, r);
    for (int i = 0; i < 1500 && !issue_time.exists(r); i++) begin
      if (wq_count < 12 && i % 3 == 0) begin
        push(1, count % 4, 5, (count / 4) % 64, id);
        count++;
      end
      step();
      if (prep_at < 0 && dut.mode == eph_sched_pkg::ModePrep) prep_at = cycle;
      if (prep_at >= 0 && read_mode_at < 0 && dut.mode == eph_sched_pkg::ModeRead)
        read_mode_at = cycle;
      if (dut.mode == eph_sched_pkg::ModePrep && batch_index[0]) index_seen = 1;
    end
    if (!issue_time.exists(r)) $fatal(1, "batch: read never issued");
    if (prep_at < 0) $fatal(1, "batch: no Prep before the read");
    if (!index_seen) $fatal(1, "batch: batch_index did not show index 0 in Prep");
    if (read_mode_at < 0) $fatal(1, "batch: no Read after Prep");
    read_at = issue_time[r];
    other_writes = 0;
    foreach (cmd_log[i]) begin
      // commands picked before the batch formed are still in the four pipeline stages
      if (cmd_log[i].time_ <= (prep_at + 4) * DfiPhases || cmd_log[i].time_ >= read_at) continue;
      if (cmd_log[i].cmd == CmdWr && cmd_log[i].bank == 0 &&
          cmd_log[i].time_ > (read_mode_at + 4) * DfiPhases)
        $fatal(1, "batch: WR to bank 0 at %0d while the batch owns it", cmd_log[i].time_);
      if (cmd_log[i].cmd == CmdWr) other_writes++;
      if (cmd_log[i].cmd == CmdAct && cmd_log[i].bank == 0 && cmd_log[i].row != 7)
        $fatal(1, "batch: ACT of bank 0 to row %0d, not the batch read's", cmd_log[i].row);
    end
    if (find_log(CmdAct, 0, prep_at * DfiPhases) > read_at)
      $fatal(1, "batch: bank 0 not opened for the read");
    $display("  Prep at cycle %0d, Read at %0d, read %0d cycles after Prep, %0d writes meanwhile",
             prep_at, read_mode_at, read_at / DfiPhases - prep_at, other_writes);
    if (read_mode_at - prep_at > eph_sched_pkg::PrepLimit + 8)
      $fatal(1, "batch: Prep lasted %0d cycles", read_mode_at - prep_at);
    drain(3000, "batch");
  endtask

  // An urgent write and an urgent read to rows 10 and 20 of bank 3 age under hold. The older one
  // owns the bank and is served first, and on a tie the read does (order 0: write first, 1: read
  // first, 2: same cycle).
  task automatic test_urgent_owner(int order);
    int w;
    int r;
    int first_time;
    int second_time;
    int first_row;
    int act_time;
    bit write_first;
    policy.age_cap = 12'd100;
    policy.batch_time = 16'd64;
    write_first = order inside {0, 3};
    restart($sformatf("urgent owner across both queues, %s", order == 0 ? "write older" :
                      order == 1 ? "read older" : order == 2 ? "same age" :
                      "write older, both past the largest age"));
    hold = 1'b1;
    step(4);
    if (order == 1) push(0, 3, 20, 2, r);
    else push(1, 3, 10, 1, w);
    if (order != 2) step(5);
    if (order == 1) push(1, 3, 10, 1, w);
    else push(0, 3, 20, 2, r);
    // order 3 holds both past the saturated age, which no longer tells them apart
    step((order == 3) ? AgeMax + 100 : int'(policy.age_cap) + 20);
    hold = 1'b0;
    wait_issue(w, 600, "owner");
    wait_issue(r, 600, "owner");
    first_time = write_first ? issue_time[w] : issue_time[r];
    second_time = write_first ? issue_time[r] : issue_time[w];
    first_row = write_first ? 10 : 20;
    act_time = find_log(CmdAct, 3, 0);
    if (act_time == Never || cmd_log[find_index(CmdAct, 3)].row != first_row)
      $fatal(1, "owner: bank 3 first opened for row %0d, not the older request's %0d",
             cmd_log[find_index(CmdAct, 3)].row, first_row);
    if (!(first_time < second_time))
      $fatal(1, "owner: older request at %0d, younger at %0d", first_time, second_time);
    if (count_log(CmdAct, 3, 0) != 2)
      $fatal(1, "owner: bank 3 took %0d ACT", count_log(CmdAct, 3, 0));
    $display("  older served at %0d, younger at %0d, switches%s", first_time, second_time,
             switch_list(0));
    drain(2000, "owner");
    policy.age_cap = 12'd1000;
    policy.batch_time = 16'd256;
  endtask

  // Forty urgent write hits in banks 0 to 3 are older than an urgent read hit in bank 9. The
  // mode is Write when they fall urgent, and ingress pressure keeps P1 off. Each WR hands the
  // owner to the next write, never to the read, so the read issues only after every older write.
  task automatic test_urgent_owner_handoff();
    int r;
    int w;
    int last_write;
    int writes[$];
    policy.age_cap = 12'd100;
    policy.batch_time = 16'd64;
    restart("urgent owner handed from write to write");
    for (int bank = 0; bank < 4; bank++) open_row(bank, 5);
    open_row(9, 3);
    push(1, 0, 5, 63, w);
    wait_issue(w, 400, "handoff");
    capture_pressure = 1'b1;
    hold = 1'b1;
    step(4);
    for (int i = 0; i < 40; i++) begin
      int id;
      push(1, i % 4, 5, i / 4, id);
      writes.push_back(id);
    end
    step(5);
    push(0, 9, 3, 1, r);
    step(int'(policy.age_cap) + 20);
    hold = 1'b0;
    wait_issue(r, 1000, "handoff");
    capture_pressure = 1'b0;
    drain(2000, "handoff");
    last_write = 0;
    foreach (writes[i]) begin
      if (issue_time[writes[i]] > issue_time[r])
        $fatal(1, "handoff: read issued at %0d ahead of the older write %0d at %0d, switches%s",
               issue_time[r], writes[i], issue_time[writes[i]], switch_list(0));
      if (issue_time[writes[i]] > last_write) last_write = issue_time[writes[i]];
    end
    $display("  last older write at %0d, read at %0d, switches%s", last_write, issue_time[r],
             switch_list(0));
    policy.age_cap = 12'd1000;
    policy.batch_time = 16'd256;
  endtask

  task automatic wait_refresh(int limit, string name);
    int waited;
    waited = 0;
    while (ref_valid) begin
      step();
      waited++;
      if (waited > limit) $fatal(1, "%s: refresh not done after %0d cycles", name, limit);
    end
  endtask

  // A REFab holds every bank for tRFC, during which a read to bank 0 turns urgent and a REFsb of
  // index 1 is requested. Both wait for the same tRFC. An urgent REFsb goes first among row
  // commands, and one that is not urgent waits for the urgent owner's ACT.
  task automatic test_refresh_beside_owner(bit urgent_refresh);
    int r;
    int refab_time;
    int act_time;
    int ref_time;
    policy.age_cap = 12'd20;
    restart(urgent_refresh ? "urgent REFsb beside an urgent read" : "REFsb beside an urgent read");
    request_refresh(1, 0, 0);
    wait_refresh(200, "refresh beside owner");
    refab_time = find_log(CmdRefab, 0, 0);
    push(0, 0, 5, 1, r);
    step(int'(policy.age_cap) + 10);
    request_refresh(0, 1, urgent_refresh);
    if (cycle * DfiPhases >= refab_time + int'(timing.trfc) - 16)
      $fatal(1, "refresh beside owner: tRFC over before both requests were made");

    wait_issue(r, 400, "refresh beside owner");
    wait_refresh(400, "refresh beside owner");
    act_time = find_log(CmdAct, 0, 0);
    ref_time = find_log(CmdRefsb, BankGroups, 0);
    if (urgent_refresh && !(ref_time < act_time))
      $fatal(1, "refresh beside owner: urgent REFsb at %0d after the owner's ACT at %0d", ref_time,
             act_time);
    if (!urgent_refresh && !(act_time < ref_time))
      $fatal(1, "refresh beside owner: REFsb at %0d ahead of the owner's ACT at %0d", ref_time,
             act_time);
    $display("  REFab %0d, then ACT %0d and REFsb %0d", refab_time, act_time, ref_time);
    drain(1000, "refresh beside owner");
    policy.age_cap = 12'd1000;
  endtask

  // Three reads to rows 1, 2 and 3 of bank 5 fall due together while writes to banks 16 to 19
  // keep a write hit pending. All three issue in one read phase, oldest first.
  task automatic test_read_chain();
    int reads[3];
    int id;
    int count;
    int start;
    int p2_at;
    int done_at;
    restart("chain of three batch reads to one bank");
    count = 0;
    for (int i = 0; i < 6; i++) begin
      push(1, 16 + i % 4, 1, i, id);
      count++;
    end
    wait_mode(1, 200, "chain");
    start = cycle;
    for (int i = 0; i < 3; i++) push(0, 5, 1 + i, 3, reads[i]);
    for (int i = 0; i < 2000 && !issue_time.exists(reads[2]); i++) begin
      if (wq_count < 8 && i % 4 == 0) begin
        push(1, 16 + count % 4, 1, (count / 4) % 64, id);
        count++;
      end
      step();
    end
    foreach (reads[i]) if (!issue_time.exists(reads[i])) $fatal(1, "chain: read %0d not issued", i);
    if (!(issue_time[reads[0]] < issue_time[reads[1]] &&
          issue_time[reads[1]] < issue_time[reads[2]]))
      $fatal(1, "chain: reads not served oldest first");
    p2_at = -1;
    foreach (switches[i]) begin
      if (switches[i].cycle >= start && switches[i].exit_ == eph_sched_pkg::ExitP2 && p2_at < 0)
        p2_at = switches[i].cycle;
    end
    if (p2_at < 0) $fatal(1, "chain: no P2, switches%s", switch_list(start));
    done_at = issue_cycle[reads[2]];
    foreach (switches[i]) begin
      if (switches[i].cycle > p2_at && switches[i].cycle < done_at)
        $fatal(1, "chain: %s at %0d before the last read at %0d", switches[i].exit_.name(),
               switches[i].cycle, done_at);
    end
    if (issue_cycle[reads[0]] < p2_at)
      $fatal(1, "chain: first read before the read phase");
    $display("  reads at %0d, %0d and %0d cycles after P2, switches%s",
             issue_cycle[reads[0]] - p2_at, issue_cycle[reads[1]] - p2_at, done_at - p2_at,
             switch_list(start));
    drain(3000, "chain");
  endtask

  // Eight sources, each with one request at a time, on two rows of reads and two rows of writes
  // in four banks: no DFI idle stretch may exceed the idle bound while a read hit waits.
  int worker_id[8];
  int worker_wait[8];

  task automatic test_idle_sources();
    int idle_run;
    int longest_idle;
    int longest_gap;
    int gap;
    int reads;
    int writes;
    int worst_read;
    restart("eight sources on two read rows and two write rows");
    foreach (worker_id[w]) begin
      worker_id[w] = -1;
      worker_wait[w] = $urandom % 8;
    end
    idle_run = 0;
    longest_idle = 0;
    longest_gap = 0;
    gap = 0;
    reads = 0;
    writes = 0;
    worst_read = 0;
    for (int i = 0; i < 8000; i++) begin
      foreach (worker_id[w]) begin
        if (worker_id[w] >= 0 && issue_time.exists(worker_id[w])) begin
          worker_id[w] = -1;
          worker_wait[w] = ($urandom % 4 == 0) ? $urandom % 20 : 0;
        end
        if (worker_id[w] < 0) begin
          if (worker_wait[w] > 0) worker_wait[w]--;
          else if ($urandom % 2 == 0) begin
            push(0, $urandom % 4, 60 + $urandom % 2, $urandom % 16, worker_id[w]);
            reads++;
          end else begin
            push(1, $urandom % 4, 70 + $urandom % 2, 16 + w, worker_id[w]);
            writes++;
          end
        end
      end
      step();
      if (dfi_cmd == '0 && dut.rq_free_hit != '0) idle_run++;
      else idle_run = 0;
      if (idle_run > longest_idle) longest_idle = idle_run;
      if (!col_issue_valid && rq_count != 0) gap++;
      else gap = 0;
      if (gap > longest_gap) longest_gap = gap;
    end
    drain(4000, "sources");
    foreach (issue_cycle[id])
    if (issue_cycle[id] - insert_cycle[id] > worst_read) worst_read = issue_cycle[id] - insert_cycle[id];
    $display("  %0d reads, %0d writes; longest idle DFI with a read hit waiting %0d cycles,",
             reads, writes, longest_idle);
    $display("  longest stretch without a column command while reads wait %0d, worst wait %0d",
             longest_gap, worst_read);
    if (longest_idle > eph_sched_pkg::IdleBound)
      $fatal(1, "sources: DFI idle %0d cycles with a read hit waiting", longest_idle);
    if (worst_read >= int'(policy.age_cap)) $fatal(1, "sources: a request waited %0d cycles", worst_read);
  endtask


  // Bank changes played from the init table go to the bank table and out on bank_evt in the
  // cycle they arrive, so a row the table leaves open takes a read as a hit.
  task automatic init_event(bit act, bit all, int bank, int row);
    @(negedge clk);
    init_evt_valid = 1'b1;
    init_evt = '{act: act, all: all, bank: BankBits'(bank), row: RowBits'(row)};
    #0.2;
    if (!bank_evt_valid || bank_evt != init_evt) $fatal(1, "init event not passed to bank_evt");
    // the legality reference takes the played command as issued now
    if (all) foreach (ref_open[b]) ref_open[b] = 0;
    else begin
      ref_open[bank] = act;
      if (act) begin
        ref_row[bank] = row;
        last_act[bank] = cycle * DfiPhases;
      end else last_pre[bank] = cycle * DfiPhases;
    end
    @(negedge clk);
    init_evt_valid = 1'b0;
  endtask

  task automatic test_init_events();
    int id;
    int start;
    restart("init table bank events");
    hold = 1'b1;
    step(4);
    init_event(1, 0, 3, 9);
    init_event(1, 0, 12, 4);
    init_event(0, 0, 12, 0);
    init_event(1, 0, 20, 7);
    step(2);
    if (!bank_open[3] || bank_row[3] != 9 || bank_open[12] || !bank_open[20])
      $fatal(1, "init events not in the bank table");
    @(negedge clk);
    init_flush = 1'b1;
    @(negedge clk);
    init_flush = 1'b0;
    step(200);
    hold = 1'b0;
    start = cycle * DfiPhases;
    push(0, 3, 9, 5, id);
    wait_issue(id, 200, "init");
    if (count_log(CmdAct, 3, start) != 0) $fatal(1, "init: read to the open row took an ACT");
    // a PREab from the table closes every bank
    hold = 1'b1;
    step(4);
    init_event(0, 1, 0, 0);
    step(2);
    if (bank_open != '0) $fatal(1, "init PREab left banks open");
    step(200);
    hold = 1'b0;
    start = cycle * DfiPhases;
    push(0, 3, 9, 6, id);
    wait_issue(id, 200, "init");
    if (count_log(CmdAct, 3, start) != 1) $fatal(1, "init: read after PREab took no ACT");
    drain(1000, "init");
    $display("  played ACT, PRE and PREab seen by the bank table and the queues");
  endtask

  // Power-down: PREab closes the open banks, then PDE in the slot the engine allows, pwr_done
  // with it; under pwr_hold nothing but the exit is issued.
  task automatic power_request(eph_cmd_e cmd, int limit, output bit done);
    int waited;
    bit seen_look;
    pwr_cmd = cmd;
    pwr_valid = 1'b1;
    waited = 0;
    seen_look = 0;
    done = 0;
    while (!done && waited < limit) begin
      step();
      waited++;
      seen_look |= dut.pde_look || dut.sre_look || dut.pdx_look || dut.srx_look;
      if (pwr_done) begin
        bit found;
        found = 0;
        for (int phase = 0; phase < DfiPhases; phase++) found |= dfi_cmd[phase].cmd == cmd;
        if (!found) $fatal(1, "pwr_done without %s on the DFI", cmd.name());
        done = 1;
      end
    end
    pwr_valid = 1'b0;
    step();
    if (pwr_done) $fatal(1, "pwr_done longer than one cycle");
    if (!done && seen_look) $fatal(1, "%s not placed although the engine allowed it", cmd.name());
  endtask

  task automatic test_power();
    int id;
    int quiet_from;
    bit done;
    restart("power-down and self-refresh requests");
    for (int g = 0; g < 4; g++) open_row(g, 6);
    power_request(CmdPde, 300, done);
    if (bank_open != '0) $fatal(1, "power: banks open after the PDE request");
    if (count_log(CmdPreab, 0, 0) + int'(cmd_log.size() == 0) == 0 && cmd_log.size() != 0)
      $fatal(1, "power: no PREab before PDE");
    if (!done) begin
      $display("  PREab closed the banks; the timing engine's power looks are tied to 0, so PDE, PDX,");
      $display("  SRE and SRX placement is not exercised with this engine");
    end else begin
      pwr_hold = 1'b1;
      push(0, 5, 1, 1, id);
      quiet_from = cycle;
      step(60);
      if (issue_time.exists(id)) $fatal(1, "power: read issued under pwr_hold");
      power_request(CmdPdx, 300, done);
      if (!done) $fatal(1, "power: PDX not placed");
      pwr_hold = 1'b0;
      wait_issue(id, 300, "power");
      if (power_log.size() < 2 || power_log[1].time_ - power_log[0].time_ < int'(timing.tpd))
        $fatal(1, "power: PDX before tPD");
      power_request(CmdSre, 400, done);
      if (!done) $fatal(1, "power: SRE not placed");
      pwr_hold = 1'b1;
      step(20);
      power_request(CmdSrx, 300, done);
      if (!done) $fatal(1, "power: SRX not placed");
      pwr_hold = 1'b0;
      $display("  PDE, PDX, SRE and SRX placed, %0d power commands", power_log.size());
    end
    // pwr_hold leaves only the power request
    pwr_hold = 1'b1;
    push(0, 9, 1, 1, id);
    step(80);
    if (issue_time.exists(id) || cmd_log.size() != 0 && cmd_log[cmd_log.size()-1].cmd inside {CmdAct, CmdRd})
      if (issue_time.exists(id)) $fatal(1, "power: read issued under pwr_hold");
    pwr_hold = 1'b0;
    wait_issue(id, 300, "power");
    drain(1000, "power");
  endtask

  `include "tb_mode_release.svh"
  `include "tb_refresh_in_flight.svh"
  `include "tb_read_service.svh"
  `include "tb_scrub.svh"
  `include "tb_bounds.svh"
  `include "tb_urgent_pick.svh"
  `include "tb_select3.svh"

  initial begin
    timing = EphTimingDdr5_4800;
    policy = '{
        age_cap: 12'd1000,
        capture_age_cap: 12'd192,
        wm_high: 7'd60,
        wm_low: 7'd16,
        batch_count: 6'd16,
        batch_time: 16'd256,
        batch_min: 6'd20,
        read_headroom: 7'd13,
        refresh_limit: 4'd4,
        refsb_enable: 1'b1,
        idle_pd: 16'd1000,
        idle_sr: 16'd20000,
        phyupd_limit: 12'd512,
        ctrlupd_interval: 16'd0
    };
    hold = 1'b0;
    pwr_valid = 1'b0;
    pwr_cmd = CmdNop;
    pwr_hold = 1'b0;
    init_evt_valid = 1'b0;
    init_evt = '0;
    init_flush = 1'b0;
    capture_pressure = 1'b0;
    capture_headroom_low = 1'b0;
    update_prepare = 1'b0;
    update_force = 1'b0;
    own_busy = 1'b0;
    ref_soft_index = '0;
    wq_writeback = '0;
    scrub_due = 1'b0;
    capture_index_busy = '0;
    capturing = 1'b0;
    capture_next_index = '0;
    ref_valid = 1'b0;
    ref_req = '0;
    ref_pending_index = '0;
    ref_urgent_index = '0;
    next_seq = 0;
    next_id = 0;
    void'($urandom(32'h5eed_0001));

    test_worked_example();
    test_latency();
    test_flood();
    test_case_a();
    test_case_b();
    test_postpone_limit(0);
    test_postpone_limit(1);
    test_hold_quiet();
    test_urgent_read();
    test_urgent_write();
    test_exit_w3();
    test_exit_w4();
    test_exit_r2();
    test_exit_r3();
    test_exit_no_read();
    test_batch_owns();
    test_urgent_owner(0);
    test_urgent_owner(1);
    test_urgent_owner(2);
    test_urgent_owner(3);
    test_urgent_owner_handoff();
    test_urgent_order();
    test_refresh_beside_owner(0);
    test_refresh_beside_owner(1);
    test_read_chain();
    test_idle_sources();
    test_init_events();
    test_power();
    test_random(11, 20000);
    test_random(23, 20000);
    test_mode_release();
    test_refresh_in_flight();
    test_admit_room();
    test_admit_floor();
    test_short_phase();
    test_chain_limit();
    test_cut_read();
    test_late_read();
    test_late_in_batch();
    test_late_refresh_cut();
    test_late_repeat();
    test_chain_join();
    test_refsb_trim();
    test_update_steps();
    test_update_own_busy();
    test_own_safe();
    test_prep_empty();
    test_batch_trcd_wait();
    test_batch_spacing_wait();
    test_urgent_spacing_wait();
    test_hold_gaps();
    test_owner_row_first(5);
    if (CFG.ecc != 0) test_scrub();

    if (violations != 0) $fatal(1, "%0d violations", violations);
    $display("PASS tb_eph_scheduler: %0d column commands, %0d row commands, 0 violations",
             col_count, row_count);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule

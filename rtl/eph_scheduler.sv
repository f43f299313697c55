module eph_scheduler
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqDepth = CFG.wq_depth,
    localparam int RqDepth = eph_rq_entries(CFG),
    localparam int WqIndexWidth = $clog2(CFG.wq_depth),
    localparam int RqIndexWidth = $clog2(RqDepth),
    localparam int RqCountWidth = $clog2(CFG.rq_depth) + 1
) (
    input logic clk,
    input logic rst_n,
    input eph_timing_t timing,
    // the first cycle of an applied set whose spacings changed
    input logic timing_new,
    input eph_policy_t policy,
    input logic hold,
    output logic quiet,

    input logic [WqDepth-1:0] wq_pending,
    input eph_dram_addr_t [WqDepth-1:0] wq_addr,
    input logic [WqDepth-1:0] wq_row_hit,
    input logic [WqDepth-1:0][WqDepth-1:0] wq_older,
    input logic [WqDepth-1:0] wq_urgent,
    input logic [WqDepth-1:0] wq_capture_old,
    input logic [WqDepth-1:0][CFG.age_width-1:0] wq_age,
    input logic [WqIndexWidth:0] wq_count,

    input logic [RqDepth-1:0] rq_pending,
    input logic [RqDepth-1:0] rq_blocked,
    input eph_dram_addr_t [RqDepth-1:0] rq_addr,
    input logic [RqDepth-1:0] rq_row_hit,
    input logic [RqDepth-1:0][RqDepth-1:0] rq_older,
    input logic [RqDepth-1:0] rq_urgent,
    input logic [RqDepth-1:0] rq_due,
    input logic [RqDepth-1:0][CFG.age_width-1:0] rq_age,
    input logic [RqCountWidth-1:0] rq_count,

    // scrub read and write-back, used on the ECC build only
    input logic [WqDepth-1:0] wq_writeback,
    input logic scrub_due,
    input logic [BanksPerGroup-1:0] capture_index_busy,
    input logic capturing,
    input logic [BankIndexBits-1:0] capture_next_index,

    // mode machine
    input logic capture_pressure,
    input logic capture_headroom_low,
    input logic update_prepare,
    input logic update_force,
    output logic update_drained,
    output logic read_phase_start,
    output logic read_phase,
    output logic [BanksPerGroup-1:0] batch_index,
    output logic [BanksPerGroup-1:0] due_index,
    output logic [BanksPerGroup-1:0] read_index,
    output logic own_room_phase,
    output logic own_room_idle,
    output logic own_safe,
    input logic own_busy,
    output logic read_waiting,
    output logic read_near_late,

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
    input logic [BanksPerGroup-1:0] ref_soft_index,
    output logic [BanksPerGroup-1:0] index_busy,
    output logic queues_empty,

    // power requests, a level held until pwr_done; pwr_hold leaves only them
    input logic pwr_valid,
    input eph_cmd_e pwr_cmd,
    input logic pwr_hold,
    output logic pwr_done,

    // bank changes played from the init table, and the timer flush at its end
    input logic init_evt_valid,
    input eph_bank_evt_t init_evt,
    input logic init_flush,

    output eph_dfi_cmd_t [DfiPhases-1:0] dfi_cmd,
    output eph_sched_evt_t evt
);

  eph_mode_e mode;
  logic mode_write;
  logic switch_ok;
  logic batch_form;
  logic join_form;
  logic batch_drop;
  logic [RqCountWidth-1:0] batch_size;
  logic scrub_phase;
  logic scrub_wanted;
  logic read_cut;
  logic read_late;
  logic batch_late;
  logic [RqCountWidth-1:0] eligible_count;
  logic [RqCountWidth-1:0] read_fit;
  logic [RqCountWidth-1:0] update_fit;
  logic ref_due_hold;
  logic [5:0] floor_cost;
  logic update_open;
  // the exit taken at each switch, read by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  eph_mode_exit_e mode_exit;
  logic [1:0] update_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // timing engine
  logic [NumBanks-1:0] act_look;
  logic [NumBanks-1:0] pre_look;
  logic [NumBanks-1:0] rd_look;
  logic [NumBanks-1:0] wr_look;
  // the column readiness comes from rd_look and wr_look
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0] trcd_look;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BanksPerGroup-1:0] refsb_look;
  logic refab_look;
  logic preab_look;
  logic pde_look;
  logic sre_look;
  logic pdx_look;
  logic srx_look;
  logic engine_col_valid;
  logic engine_col_write;
  logic [BankBits-1:0] engine_col_bank;
  logic engine_row_valid;
  eph_cmd_e engine_row_cmd;
  logic [BankBits-1:0] engine_row_bank;
  logic col_ok;
  logic [1:0] col_slot;
  logic row_ok;
  logic [1:0] row_slot;
  logic engine_retiming;
  logic s3_row_first;

  eph_timing_engine #(
      .CFG(CFG),
      .LookCycles(4)
  ) u_timing_engine (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .timing_new(timing_new),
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
      .col_write(engine_col_write),
      .col_bank(engine_col_bank),
      .row_valid(engine_row_valid),
      .row_cmd(engine_row_cmd),
      .row_bank(engine_row_bank),
      .row_first(s3_row_first),
      .retiming(engine_retiming),
      .col_ok(col_ok),
      .col_slot(col_slot),
      .row_ok(row_ok),
      .row_slot(row_slot)
  );

  // ready stage
  logic [WqDepth-1:0] r_wq_col;
  logic [WqDepth-1:0][1:0] r_wq_col_class;
  logic [WqDepth-1:0] r_wq_row;
  logic [WqDepth-1:0][1:0] r_wq_row_class;
  logic [RqDepth-1:0] r_rq_col;
  logic [RqDepth-1:0][1:0] r_rq_col_class;
  logic [RqDepth-1:0] r_rq_row;
  logic [RqDepth-1:0][1:0] r_rq_row_class;
  eph_row_pick_t r_ref;
  eph_row_pick_t r_pwr;
  logic write_hit;
  logic write_any;
  logic [WqIndexWidth:0] write_count;
  logic read_hit;
  logic read_any;
  logic host_hit;
  logic host_any;
  logic read_due;
  logic [RqCountWidth-1:0] read_count;
  logic batch_any;
  logic batch_all_hit;
  logic owner_valid;
  logic owner_read;
  logic owner_hit;
  logic [WqDepth-1:0] wq_timed_hit;
  logic [RqDepth-1:0] rq_timed_hit;
  logic batch_row_wait;
  logic [EntryBits-1:0] owner_entry;
  logic [BankBits-1:0] owner_bank;

  eph_sched_candidates #(
      .CFG(CFG)
  ) u_candidates (
      .clk(clk),
      .rst_n(rst_n),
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
      .mode(mode),
      .batch_form(batch_form),
      .join_form(join_form),
      .batch_drop(batch_drop),
      .batch_size(batch_size),
      .scrub_phase(scrub_phase),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_look(act_look),
      .pre_look(pre_look),
      .rd_look(rd_look),
      .wr_look(wr_look),
      .refsb_look(refsb_look),
      .refab_look(refab_look),
      .preab_look(preab_look),
      .pde_look(pde_look),
      .sre_look(sre_look),
      .pdx_look(pdx_look),
      .srx_look(srx_look),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_done_valid(ref_done_valid),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .ref_soft_index(ref_soft_index),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .pwr_hold(pwr_hold),
      .pwr_done(pwr_done),
      .wq_col(r_wq_col),
      .wq_col_class(r_wq_col_class),
      .wq_row(r_wq_row),
      .wq_row_class(r_wq_row_class),
      .rq_col(r_rq_col),
      .rq_col_class(r_rq_col_class),
      .rq_row(r_rq_row),
      .rq_row_class(r_rq_row_class),
      .ref_pick(r_ref),
      .pwr_pick(r_pwr),
      .write_hit(write_hit),
      .write_any(write_any),
      .write_count(write_count),
      .read_hit(read_hit),
      .read_any(read_any),
      .host_hit(host_hit),
      .host_any(host_any),
      .read_due(read_due),
      .read_count(read_count),
      .scrub_wanted(scrub_wanted),
      .batch_any(batch_any),
      .batch_all_hit(batch_all_hit),
      .owner_valid(owner_valid),
      .owner_read(owner_read),
      .owner_hit(owner_hit),
      .batch_index(batch_index),
      .index_busy(index_busy),
      .read_cut(read_cut),
      .read_late(read_late),
      .read_near_late(read_near_late),
      .batch_late(batch_late),
      .eligible_count(eligible_count),
      .due_index(due_index),
      .read_index(read_index),
      .ref_due_hold(ref_due_hold),
      .floor_cost(floor_cost),
      .queues_empty(queues_empty),
      .wq_timed_hit(wq_timed_hit),
      .rq_timed_hit(rq_timed_hit),
      .batch_row_wait(batch_row_wait),
      .owner_entry(owner_entry),
      .owner_bank(owner_bank)
  );

  // the scrub read is not a waiting read for refresh or the fill
  assign read_waiting = host_any;
  assign read_phase = mode != ModeWrite;

  eph_sched_admit #(
      .CFG(CFG)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .write_count(write_count),
      .floor_cost(floor_cost),
      .mode(mode),
      .capture_pressure(capture_pressure),
      .headroom_low(capture_headroom_low),
      .update_prepare(update_prepare),
      .update_open(update_open),
      .due_index(due_index),
      .capture_next_index(capture_next_index),
      .rq_pending(rq_pending),
      .rq_blocked(rq_blocked),
      .rq_age(rq_age),
      .read_fit(read_fit),
      .update_fit(update_fit),
      .own_room_phase(own_room_phase),
      .own_room_idle(own_room_idle),
      .own_safe(own_safe)
  );

  eph_sched_mode #(
      .CFG(CFG)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .hold(hold || pwr_hold),
      .write_hit(write_hit),
      .write_any(write_any),
      .write_count(write_count),
      .read_hit(read_hit),
      .read_any(read_any),
      .host_hit(host_hit),
      .host_any(host_any),
      .read_due(read_due),
      .read_count(read_count),
      .scrub_wanted(scrub_wanted),
      .batch_any(batch_any),
      .batch_all_hit(batch_all_hit),
      .owner_valid(owner_valid),
      .owner_read(owner_read),
      .owner_hit(owner_hit),
      .capture_pressure(capture_pressure),
      .update_prepare(update_prepare),
      .read_cut(read_cut),
      .read_late(read_late),
      .batch_late(batch_late),
      .eligible_count(eligible_count),
      .read_fit(read_fit),
      .update_fit(update_fit),
      .headroom_low(capture_headroom_low),
      .ref_due_hold(ref_due_hold),
      .update_force(update_force),
      .own_busy(own_busy),
      .col_issue_valid(col_issue_valid),
      .col_issue_write(col_issue.write),
      .mode(mode),
      .mode_write(mode_write),
      .switch_ok(switch_ok),
      .batch_form(batch_form),
      .join_form(join_form),
      .batch_drop(batch_drop),
      .batch_size(batch_size),
      .read_phase_start(read_phase_start),
      .update_drained(update_drained),
      .update_open(update_open),
      .update_step(update_step),
      .mode_exit(mode_exit),
      .scrub_phase(scrub_phase)
  );

  // select 1 and 2
  eph_col_pick_t s3_col;
  eph_row_pick_t s3_row;
  eph_col_pick_t dfi_col;
  eph_row_pick_t dfi_row;

  eph_sched_pick #(
      .CFG(CFG)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .hold(hold),
      .retiming(engine_retiming),
      .mode_write(mode_write),
      .owner_valid(owner_valid),
      .owner_read(owner_read),
      .owner_entry(owner_entry),
      .owner_bank(owner_bank),
      .wq_col(r_wq_col),
      .wq_col_class(r_wq_col_class),
      .wq_row(r_wq_row),
      .wq_row_class(r_wq_row_class),
      .rq_col(r_rq_col),
      .rq_col_class(r_rq_col_class),
      .rq_row(r_rq_row),
      .rq_row_class(r_rq_row_class),
      .ref_pick(r_ref),
      .pwr_pick(r_pwr),
      .wq_addr(wq_addr),
      .wq_older(wq_older),
      .rq_addr(rq_addr),
      .rq_older(rq_older),
      .bank_open(bank_open),
      .dfi_col(dfi_col),
      .dfi_row(dfi_row),
      .dfi_cmd(dfi_cmd),
      .s3_col(s3_col),
      .s3_row(s3_row),
      .s3_row_first(s3_row_first)
  );

  // select 3 and the DFI outputs
  eph_sched_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .hold(hold),
      .pwr_hold(pwr_hold),
      .s3_col(s3_col),
      .s3_row(s3_row),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .init_evt_valid(init_evt_valid),
      .init_evt(init_evt),
      .engine_col_valid(engine_col_valid),
      .engine_col_write(engine_col_write),
      .engine_col_bank(engine_col_bank),
      .engine_row_valid(engine_row_valid),
      .engine_row_cmd(engine_row_cmd),
      .engine_row_bank(engine_row_bank),
      .col_ok(col_ok),
      .col_slot(col_slot),
      .row_ok(row_ok),
      .row_slot(row_slot),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .ref_done_valid(ref_done_valid),
      .ref_done(ref_done),
      .pwr_done(pwr_done),
      .quiet(quiet),
      .dfi_cmd(dfi_cmd),
      .evt(evt),
      .dfi_col(dfi_col),
      .dfi_row(dfi_row)
  );

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Bounds. Neither is claimed while the scheduler is held, a power state is requested or
  // held, an update is prepared (from its request on) or a refresh holds a new phase. The idle
  // bound is not claimed either while a batch read waits for its row, which lasts until it is a
  // ready hit with its RD's timers met (tRCD and the column spacings), nor while the urgent owner
  // holds the mode with its timers unmet and no other request of the mode could issue.
  // A ready hit counts once its bank index has no refresh request and its column timers are met.
  localparam logic [RqDepth-1:0] Scrub = (CFG.ecc != 0) ? {1'b1, (RqDepth - 1)'(0)} : '0;

  logic dfi_idle;
  logic [WqDepth-1:0] wq_free_hit;
  logic [RqDepth-1:0] rq_free_hit;
  logic bus_free;
  logic hit_waits;
  logic owner_holds;
  logic owner_waits;
  logic owner_issued;
  logic owner_same;
  logic [EntryBits+1:0] owner_last;
  int unsigned idle_run;
  int unsigned refresh_recent;
  int unsigned urgent_run;
  logic mode_prev;
  logic column_seen;
  int unsigned switch_age;

  always_comb begin
    dfi_idle = 1'b1;
    for (int phase = 0; phase < DfiPhases; phase++) dfi_idle &= dfi_cmd[phase].cmd == CmdNop;
    for (int entry = 0; entry < WqDepth; entry++) begin
      wq_free_hit[entry] = wq_timed_hit[entry] && !ref_pending_index[wq_addr[entry].bank];
    end
    // In Write the scrub read's hit switches the mode only through W3 or its own phase, so a
    // stalled write phase may leave it waiting.
    for (int entry = 0; entry < RqDepth; entry++) begin
      rq_free_hit[entry] = rq_timed_hit[entry] && !ref_pending_index[rq_addr[entry].bank] &&
          !(mode_write && Scrub[entry]);
    end
    // A switch's target hit can be closed by a refresh before the phase's first column command;
    // the phase then cannot end before that command, which waits for the refresh (tRFCsb or
    // tRFC). The refresh holds the bus there.
    bus_free = !hold && !pwr_hold && !pwr_valid && !update_prepare &&
        !(!switch_ok && (ref_valid || refresh_recent != 0));

    // the urgent owner, a ready hit of the current mode with its timers met
    owner_waits = bus_free && owner_valid && owner_read != mode_write &&
        (owner_read ? rq_free_hit[owner_entry[RqIndexWidth-1:0]] :
                      wq_free_hit[owner_entry[WqIndexWidth-1:0]]);

    // An owner that is a ready hit of the current mode keeps the mode, as in the mode machine,
    // so hits of the other queue cannot issue while it waits for its column spacing.
    owner_holds = owner_valid && owner_hit && owner_read != mode_write && !owner_waits &&
        (mode_write ? wq_free_hit == '0 : rq_free_hit == '0);
    hit_waits = bus_free && (wq_free_hit != '0 || rq_free_hit != '0) && !batch_row_wait &&
        !owner_holds;
    owner_issued = col_issue_valid && col_issue.write == !owner_read &&
        col_issue.entry == owner_entry;
    owner_same = owner_last == {owner_valid, owner_read, owner_entry};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run <= 0;
      refresh_recent <= 0;
      urgent_run <= 0;
      owner_last <= '0;
      mode_prev <= 1'b0;
      column_seen <= 1'b1;
      switch_age <= ModeIdleCycles;
    end else begin
      idle_run <= (dfi_idle && hit_waits) ? idle_run + 1 : 0;
      // cycles of tRFC after a refresh, plus the ACT and column command behind it
      if (ref_done_valid) refresh_recent <= (int'(timing.trfc) + int'(timing.trcd)) / DfiPhases + 8;
      else if (refresh_recent != 0) refresh_recent <= refresh_recent - 1;
      // the run restarts when the owner changes
      if (!owner_waits || owner_issued) urgent_run <= 0;
      else urgent_run <= owner_same ? urgent_run + 1 : 1;
      owner_last <= {owner_valid, owner_read, owner_entry};
      mode_prev <= mode_write;
      if (mode_write != mode_prev) column_seen <= col_issue_valid;
      else if (col_issue_valid) column_seen <= 1'b1;
      if (mode_write != mode_prev) switch_age <= 0;
      else if (switch_age < ModeIdleCycles) switch_age <= switch_age + 1;
    end
  end

  // +sched_trace_from=N and +sched_trace_to=M list the scheduler's cycles in that window
  longint trace_cycle;
  longint trace_from;
  longint trace_to;
  initial begin
    trace_from = 0;
    trace_to = 0;
    void'($value$plusargs("sched_trace_from=%d", trace_from));
    void'($value$plusargs("sched_trace_to=%d", trace_to));
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_cycle <= 0;
    end else begin
      trace_cycle <= trace_cycle + 1;
      if (trace_cycle >= trace_from && trace_cycle < trace_to) begin
        string line;
        line = "";
        for (int phase = 0; phase < DfiPhases; phase++) begin
          if (dfi_cmd[phase].cmd != CmdNop) begin
            line = {line, $sformatf(" %0d:%s b%0d", phase, dfi_cmd[phase].cmd.name(),
                                    {dfi_cmd[phase].bank, dfi_cmd[phase].bg})};
          end
        end
        $display("sched %0d %s%s ok %0d wq %0d rq %0d owner %0d/%0d batch %h open %h idle %0d urg %0d s3 %0d/%0d%s",
                 trace_cycle, mode.name(), mode_exit == ExitNone ? "" : {" ", mode_exit.name()},
                 switch_ok, wq_count, rq_count, owner_valid, owner_read, batch_index, bank_open,
                 idle_run, urgent_run, s3_col.valid, s3_row.valid, line);
      end
    end
  end

  // the DFI carries no command for more than IdleBound cycles while a ready hit with its timers
  // met waits
  eph_sched_idle_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) idle_run <= IdleBound);

  // the urgent owner, once a ready hit of the current mode with its timers met, issues within
  // UrgentBound cycles
  eph_sched_urgent_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) urgent_run <= UrgentBound);

  // no two mode switches within ModeIdleCycles cycles without a column command between them
  eph_sched_no_thrash :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_write != mode_prev |-> column_seen || switch_age >= ModeIdleCycles);
`endif

endmodule

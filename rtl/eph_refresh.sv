module eph_refresh
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    // sizes are fixed by the DDR5 geometry here
    /* verilator lint_off UNUSEDPARAM */
    parameter eph_cfg_t CFG = EphCfgDefault
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input eph_timing_t timing,
    input eph_policy_t policy,
    input logic enable,
    input logic capturing,
    input logic [BanksPerGroup-1:0] capture_index_busy,
    input logic [BankIndexBits-1:0] capture_next_index,
    input logic queues_empty,

    // read phases and update preparation
    input logic read_phase_start,
    input logic read_phase,
    input logic read_waiting,
    input logic read_near_late,
    input logic [BanksPerGroup-1:0] batch_index,
    input logic [BanksPerGroup-1:0] due_index,
    input logic [BanksPerGroup-1:0] read_index,
    input logic own_room_phase,
    input logic own_room_idle,
    input logic own_safe,
    output logic own_busy,
    input logic update_prepare,

    // power states
    input  logic bus_idle,
    input  logic power_hold,
    input  logic pay_only,
    input  logic self_refresh,
    output logic owed,
    output logic owed_q,
    output logic settled,
    output logic at_limit,

    // request to the scheduler
    output logic ref_valid,
    output eph_ref_req_t ref_req,
    input logic ref_done_valid,
    // the echo's urgent bit is not needed to match it
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_ref_req_t ref_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [BanksPerGroup-1:0] ref_pending_index,
    output logic [BanksPerGroup-1:0] ref_urgent_index,
    output logic [BanksPerGroup-1:0] ref_soft_index,
    // the scheduler's own command slots, seen only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_dfi_cmd_t [DfiPhases-1:0] sched_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [7:0] max_postpone
);

  localparam int Indices = BanksPerGroup;
  localparam int DebtWidth = 8;
  localparam int ClockWidth = 17;
  localparam logic signed [DebtWidth-1:0] DebtMax = 8'sd127;

  // only the refresh fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  eph_timing_t timing_unused;
  eph_policy_t policy_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign timing_unused = timing;
  assign policy_unused = policy;

  logic [ClockWidth-1:0] interval_clocks;
  logic [ClockWidth-1:0] clocks_next;
  logic [15:0] interval_trefi;
  logic [15:0] interval_end;
  logic tick;
  logic debt_positive;
  logic signed [DebtWidth-1:0] debt;
  logic signed [DebtWidth-1:0] limit;
  logic [Indices-1:0] round_done;
  logic [Indices-1:0] round_after;
  logic [Indices-1:0] capture_busy_q;
  logic [BankIndexBits-1:0] next_q;
  logic [BankIndexBits-1:0] next_last;
  logic [Indices-1:0] left_q;
  logic empty_q;
  logic capturing_q;
  logic own_phase;
  logic ref_limit;
  logic force_near;
  eph_own_state_e own_state;

  logic done_match;
  logic [Indices-1:0] done_mask;
  logic paid;
  logic subbank_mode;
  logic use_subbank;
  logic may_pull_in;
  logic idle;
  logic round_open;
  logic [Indices-1:0] avoid_mask;
  logic [Indices-1:0] free_mask;
  logic [Indices-1:0] left_free;
  logic [Indices-1:0] ahead_free;
  logic own_left;
  logic own_now;
  logic own_early;
  logic own_window;
  logic own_force;
  logic take_own;
  logic own_forced;
  logic limit_other;
  logic [Indices-1:0] own_mask;
  logic [Indices-1:0] limit_mask;
  logic [Indices-1:0] pick_mask;
  logic [BankIndexBits-1:0] pick_index;
  logic pick_found;
  logic request;
  logic raise;
  eph_ref_req_t request_next;

  function automatic logic [Indices-1:0] index_mask(input logic all,
                                                    input logic [BankIndexBits-1:0] index);
    logic [Indices-1:0] mask;
    mask = '0;
    mask[index] = 1'b1;
    return all ? '1 : mask;
  endfunction

  // capture state is one cycle old here, which only steers the index choice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_busy_q <= '0;
      next_q <= '0;
      next_last <= '0;
      empty_q <= 1'b0;
      capturing_q <= 1'b0;
      own_phase <= 1'b0;
    end else begin
      capture_busy_q <= capture_index_busy;
      next_q <= capture_next_index;
      next_last <= next_q;
      empty_q <= queues_empty;
      capturing_q <= capturing;
      // the P1 pulse is a cycle old and the batch's indices show a cycle later
      own_phase <= read_phase_start && own_room_phase;
    end
  end

  // indices capture has left and that still wait for their refresh of this round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (!enable || self_refresh || !capturing_q) begin
      left_q <= '0;
    end else begin
      left_q <= (left_q | ((next_q != next_last) ? index_mask(1'b0, next_last) : '0)) &
          ~(done_match ? done_mask : '0) & ~index_mask(1'b0, next_q);
    end
  end

  // tREFI in DRAM clocks, four per cycle. The interval running when LOAD_TIMING raises tREFI still
  // ends at the old value, as in the device's account. A count at or above a lowered tREFI gives
  // one tick and starts again from zero.
  assign interval_end = (timing.trefi < interval_trefi) ? timing.trefi : interval_trefi;
  assign clocks_next = interval_clocks + ClockWidth'(DfiPhases);
  assign tick = enable && !self_refresh && (clocks_next >= ClockWidth'(interval_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_clocks <= '0;
      interval_trefi <= '1;
    end else if (!enable || self_refresh) begin
      interval_clocks <= '0;
      interval_trefi <= timing.trefi;
    end else if (tick) begin
      interval_clocks <= (interval_clocks >= ClockWidth'(interval_end)) ? '0 :
          clocks_next - ClockWidth'(interval_end);
      interval_trefi <= timing.trefi;
    end else begin
      interval_clocks <= clocks_next;
    end
  end

  // within ForceLead cycles of the next tick, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_near <= 1'b0;
    end else begin
      force_near <= enable && !self_refresh && !tick &&
          ((ClockWidth + 1)'(clocks_next) + (ClockWidth + 1)'(DfiPhases * ForceLead) >=
           (ClockWidth + 1)'(interval_end));
    end
  end

  // payment: a REFab or the REFsb that closes a round
  assign done_match = ref_valid && ref_done_valid;
  assign done_mask = index_mask(ref_done.all, ref_done.index);
  assign round_after = round_done | done_mask;
  assign paid = done_match && (ref_done.all || (round_after == '1));

  assign subbank_mode = timing.fgr_mode && policy.refsb_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt <= '0;
      round_done <= '0;
      max_postpone <= '0;
    end else if (!enable || self_refresh) begin
      debt <= '0;
      round_done <= '0;
    end else begin
      if (tick && !paid && (debt != DebtMax)) begin
        debt <= debt + 8'sd1;
      end else if (paid && !tick) begin
        debt <= debt - 8'sd1;
      end
      if (!subbank_mode || paid) begin
        round_done <= '0;
      end else if (done_match) begin
        round_done <= round_after;
      end
      if ((debt > 0) && (8'(debt) > max_postpone)) begin
        max_postpone <= 8'(debt);
      end
    end
  end

  // The register unit's refusal sits on the APB access path, so it takes owed from a flop that
  // follows the debt's next value. The power state masks the first self-refresh cycle, in which
  // a round that fell due during the entry is still counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_positive <= 1'b0;
    end else if (!enable || self_refresh) begin
      debt_positive <= 1'b0;
    end else if (tick && !paid && (debt != DebtMax)) begin
      debt_positive <= debt >= 0;
    end else if (paid && !tick) begin
      debt_positive <= debt > 8'sd1;
    end
  end

  assign owed_q = debt_positive && !self_refresh;

  // request choice
  assign limit = DebtWidth'({1'b0, policy.refresh_limit});
  assign at_limit = debt >= limit;
  assign may_pull_in = debt > -limit;
  assign owed = debt > 0;
  // an accepted AXI request stops the pull-in before its queue entry shows
  assign idle = empty_q && !capturing_q && bus_idle;
  assign round_open = round_done != '0;
  assign use_subbank = subbank_mode && (round_open || capturing_q);

  // Capture's queued writes, the index it writes next and the indices of batch and due reads
  // are avoided, and while an update is prepared every index with a read. The index capture has
  // just left goes first, and the one after its current index next, so that index is refreshed
  // before capture gets there. The reads are checked only when a request is raised, because a
  // held request whose ACT mask blocks a read would otherwise never go.
  assign avoid_mask = capture_busy_q | batch_index | due_index |
      (update_prepare ? read_index : '0) | (capturing_q ? index_mask(1'b0, next_q) : '0);
  assign free_mask = ~round_done & ~avoid_mask;
  assign left_free = free_mask & left_q;
  assign ahead_free = free_mask & index_mask(1'b0, next_q + 1'b1);

  // An owed round that lacks only capture's own index would otherwise wait for the dwell
  // boundary. Early takes it urgent beside a read phase whose room covers both, which stops
  // capture writes anyway, or alone while no read waits, never for an index of the batch nor
  // while an update is prepared. Window adds the first safe moment from limit - 1, and at the
  // limit also in an update's first Drain cycles, where the update waits for it. Forced takes it
  // at once, ForceLead cycles before the tick that would take the debt past the limit.
  // own_safe is registered, so a phase decided in its cycle is not yet seen. Window therefore
  // claims first, holding admission through own_busy, and requests a cycle later only if the
  // mode is still Write and no update has begun its preparation below the limit meanwhile.
  assign own_left = capturing_q && (~round_done == index_mask(1'b0, next_q));
  assign own_now = own_phase || (!read_waiting && own_room_idle);
  assign own_early = own_now && !update_prepare;
  assign own_window = own_safe && (!update_prepare || at_limit);
  assign own_force = at_limit && force_near && capturing_q;

  always_comb begin
    take_own = 1'b0;
    if (own_left && owed) begin
      unique case (own_state)
        OwnEarly: take_own = own_early;
        OwnWindow: take_own = own_early;
        OwnClaim: take_own = !read_phase && (!update_prepare || at_limit);
        OwnForced: take_own = 1'b1;
        default: take_own = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_state <= OwnWait;
    end else if (own_state == OwnBusy) begin
      if (done_match || !ref_valid) own_state <= OwnWait;
    end else if (raise && take_own) begin
      own_state <= OwnBusy;
    end else if (own_force) begin
      own_state <= OwnForced;
    end else if (!own_left || !owed || !enable || self_refresh) begin
      own_state <= OwnWait;
    end else if (own_state == OwnWindow && own_window) begin
      own_state <= OwnClaim;
    end else if (debt >= limit - 8'sd1) begin
      own_state <= OwnWindow;
    end else begin
      own_state <= OwnEarly;
    end
  end

  assign own_busy = own_state inside {OwnClaim, OwnBusy};

  // At the limit the other indices go at once whatever the masks, capture's through the states.
  assign own_mask = capturing_q ? index_mask(1'b0, next_q) : '0;
  assign limit_mask = ~round_done & ~own_mask;

  always_comb begin
    if (left_free != '0) begin
      pick_mask = left_free;
    end else if (ahead_free != '0) begin
      pick_mask = ahead_free;
    end else if (free_mask != '0) begin
      pick_mask = free_mask;
    end else if (at_limit && limit_mask != '0) begin
      pick_mask = limit_mask;
    end else if (take_own) begin
      pick_mask = (own_state == OwnForced) ? ~round_done : ~round_done & ~batch_index & ~due_index;
    end else begin
      pick_mask = (at_limit && !capturing_q) ? ~round_done : '0;
    end
  end

  always_comb begin
    pick_index = '0;
    pick_found = 1'b0;
    for (int i = Indices - 1; i >= 0; i--) begin
      if (pick_mask[i]) begin
        pick_index = BankIndexBits'(i);
        pick_found = 1'b1;
      end
    end
  end

  // The exemptions below key on the request picked. take_own always picks capture's index, and
  // a Forced state left over for a cycle after another index closed the round exempts nothing.
  assign own_forced  = take_own && (own_state == OwnForced);
  assign limit_other = at_limit && !take_own;

  // Before self-refresh only owed rounds and the open round are paid, with no pull-in. A read
  // phase gets no REFsb below the limit but capture's own beside it, because a REFsb's PREs and
  // its ACT hold would delay the batch's row commands. Near a late read capture's own waits for
  // Forced and the others for the limit, because W5 has no Prep to hide an ACT hold in.
  always_comb begin
    request = 1'b0;
    request_next = '{all: 1'b0, index: pick_index, urgent: at_limit || take_own};
    if (use_subbank) begin
      request = pick_found && (round_open || owed || (may_pull_in && !pay_only)) &&
          (!read_phase || limit_other || take_own) &&
          (!read_near_late || limit_other || own_forced);
    end else begin
      request_next.all = 1'b1;
      request_next.index = '0;
      request = at_limit || (idle && (pay_only ? owed : may_pull_in));
    end
  end

  assign raise = enable && request && !ref_valid && !power_hold && !self_refresh;
  assign settled = (debt <= 0) && !round_open && !ref_valid && !raise;

  // The request is held until its echo; only the urgent bit may rise meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
      ref_req   <= '0;
    end else if (ref_valid) begin
      if (done_match) begin
        ref_valid <= 1'b0;
      end else if (at_limit) begin
        ref_req.urgent <= 1'b1;
      end
    end else if (raise) begin
      ref_valid <= 1'b1;
      ref_req   <= request_next;
    end
  end

  // Whether reads of the held request's index no longer stand aside: another index at the limit,
  // or capture's once forced.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_limit <= 1'b0;
    else if (raise) ref_limit <= take_own ? own_forced : at_limit;
    else if (ref_valid && !done_match)
      ref_limit <= (own_state == OwnBusy) ? ref_limit || own_force : at_limit;
  end

  assign ref_pending_index = ref_valid ? index_mask(ref_req.all, ref_req.index) : '0;
  assign ref_urgent_index = (ref_valid && ref_req.urgent) ? index_mask(
      ref_req.all, ref_req.index
  ) : '0;
  assign ref_soft_index = (ref_valid && !ref_req.all && !ref_limit) ? index_mask(
      1'b0, ref_req.index
  ) : '0;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  eph_refresh_echo_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ref_done_valid |-> ref_valid && (ref_done.all == ref_req.all) &&
      (ref_req.all || (ref_done.index == ref_req.index)));
  eph_refresh_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ref_valid && !ref_done_valid |=> ref_valid && $stable(
      ref_req.all
  ) && $stable(
      ref_req.index
  ) && !$fell(
      ref_req.urgent
  ));
  eph_refresh_round_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ref_valid && !ref_req.all |-> !round_done[ref_req.index]);
  eph_refresh_refab_between_rounds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ref_valid && ref_req.all |-> round_done == '0);
  eph_refresh_pull_in_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      ref_valid
  ) && !round_open |-> $past(
      may_pull_in
  ));
  eph_refresh_urgent_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ref_valid && $past(
      ref_valid && at_limit
  ) && !$past(
      ref_done_valid
  ) |-> ref_req.urgent);
  // capture's index only through its states, and always urgent
  eph_refresh_own_index_deliberate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && !ref_req.all && $past(capturing_q) && (ref_req.index == $past(next_q))
      |-> ref_req.urgent && own_busy && $past(take_own));
  eph_refresh_own_index_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && own_busy && $past(debt < limit - 8'sd1) |-> $past(own_early));
  eph_refresh_own_index_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && own_busy && $past(own_state == OwnWindow) |->
      $past(own_early || own_safe));
  // a Window request follows a claim cycle in Write
  eph_refresh_own_index_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && own_state == OwnBusy && $past(own_state inside {OwnWindow, OwnClaim}) &&
      !$past(own_early) |-> $past(own_state == OwnClaim) && $past(own_busy) && $past(!read_phase));
  eph_refresh_own_claim_in_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      raise && own_state == OwnClaim |-> !read_phase);
  eph_refresh_own_claim_not_prepared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      raise && own_state == OwnClaim |-> !update_prepare || at_limit);
  eph_refresh_own_claim_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      own_state == OwnClaim |=> own_state != OwnClaim);
  eph_refresh_own_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      own_state == OwnBusy |-> ref_valid);
  eph_refresh_own_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      own_busy && done_match |=> !own_busy);
  // a tick never takes the debt past the limit
  eph_refresh_debt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tick && !paid && use_subbank |-> debt < limit);
  eph_refresh_own_index_not_prepared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && !ref_req.all && $past(capturing_q) && (ref_req.index == $past(next_q))
      && $past(update_prepare) |-> $past(at_limit));
  eph_refresh_batch_avoided :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && !ref_req.all && !ref_req.urgent |->
      ($past(batch_index) & index_mask(1'b0, ref_req.index)) == '0);
  eph_refresh_none_near_late :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && !ref_req.all |-> !$past(read_near_late) || $past(at_limit));
  eph_refresh_own_near_late_forced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) && own_busy && $past(read_near_late) |-> $past(own_state == OwnForced));
  // take_own picks capture's index, and Forced asks for it only at the limit
  eph_refresh_own_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take_own && pick_found |-> capturing_q && (pick_index == next_q));
  eph_refresh_own_forced_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) own_forced |-> at_limit);

  // the refusal's flag is exact, and low in self-refresh
  eph_refresh_owed_flop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      owed_q == (owed && !self_refresh));
  // a lowered tREFI gives one tick, never one a cycle
  eph_refresh_one_tick_on_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tick && (interval_clocks >= ClockWidth'(timing.trefi)) |=> interval_clocks == '0 && !tick);
  // no interval outlasts the tREFI it began with
  eph_refresh_interval_no_lag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enable && !self_refresh |-> interval_clocks < ClockWidth'(interval_trefi));

  eph_refresh_none_before_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !enable |-> debt == '0 && !$rose(ref_valid));
  eph_refresh_none_while_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(ref_valid) |-> $past(!power_hold && !self_refresh));
  eph_refresh_stopped_in_self_refresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      self_refresh |=> debt == '0 && round_done == '0 && interval_clocks == '0);

  // the ACT on the DFI was placed a cycle earlier, against the request flags of that cycle
  function automatic logic act_to(input eph_dfi_cmd_t [DfiPhases-1:0] slots,
                                  input logic [Indices-1:0] indices);
    logic hit;
    hit = 1'b0;
    for (int phase = 0; phase < DfiPhases; phase++) begin
      hit |= (slots[phase].cmd == CmdAct) && indices[slots[phase].bank];
    end
    return hit;
  endfunction

  eph_refresh_no_act_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !act_to(sched_cmd, $past(ref_pending_index)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

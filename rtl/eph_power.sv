module eph_power
  import eph_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // only the exit spacings and the idle counts are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_timing_t timing,
    input eph_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */

    // idle terms
    input eph_cap_state_e capture_state,
    input logic init_done,
    input logic init_active,
    input logic queues_empty,
    input logic axi_idle,
    input logic data_quiet,
    input logic update_busy,
    input logic ctrl_due,
    input logic scrub_busy,

    // refresh account
    input  logic refresh_owed,
    input  logic refresh_settled,
    input  logic refresh_at_limit,
    output logic refresh_pay_only,
    output logic self_refresh,

    // power request to the scheduler
    output logic pwr_valid,
    output eph_cmd_e pwr_cmd,
    output logic pwr_hold,
    input logic pwr_done,
    // the scheduler's own command slots, seen only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_dfi_cmd_t [DfiPhases-1:0] sched_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic idle,
    output logic active,
    output logic scrub_allowed,
    output logic [1:0] power_state,
    output logic pd_entry_event,
    output logic sr_entry_event
);

  localparam int CountWidth = 16;
  localparam int ExitWidth = 9;

  typedef enum logic [2:0] {
    PwrActive,
    PwrPdEntry,
    PwrPowerDown,
    PwrPdExit,
    PwrSrEntry,
    PwrSelfRefresh,
    PwrSrExit
  } power_state_e;

  power_state_e state;
  logic sre_requested;
  eph_cmd_e late_cmd;
  logic [CountWidth-1:0] idle_count;
  logic [ExitWidth-1:0] exit_wait;

  logic capture_quiet;
  logic scrub_tail;
  logic scrub_active;
  logic work;
  logic wanted;
  logic withdraw;
  logic pd_enabled;
  logic sr_enabled;
  logic pd_reached;
  logic sr_reached;
  logic pd_due;
  logic sr_due;
  logic [ExitWidth-1:0] txp_cycles;
  logic [ExitWidth-1:0] txs_cycles;
  eph_cmd_e placed_cmd;

  // A scrub line is not work, and neither is its data, which may still be on its way after the
  // line ends. Entry waits for both instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_tail <= 1'b0;
    else scrub_tail <= scrub_active && !data_quiet;
  end

  assign scrub_active = scrub_busy || scrub_tail;

  // Only work clears the idle count. A controller update due wakes the bus but keeps the count,
  // so the state is entered again after it, and an update in progress only holds the count.
  assign capture_quiet = capture_state inside {CapIdle, CapDone};
  assign work = !capture_quiet || !init_done || init_active || !queues_empty || !axi_idle ||
      !(data_quiet || scrub_active);
  assign wanted = work || ctrl_due;
  assign idle = !wanted && !update_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (work) begin
      idle_count <= '0;
    end else if (idle && (idle_count != '1)) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  assign pd_enabled = policy.idle_pd != '0;
  assign sr_enabled = policy.idle_sr != '0;
  assign pd_reached = pd_enabled && (idle_count >= policy.idle_pd);
  assign sr_reached = sr_enabled && (idle_count >= policy.idle_sr);
  assign pd_due = idle && !scrub_active && pd_reached;
  assign sr_due = idle && !scrub_active && sr_reached;

  // The exit command may take slot 3, and the init player starts at slot 0, so the exit
  // spacing is rounded up by one slot more than the division needs.
  assign txp_cycles = ExitWidth'((11'(timing.txp) + 11'd6) >> 2);
  assign txs_cycles = ExitWidth'((11'(timing.txs) + 11'd6) >> 2);

  // An entry request is withdrawn when the block stops being idle before its command is placed.
  // The scheduler may have placed it in the cycle of the withdrawal, so a done in the next cycle
  // still completes the entry and the exit follows.
  assign withdraw = !pwr_done &&
      (!idle || scrub_busy || ((state == PwrPdEntry) ? !pd_enabled : !sr_enabled)) &&
      ((state == PwrPdEntry) || ((state == PwrSrEntry) && sre_requested));

  // state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PwrActive;
      sre_requested <= 1'b0;
      late_cmd <= CmdNop;
      exit_wait <= '0;
    end else begin
      late_cmd <= withdraw ? pwr_cmd : CmdNop;
      if (exit_wait != '0) begin
        exit_wait <= exit_wait - 1'b1;
      end

      unique case (state)
        PwrActive: begin
          sre_requested <= 1'b0;
          if (pwr_done && (late_cmd == CmdPde)) begin
            state <= PwrPowerDown;
          end else if (pwr_done && (late_cmd == CmdSre)) begin
            state <= PwrSelfRefresh;
          end else if (sr_due) begin
            state <= PwrSrEntry;
          end else if (pd_due && refresh_settled) begin
            state <= PwrPdEntry;
          end
        end

        // work or an update meanwhile returns to Active, and the kept count brings it back
        PwrPdEntry: begin
          if (pwr_done) begin
            state <= PwrPowerDown;
          end else if (!idle || scrub_busy || !pd_enabled) begin
            state <= PwrActive;
          end
        end

        // an exit wanted during an update waits for the update to end
        PwrPowerDown: begin
          if (!update_busy && (wanted || refresh_at_limit || !pd_enabled || sr_due)) begin
            state <= PwrPdExit;
          end
        end

        PwrPdExit: begin
          if (pwr_done) begin
            state <= sr_due ? PwrSrEntry : PwrActive;
            exit_wait <= txp_cycles;
          end
        end

        // owed rounds are paid with the bus active before SRE is requested
        PwrSrEntry: begin
          if (sre_requested && pwr_done) begin
            state <= PwrSelfRefresh;
            sre_requested <= 1'b0;
          end else if (!idle || !sr_enabled) begin
            state <= PwrActive;
            sre_requested <= 1'b0;
          end else if (refresh_settled && !scrub_active) begin
            sre_requested <= 1'b1;
          end
        end

        PwrSelfRefresh: begin
          if (!update_busy && (wanted || !sr_enabled)) state <= PwrSrExit;
        end

        PwrSrExit: begin
          if (pwr_done) begin
            state <= PwrActive;
            exit_wait <= txs_cycles;
          end
        end

        default: begin
          state <= PwrActive;
          sre_requested <= 1'b0;
          late_cmd <= CmdNop;
        end
      endcase
    end
  end

  // scheduler request
  always_comb begin
    pwr_valid = 1'b0;
    pwr_cmd = CmdNop;
    pwr_hold = 1'b1;
    unique case (state)
      PwrPdEntry: begin
        pwr_valid = 1'b1;
        pwr_cmd = CmdPde;
      end
      PwrPdExit: begin
        pwr_valid = 1'b1;
        pwr_cmd = CmdPdx;
      end
      PwrSrEntry: begin
        pwr_valid = sre_requested;
        pwr_cmd = sre_requested ? CmdSre : CmdNop;
        pwr_hold = sre_requested;
      end
      PwrSrExit: begin
        pwr_valid = 1'b1;
        pwr_cmd = CmdSrx;
      end
      PwrPowerDown, PwrSelfRefresh: ;
      default: pwr_hold = late_cmd != CmdNop;
    endcase
  end

  assign refresh_pay_only = (state == PwrSrEntry) && !sre_requested;
  assign self_refresh = state inside {PwrSelfRefresh, PwrSrExit};
  assign active = (state == PwrActive) && (exit_wait == '0) && (late_cmd == CmdNop);

  // No scrub line starts once the idle count has reached an entry, because each new line would
  // put the entry off again. The outstanding line ends, and the block enters as it would without
  // the scrub. While owed refreshes are paid before PDE, lines still start.
  assign scrub_allowed = active && !(pd_reached && refresh_settled) && !sr_reached;

  always_comb begin
    unique case (state)
      PwrActive: power_state = 2'd0;
      PwrPowerDown: power_state = 2'd1;
      PwrSelfRefresh: power_state = 2'd2;
      default: power_state = 2'd3;
    endcase
  end

  assign placed_cmd = pwr_valid ? pwr_cmd : late_cmd;
  assign pd_entry_event = pwr_done && (placed_cmd == CmdPde);
  assign sr_entry_event = pwr_done && (placed_cmd == CmdSre);

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  function automatic logic slots_only(input eph_dfi_cmd_t [DfiPhases-1:0] slots,
                                      input eph_cmd_e allowed);
    logic ok;
    ok = 1'b1;
    for (int phase = 0; phase < DfiPhases; phase++) begin
      ok &= (slots[phase].cmd == CmdNop) || (slots[phase].cmd == allowed);
    end
    return ok;
  endfunction

  function automatic logic slots_hold_only(input eph_dfi_cmd_t [DfiPhases-1:0] slots);
    logic ok;
    ok = 1'b1;
    for (int phase = 0; phase < DfiPhases; phase++) begin
      ok &= slots[phase].cmd inside {CmdNop, CmdPreab, CmdPde, CmdPdx, CmdSre, CmdSrx};
    end
    return ok;
  endfunction

  function automatic logic slots_have(input eph_dfi_cmd_t [DfiPhases-1:0] slots,
                                      input eph_cmd_e wanted_cmd);
    logic found;
    found = 1'b0;
    for (int phase = 0; phase < DfiPhases; phase++) begin
      found |= slots[phase].cmd == wanted_cmd;
    end
    return found;
  endfunction

  logic entry_request;
  assign entry_request = pwr_valid && (pwr_cmd inside {CmdPde, CmdSre});

  eph_power_nothing_in_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state inside {PwrPowerDown, PwrSelfRefresh} |-> slots_only(sched_cmd, CmdNop));
  eph_power_only_pdx :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == PwrPdExit |-> slots_only(sched_cmd, CmdPdx));
  eph_power_only_srx :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == PwrSrExit |-> slots_only(sched_cmd, CmdSrx));
  eph_power_entry_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(entry_request) |-> $past(idle));
  eph_power_exit_before_requests :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(pwr_hold) |-> slots_hold_only(sched_cmd));
  eph_power_done_on_dfi :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_done |-> (pwr_valid || (late_cmd != CmdNop)) && slots_have(sched_cmd, placed_cmd));
  eph_power_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_valid && !pwr_done |=> (pwr_valid && $stable(pwr_cmd)) || (late_cmd == $past(pwr_cmd)));
  eph_power_withdraw_entry_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) late_cmd inside {CmdNop, CmdPde, CmdSre});
  // power-down and self-refresh are requested only once a scrub line has ended
  eph_power_entry_after_scrub :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(entry_request) |-> !$past(scrub_busy));

  eph_power_work_cancels_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state inside {PwrPdEntry, PwrSrEntry}) && work && !pwr_done |=> state == PwrActive);

  // the count of the cycle before, kept here so that a reset cannot leave a stale sample
  logic [CountWidth-1:0] count_before;
  logic work_before;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_before <= '0;
      work_before <= 1'b1;
    end else begin
      count_before <= idle_count;
      work_before <= work;
    end
  end

  eph_power_count_kept_in_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !work_before |-> idle_count >= count_before);
  eph_power_no_exit_for_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state inside {PwrPowerDown, PwrSelfRefresh}) && update_busy |=> state == $past(state));
  eph_power_sre_paid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(pwr_valid && pwr_cmd == CmdSre) |-> $past(!refresh_owed && refresh_settled));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module eph_phy_update
  import eph_pkg::*;
  import eph_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input eph_policy_t policy,

    // init player and power states
    input logic init_active,
    input logic init_quiet,
    input logic init_done,
    input logic power_active,
    input logic refresh_at_limit,

    // preparation and quiesce
    output logic update_prepare,
    output logic update_force,
    input  logic update_drained,
    output logic hold,
    input  logic sched_quiet,
    input  logic data_quiet,

    // DFI update handshakes
    output logic dfi_ctrlupd_req,
    input  logic dfi_ctrlupd_ack,
    input  logic dfi_phyupd_req,
    output logic dfi_phyupd_ack,

    output logic timeout_event,
    output logic busy,
    output logic ctrl_due
);

  localparam int TimerWidth = 13;

  typedef enum logic [2:0] {
    UpdIdle,
    UpdPhyPrep,
    UpdPhyWait,
    UpdPhyAck,
    UpdCtrlWait,
    UpdCtrlReq,
    UpdCtrlRelease
  } update_state_e;

  // policy fields other than the update limits belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  eph_policy_t policy_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign policy_unused = policy;

  update_state_e state;
  logic settled;
  logic quiet;
  logic [TimerWidth-1:0] timer;
  logic timed_out;
  logic [15:0] interval_count;
  logic counting;
  logic interval_due;
  logic ctrl_start;
  logic prepare_skip;
  logic prepare_done;
  logic [TimerWidth-1:0] quiesce_deadline;
  logic [TimerWidth-1:0] force_deadline;

  // The scheduler must have seen hold for a whole cycle before its quiet flag counts. A table
  // that plays counts as quiet once its last command and data are behind it.
  assign quiet = settled && sched_quiet && data_quiet && init_quiet;

  // The interval runs on through a table, and an update that falls due there waits for its end.
  // One due in power-down or self-refresh wakes the bus and is requested once it is active.
  assign counting = (state == UpdIdle) && init_done && (policy.ctrlupd_interval != '0);
  assign interval_due = counting && (interval_count >= policy.ctrlupd_interval - 16'd1);
  assign ctrl_due = interval_due && !init_active;

  // A due controller update waits while the refresh debt is at the limit, because back-to-back
  // updates would otherwise hold the bus past the refresh deadline. The count stays at due.
  assign ctrl_start = ctrl_due && power_active && !refresh_at_limit;

  assign busy = hold || dfi_phyupd_req;

  // A power state or a playing table has no read phase to run, and a limit below the update's
  // phase and quiesce leaves no time for one, so those requests quiesce at once. The deadlines
  // are then never computed below zero.
  assign prepare_skip = init_active || !power_active ||
      (policy.phyupd_limit < 12'(UpdatePhaseCycles + QuiesceCycles));
  assign quiesce_deadline = TimerWidth'(policy.phyupd_limit) - TimerWidth'(QuiesceCycles);
  assign force_deadline = quiesce_deadline - TimerWidth'(UpdatePhaseCycles);
  assign prepare_done = update_drained || (timer >= quiesce_deadline);
  assign update_force = update_prepare && (timer >= force_deadline);
  assign update_prepare = !prepare_skip &&
      ((state == UpdPhyPrep) || ((state == UpdIdle) && dfi_phyupd_req));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= UpdIdle;
      hold <= 1'b0;
      settled <= 1'b0;
      dfi_phyupd_ack <= 1'b0;
      dfi_ctrlupd_req <= 1'b0;
      timer <= '0;
      timed_out <= 1'b0;
      timeout_event <= 1'b0;
      interval_count <= '0;
    end else begin
      settled <= hold;
      timeout_event <= 1'b0;
      if (timer != '1) begin
        timer <= timer + 1'b1;
      end
      if (counting && !interval_due) begin
        interval_count <= interval_count + 16'd1;
      end

      unique case (state)
        UpdIdle: begin
          if (dfi_phyupd_req && !prepare_skip) begin
            state <= UpdPhyPrep;
            timer <= TimerWidth'(1);
            timed_out <= 1'b0;
          end else if (dfi_phyupd_req) begin
            state <= UpdPhyWait;
            hold <= 1'b1;
            timer <= TimerWidth'(1);
            timed_out <= 1'b0;
          end else if (ctrl_start) begin
            state <= UpdCtrlWait;
            hold <= 1'b1;
            timer <= TimerWidth'(1);
            timed_out <= 1'b0;
          end
        end

        // the timer keeps running, so the ack is still due one limit after the request
        UpdPhyPrep: begin
          if (!dfi_phyupd_req) begin
            state <= UpdIdle;
          end else if (prepare_done || prepare_skip) begin
            state <= UpdPhyWait;
            hold  <= 1'b1;
          end
        end

        UpdPhyWait: begin
          if (!dfi_phyupd_req) begin
            state <= UpdIdle;
            hold  <= 1'b0;
          end else if (quiet) begin
            state <= UpdPhyAck;
            dfi_phyupd_ack <= 1'b1;
          end
        end

        // release the hold together with the ack
        UpdPhyAck: begin
          if (!dfi_phyupd_req) begin
            state <= UpdIdle;
            dfi_phyupd_ack <= 1'b0;
            hold <= 1'b0;
          end
        end

        UpdCtrlWait: begin
          if (dfi_phyupd_req) begin
            state <= UpdPhyWait;
            timer <= TimerWidth'(1);
            timed_out <= 1'b0;
          end else if (quiet) begin
            state <= UpdCtrlReq;
            dfi_ctrlupd_req <= 1'b1;
            timer <= TimerWidth'(1);
          end
        end

        // A PHY may leave a controller update unacknowledged, so the request
        // is withdrawn after the same limit.
        UpdCtrlReq: begin
          if (dfi_ctrlupd_ack || (timer >= TimerWidth'(policy.phyupd_limit))) begin
            state <= UpdCtrlRelease;
            dfi_ctrlupd_req <= 1'b0;
          end
        end

        UpdCtrlRelease: begin
          if (!dfi_ctrlupd_ack) begin
            state <= UpdIdle;
            hold <= 1'b0;
            interval_count <= '0;
          end
        end

        default: begin
          state <= UpdIdle;
          hold <= 1'b0;
          dfi_phyupd_ack <= 1'b0;
          dfi_ctrlupd_req <= 1'b0;
        end
      endcase

      // a late ack or controller request
      if (state inside {UpdPhyPrep, UpdPhyWait, UpdCtrlWait}) begin
        if (!timed_out && (timer >= TimerWidth'(policy.phyupd_limit))) begin
          timed_out <= 1'b1;
          timeout_event <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // cycles a PHY request has waited without the hold
  logic [TimerWidth-1:0] unheld_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unheld_cycles <= '0;
    end else if (dfi_phyupd_req && !hold) begin
      if (unheld_cycles != '1) begin
        unheld_cycles <= unheld_cycles + 1'b1;
      end
    end else begin
      unheld_cycles <= '0;
    end
  end

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  eph_phy_update_ack_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      dfi_phyupd_ack
  ) |-> $past(
      sched_quiet && data_quiet && hold
  ));
  eph_phy_update_ctrl_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      dfi_ctrlupd_req
  ) |-> $past(
      sched_quiet && data_quiet && hold
  ));
  eph_phy_update_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dfi_phyupd_ack |-> hold);
  eph_phy_update_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dfi_ctrlupd_req |-> hold);
  eph_phy_update_one_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(dfi_phyupd_ack && dfi_ctrlupd_req));
  eph_phy_update_ctrl_when_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      dfi_ctrlupd_req
  ) |-> $past(
      power_active
  ));
  eph_phy_update_ctrl_below_refresh_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state == UpdCtrlWait) && $past(state == UpdIdle) |-> $past(!refresh_at_limit));
  eph_phy_update_ctrl_after_table :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state == UpdCtrlWait) && $past(state == UpdIdle) |-> $past(!init_active));
  eph_phy_update_ack_until_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dfi_phyupd_ack && dfi_phyupd_req |=> dfi_phyupd_ack);
  eph_phy_update_prepare_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dfi_phyupd_req && !hold |-> unheld_cycles <= quiesce_deadline);
  eph_phy_update_prepare_or_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(update_prepare && hold));
  eph_phy_update_prepare_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_prepare |-> power_active && !init_active);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

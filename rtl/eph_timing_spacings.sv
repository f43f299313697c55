module eph_timing_spacings
  import eph_pkg::*;
#(
    parameter int TimerWidth = 11
) (
    input logic clk,
    input logic rst_n,
    // the refresh interval and refresh mode belong to the refresh unit
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */
    // the first cycle of an applied set whose spacings changed
    input logic timing_new,

    // derived spacings
    output logic [TimerWidth-1:0] rd_to_wr,
    output logic [TimerWidth-1:0] wr_to_rd_s,
    output logic [TimerWidth-1:0] wr_to_rd_l,
    output logic [TimerWidth-1:0] wr_to_pre,
    output logic [TimerWidth-1:0] refsb_to_act,
    output logic [TimerWidth-1:0] rd_to_wr_group,

    // flush loads
    output logic [TimerWidth-1:0] flush_act,
    output logic [TimerWidth-1:0] flush_col,
    output logic [TimerWidth-1:0] flush_pre,
    output logic [TimerWidth-1:0] flush_act_group,
    output logic [TimerWidth-1:0] flush_rd_group,
    output logic [TimerWidth-1:0] flush_wr_group,
    output logic [TimerWidth-1:0] flush_act_rank,
    output logic [TimerWidth-1:0] flush_rd_load,
    output logic [TimerWidth-1:0] flush_wr_load,
    output logic [TimerWidth-1:0] flush_faw,
    output logic [TimerWidth-1:0] flush_entry,
    output logic [TimerWidth-1:0] flush_pd_exit,
    output logic [TimerWidth-1:0] flush_sr_exit,
    output logic [TimerWidth-1:0] flush_hold,

    // a new working set
    output logic retiming,
    output logic retime_flush
);

  typedef logic [TimerWidth-1:0] timer_t;

  // derived spacings, registered from the working set; they reset to a value above any real
  // spacing, so that a command in the first cycle after reset is never placed early
  localparam timer_t SpacingReset = timer_t'(1) << (TimerWidth - 1);

  function automatic timer_t longer(input timer_t first, input timer_t second);
    return (first > second) ? first : second;
  endfunction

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

  // flush loads, the longest spacing of each timer from slot 3 of the next cycle
  localparam timer_t LastSlot = timer_t'(DfiPhases - 1);

  timer_t flush_rd_rank;
  timer_t flush_wr_rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_act <= SpacingReset;
      flush_col <= SpacingReset;
      flush_pre <= SpacingReset;
      flush_act_group <= SpacingReset;
      flush_rd_group <= SpacingReset;
      flush_wr_group <= SpacingReset;
      flush_act_rank <= SpacingReset;
      flush_rd_rank <= SpacingReset;
      flush_wr_rank <= SpacingReset;
      flush_faw <= SpacingReset;
      flush_entry <= SpacingReset;
      flush_pd_exit <= SpacingReset;
      flush_sr_exit <= SpacingReset;
      flush_hold <= SpacingReset;
    end else begin
      flush_act <= longer(
          longer(
              timer_t'(timing.trc), timer_t'(timing.trp)
          ),
          longer(
              timer_t'(timing.trfc), timer_t'(timing.trfcsb))
      ) + LastSlot;
      flush_col <= timer_t'(timing.trcd) + LastSlot;
      flush_pre <= longer(
          longer(timer_t'(timing.tras), timer_t'(timing.trtp)), wr_to_pre
      ) + LastSlot;
      flush_act_group <= timer_t'(timing.trrd_l) + LastSlot;
      flush_rd_group <= longer(timer_t'(timing.tccd_l), wr_to_rd_l) + LastSlot;
      flush_wr_group <= longer(timer_t'(timing.tccd_l_wr), rd_to_wr_group) + LastSlot;
      flush_act_rank <= longer(timer_t'(timing.trrd_s), refsb_to_act) + LastSlot;
      flush_rd_rank <= longer(timer_t'(timing.tccd_s), wr_to_rd_s) + LastSlot;
      flush_wr_rank <= longer(timer_t'(timing.tccd_s), rd_to_wr) + LastSlot;
      flush_faw <= timer_t'(timing.tfaw) + LastSlot;
      flush_entry <= longer(
          longer(
              timer_t'(timing.trp), wr_to_pre
          ),
          longer(
              timer_t'(timing.trfc), timer_t'(timing.trfcsb))
      ) + LastSlot;
      flush_pd_exit <= timer_t'(timing.tpd) + LastSlot;
      flush_sr_exit <= timer_t'(timing.tcsr) + LastSlot;
      flush_hold <= longer(
          longer(timer_t'(timing.txp), timer_t'(timing.txs)), timer_t'(timing.tcpded)
      ) + LastSlot;
    end
  end

  // the rank timers also take the other rank's spacings on the two-rank build
  if (MaxRanks > 1) begin : g_flush_switch
    timer_t flush_rd_switch;
    timer_t flush_wr_switch;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_rd_switch <= SpacingReset;
        flush_wr_switch <= SpacingReset;
      end else begin
        flush_rd_switch <= longer(
            timer_t'(timing.rank_rd_rd), timer_t'(timing.rank_wr_rd)
        ) + LastSlot;
        flush_wr_switch <= longer(
            timer_t'(timing.rank_wr_wr), timer_t'(timing.rank_rd_wr)
        ) + LastSlot;
      end
    end

    assign flush_rd_load = longer(flush_rd_rank, flush_rd_switch);
    assign flush_wr_load = longer(flush_wr_rank, flush_wr_switch);
  end else begin : g_flush_one_rank
    assign flush_rd_load = flush_rd_rank;
    assign flush_wr_load = flush_wr_rank;
  end

  // A new set holds every command for three cycles, until the derived spacings and flush loads
  // above carry it, and then reloads every timer.
  localparam int RetimeSteps = 2;

  logic [1:0] retime_count;

  assign retiming     = timing_new || retime_count != '0;
  assign retime_flush = !timing_new && retime_count == 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retime_count <= '0;
    end else if (timing_new) begin
      retime_count <= 2'(RetimeSteps);
    end else if (retime_count != '0) begin
      retime_count <= retime_count - 2'd1;
    end
  end

`ifndef SYNTHESIS
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  /* verilator lint_off SYNCASYNCNET */
  // the hold covers the pulse cycle and the two after it, and a later pulse starts it again
  logic [1:0] pulse_history;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pulse_history <= '0;
    else pulse_history <= {pulse_history[0], timing_new};
  end

  eph_timing_retime_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retiming == (timing_new || pulse_history != '0));

  eph_timing_retime_flush_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retime_flush == (!timing_new && pulse_history == 2'b10));

  eph_timing_retime_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      retime_count <= 2'(RetimeSteps));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module eph_sched_mode
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqCountWidth = $clog2(CFG.wq_depth) + 1,
    localparam int RqCountWidth = $clog2(CFG.rq_depth) + 1
) (
    input logic clk,
    input logic rst_n,
    // only the batching and watermark fields of the policy are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic write_hit,
    input logic write_urgent_hit,
    input logic write_any,
    input logic [WqCountWidth-1:0] write_count,
    input logic read_hit,
    input logic read_urgent_hit,
    input logic read_aged_hit,
    input logic read_miss,
    input logic [RqCountWidth-1:0] read_hit_count,
    input logic read_any,
    input logic [RqCountWidth-1:0] read_count,

    // column commands on the DFI
    input logic col_issue_valid,
    input logic col_issue_write,

    output logic mode_write,
    output logic switch_ok,
    output logic read_reserve,
    output logic read_batch_armed,
    output eph_mode_exit_e mode_exit
);

  localparam int IdleWidth = $clog2(ModeIdleCycles + 1);

  logic [15:0] batch_timer;
  logic [RqCountWidth-1:0] batch_left;
  logic [IdleWidth-1:0] idle_cycles;
  logic batch_ready;
  logic batch_armed;
  logic mode_column;
  eph_mode_exit_e exit_next;
  logic urgent_held;

  // A read batch is ready when batch_count reads wait or the oldest has waited batch_time. Reads
  // do not issue in Write, so the time since a read first waited in this write phase stands for
  // the oldest read's wait.
  assign batch_ready = (read_count >= RqCountWidth'(policy.batch_count)) ||
      (batch_timer >= policy.batch_time);

  assign mode_column = col_issue_valid && (col_issue_write == mode_write);

  // An urgent read hit holds Read until it has issued. Exit R1 right behind W1 left both the
  // urgent read and the capture write past the urgent bound, and reads aged past the latency
  // limit. Write is not held the same way, because capture writes turn urgent at
  // capture_age_cap and would then keep reads out for good.
  assign urgent_held = !mode_write && read_urgent_hit;

  always_comb begin
    exit_next = ExitNone;
    if (urgent_held) begin
      exit_next = ExitNone;
    end else if (switch_ok && mode_write && read_hit) begin
      if (read_urgent_hit) exit_next = ExitW1;
      else if (batch_armed && (!read_miss || read_hit_count >= RqCountWidth'(policy.batch_count)))
        exit_next = ExitW2;
      else if (!write_any) exit_next = ExitW3;
      else if (idle_cycles >= IdleWidth'(ModeIdleCycles)) exit_next = ExitW4;
      else if (read_aged_hit && (write_count <= WqCountWidth'(policy.wm_low))) exit_next = ExitW5;
    end else if (switch_ok && !mode_write && write_hit) begin
      if (write_urgent_hit) exit_next = ExitR1;
      else if (batch_left == '0) exit_next = ExitR2;
      else if (write_count >= WqCountWidth'(policy.wm_high)) exit_next = ExitR3;
      else if (!read_any) exit_next = ExitR4;
      else if (idle_cycles >= IdleWidth'(ModeIdleCycles)) exit_next = ExitR5;
    end
  end

  // aged reads reserve their banks in Write once the phase has issued a column command
  assign read_reserve = switch_ok;

  // A ready batch at the low watermark reserves the banks of every read, so their rows open in
  // the write phase, and exit W2 waits for them.
  assign batch_armed = switch_ok && (write_count <= WqCountWidth'(policy.wm_low)) && batch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_batch_armed <= 1'b0;
    end else begin
      read_batch_armed <= mode_write && batch_armed && exit_next == ExitNone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write  <= 1'b0;
      switch_ok   <= 1'b1;
      mode_exit   <= ExitNone;
      batch_timer <= '0;
      batch_left  <= '0;
      idle_cycles <= '0;
    end else begin
      mode_exit <= exit_next;
      if (exit_next != ExitNone) begin
        mode_write  <= !mode_write;
        switch_ok   <= 1'b0;
        idle_cycles <= '0;
        batch_timer <= '0;
        // the batch is the unblocked reads waiting at the switch to Read
        batch_left  <= mode_write ? read_count : '0;
      end else begin
        if (mode_column) switch_ok <= 1'b1;
        if (mode_column) idle_cycles <= '0;
        else if (idle_cycles != IdleWidth'(ModeIdleCycles)) idle_cycles <= idle_cycles + 1'b1;
        if (!mode_write || !read_any) batch_timer <= '0;
        else if (batch_timer != '1) batch_timer <= batch_timer + 16'd1;
        if (!mode_write && mode_column && batch_left != '0) batch_left <= batch_left - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // +sched_switches lists the switches
  bit trace;
  initial trace = $test$plusargs("sched_switches");
  always @(posedge clk) begin
    if (trace && rst_n && exit_next != ExitNone) begin
      $display("sched %t: %s, write count %0d, read count %0d, batch left %0d", $time,
               exit_next.name(), write_count, read_count, batch_left);
    end
  end

  // no two switches without a column command of the phase between them
  eph_mode_switch_after_column :
  assert property (@(posedge clk) disable iff (!rst_n) exit_next != ExitNone |-> switch_ok);

  eph_mode_exit_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_next != ExitNone |-> (mode_write == (exit_next inside {ExitW1, ExitW2, ExitW3, ExitW4, ExitW5})));
`endif

endmodule

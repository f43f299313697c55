module eph_sched_mode
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqCountWidth = $clog2(CFG.wq_depth) + 1,
    localparam int RqCountWidth = $clog2(CFG.rq_depth) + 1
) (
    input logic clk,
    input logic rst_n,
    // only the batching fields of the policy are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [WqCountWidth-1:0] wq_count,
    input logic write_any,
    input logic write_aged_any,
    input logic write_aged_miss,
    input logic write_aged_hit,
    input logic write_urgent_hit,
    input logic write_urgent_ready,
    input logic read_wait_any,
    input logic [RqCountWidth-1:0] read_wait_count,
    input logic [RqCountWidth-1:0] read_hit_count,
    input logic read_miss_any,
    input logic read_aged_any,
    input logic read_urgent_hit,
    input logic read_urgent_ready,
    input logic read_issue,

    output logic mode_write,
    output logic read_armed,
    output logic read_batch,
    output logic write_armed
);

  logic [15:0] batch_timer;
  logic [RqCountWidth-1:0] batch_left;
  logic batch_ready;
  logic hold_read;
  logic hold_read_hit;
  logic hold_write;
  logic go_write;
  logic go_read;
  logic arm_read;

  assign batch_ready = (read_wait_count >= RqCountWidth'(policy.batch_count)) ||
      (batch_timer >= policy.batch_time);

  // read phase: the reads waiting at the switch and urgent read hits keep it. At the high
  // watermark only batch reads with an open row keep it, because a batch read that lost its
  // row would otherwise hold the phase until the age cap while capture overflows.
  assign hold_read = read_urgent_hit || (batch_left != '0 && read_wait_any);
  assign hold_read_hit = read_urgent_hit || (batch_left != '0 && read_hit_count != '0);
  assign go_write = !mode_write && ((write_urgent_ready && !read_urgent_hit) ||
      (!hold_read_hit && (wq_count >= WqCountWidth'(policy.wm_high))) ||
      (!hold_read && ((!read_wait_any && write_any) ||
      (write_armed && write_aged_any && !write_aged_miss))));

  // write phase: a read batch is armed at the low watermark or by an aged read, and the
  // switch waits until the armed reads have their rows open
  assign hold_write = write_urgent_hit || write_aged_hit;
  assign arm_read = read_wait_any &&
      (((wq_count <= WqCountWidth'(policy.wm_low)) && batch_ready) || read_aged_any);
  assign go_read = mode_write && (!write_any || read_urgent_ready ||
      (!hold_write && read_armed && read_wait_any &&
      ((read_hit_count >= RqCountWidth'(policy.batch_count)) || !read_miss_any)));

  // reads of the current batch keep their banks reserved against aged writes
  assign read_batch = !mode_write && batch_left != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write  <= 1'b0;
      read_armed  <= 1'b0;
      write_armed <= 1'b0;
      batch_timer <= '0;
      batch_left  <= '0;
    end else begin
      if (go_write) begin
        mode_write  <= 1'b1;
        write_armed <= 1'b0;
        batch_left  <= '0;
      end else if (go_read) begin
        mode_write  <= 1'b0;
        read_armed  <= 1'b0;
        batch_timer <= '0;
        batch_left  <= read_wait_count;
      end else if (mode_write) begin
        read_armed <= (read_armed || arm_read) && read_wait_any;
        if (!read_wait_any) batch_timer <= '0;
        else if (batch_timer != '1) batch_timer <= batch_timer + 16'd1;
      end else begin
        write_armed <= (write_armed || write_aged_any) && write_aged_any;
        if (read_issue && batch_left != '0) batch_left <= batch_left - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  eph_mode_armed_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_armed |-> mode_write);

  eph_mode_one_switch :
  assert property (@(posedge clk) disable iff (!rst_n) !(go_read && go_write));
`endif

endmodule

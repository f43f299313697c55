`timescale 1ns / 1ps

module tb_eph_fill;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgEcc;
  localparam int CountWidth = $clog2(CFG.wq_depth) + 1;
  // writes_busy reaches the fill unit through this many registers
  localparam int BusyDelay = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.8335 clk = ~clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic cmd_fill;
  eph_ecc_cfg_t ecc_cfg;
  eph_policy_t policy;
  logic fill_valid;
  eph_wq_req_t fill_req;
  logic fill_ready;
  logic read_waiting;
  logic [CountWidth-1:0] wq_count;
  logic writes_busy;
  logic fill_busy;
  logic fill_done;

  eph_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_fill(cmd_fill),
      .ecc_cfg(ecc_cfg),
      .policy(policy),
      .fill_valid(fill_valid),
      .fill_req(fill_req),
      .fill_ready(fill_ready),
      .read_waiting(read_waiting),
      .wq_count(wq_count),
      .writes_busy(writes_busy),
      .fill_busy(fill_busy),
      .fill_done(fill_done)
  );

  // write queue and DFI stand-in: each taken write leaves the DFI after a random delay
  int ready_percent;
  int leave_min;
  int leave_max;

  logic ready_draw;
  longint leave_at[$];
  logic [BusyDelay-1:0] busy_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_draw <= 1'b0;
      busy_pipe  <= '0;
    end else begin
      ready_draw <= ($urandom_range(99) < ready_percent);
      busy_pipe  <= {busy_pipe[BusyDelay-2:0], leave_at.size() != 0};
    end
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (fill_valid && fill_ready)
      leave_at.push_back(cycle + longint'($urandom_range(leave_min, leave_max)));
    leave_at = leave_at.find(at) with (at > cycle);
  end
  /* verilator lint_on BLKSEQ */

  assign fill_ready  = ready_draw;
  assign writes_busy = busy_pipe[BusyDelay-1];

  `include "tb_common.svh"

  // fill writes seen at the port
  int inserted;
  int done_count;
  longint last_insert;
  bit held_before;
  bit room_before;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      held_before <= 0;
      room_before <= 0;
    end else begin
      if (held_before) check(fill_valid, "held fill offer withdrawn");
      if (fill_valid && !held_before) begin
        check(room_before, "fill offered with the read watermark reached while a read waits");
      end
      if (fill_valid) check(fill_busy, "fill offered while not busy");
      if (cmd_fill) check(fill_busy, "fill_busy low in the cycle of FILL");
      if (fill_valid && fill_ready) begin
        check(inserted < int'(ecc_cfg.scrub_size), "fill write past the range");
        check(fill_req.addr == ecc_cfg.scrub_base + BurstAddrWidth'(inserted), $sformatf(
              "fill write %0d at %0d", inserted, fill_req.addr));
        check(
            &fill_req.mask && fill_req.data == '0 && !fill_req.capture && !fill_req.writeback &&
                  fill_req.tag == '0,
            "fill write is not a full zero line");
        inserted++;
        last_insert = cycle;
      end
      if (fill_done) begin
        done_count++;
        check(inserted == int'(ecc_cfg.scrub_size), "fill done before its last write");
        check(leave_at.size() == 0, "fill done with a write still on its way to the DFI");
      end
      held_before <= fill_valid && !fill_ready;
      room_before <= !read_waiting || (int'(wq_count) + 1 < int'(policy.wm_read));
    end
  end
  /* verilator lint_on BLKSEQ */

  task automatic restart();
    rst_n = 1'b0;
    cmd_fill = 1'b0;
    ecc_cfg = '0;
    policy = '0;
    policy.wm_read = 7'd20;
    read_waiting = 1'b0;
    wq_count = '0;
    ready_percent = 100;
    leave_min = 10;
    leave_max = 40;
    leave_at.delete();
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  task automatic start_fill(input eph_burst_addr_t base, input logic [26:0] size);
    ecc_cfg.scrub_base = base;
    ecc_cfg.scrub_size = size;
    inserted = 0;
    done_count = 0;
    cmd_fill = 1'b1;
    wait_cycles(1);
    cmd_fill = 1'b0;
    check(fill_busy, "fill_busy not set after FILL");
  endtask

  task automatic wait_done(input int limit);
    for (int waited = 0; waited < limit; waited++) begin
      if (done_count != 0) begin
        wait_cycles(1);
        check(!fill_busy && done_count == 1, "fill_busy after fill_done");
        return;
      end
      wait_cycles(1);
    end
    fail($sformatf("no fill_done within %0d cycles", limit));
  endtask

  // one write a cycle over the range, and done once the last write has left
  task automatic case_range();
    restart();
    start_fill(27'd1000, 27'd32);
    wait_done(300);
    check(inserted == 32, $sformatf("%0d fill writes, expected 32", inserted));
    $display("range: 32 writes, the last at cycle %0d", last_insert);
  endtask

  // a held offer stays until taken
  task automatic case_backpressure();
    restart();
    ready_percent = 30;
    start_fill(27'd5, 27'd40);
    wait_done(800);
    start_fill(27'h7fffff0, 27'd16);
    wait_done(800);
    $display("backpressure: done at cycle %0d", cycle);
  endtask

  // while a read waits the fill stays under wm_read; a single-line fill
  task automatic case_read_waiting();
    restart();
    read_waiting = 1'b1;
    wq_count = CountWidth'(policy.wm_read - 1);
    start_fill(27'd64, 27'd10);
    wait_cycles(50);
    check(inserted == 0, "fill inserted at the read watermark while a read waits");
    wq_count = CountWidth'(policy.wm_read - 2);
    wait_cycles(50);
    check(inserted == 10, $sformatf("%0d fill writes under the watermark, expected 10", inserted));
    wait_done(200);
    read_waiting = 1'b0;
    wq_count = CountWidth'(60);
    start_fill(27'd3, 27'd1);
    wait_done(200);
    read_waiting  = 1'b1;
    ready_percent = 30;
    start_fill(27'd900, 27'd30);
    for (int step = 0; step < 400 && done_count == 0; step++) begin
      wq_count = CountWidth'(int'(policy.wm_read) - 1 - $urandom_range(0, 1));
      wait_cycles(1);
    end
    wait_done(300);
    $display("read waiting: done at cycle %0d", cycle);
  endtask

  // fill_done waits for a slow drain
  task automatic case_slow_drain();
    restart();
    leave_min = 150;
    leave_max = 200;
    start_fill(27'd0, 27'd4);
    wait_cycles(100);
    check(done_count == 0 && fill_busy, "fill done before its writes left");
    wait_done(300);
    $display("slow drain: done at cycle %0d", cycle);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    case_range();
    case_backpressure();
    case_read_waiting();
    case_slow_drain();
    if (errors == 0) $display("PASS tb_eph_fill");
    else $display("FAIL tb_eph_fill: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

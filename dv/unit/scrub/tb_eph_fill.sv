`timescale 1ns / 1ps

module tb_eph_fill;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgEcc;
  localparam int CountWidth = $clog2(CFG.wq_depth) + 1;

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
  logic wr_done_valid;
  eph_wr_done_t wr_done;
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
      .wr_done_valid(wr_done_valid),
      .wr_done(wr_done),
      .fill_busy(fill_busy),
      .fill_done(fill_done)
  );

  // Write queue and data path stand-in. Each taken write leaves the DFI after a random delay, in
  // any order, and is reported on wr_done with the tag it was inserted with. Writes of other
  // sources are reported in between: capture's with their tag, the others with tag 0.
  int ready_percent;
  int other_percent;
  int leave_min;
  int leave_max;

  typedef struct {
    longint at;
    logic [7:0] tag;
  } unsent_t;

  logic ready_draw;
  logic done_is_fill;
  unsent_t unsent[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_draw <= 1'b0;
    else ready_draw <= ($urandom_range(99) < ready_percent);
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    int pick;
    if (fill_valid && fill_ready)
      unsent.push_back('{cycle + longint'($urandom_range(leave_min, leave_max)), fill_req.tag});
    pick = -1;
    foreach (unsent[i]) if (pick < 0 && unsent[i].at <= cycle) pick = i;
    wr_done_valid <= 1'b0;
    wr_done <= '0;
    done_is_fill <= 1'b0;
    if (!rst_n) begin
      unsent.delete();
    end else if (pick >= 0) begin
      wr_done_valid <= 1'b1;
      wr_done.entry <= 6'($urandom());
      wr_done.capture <= 1'b0;
      wr_done.tag <= unsent[pick].tag;
      done_is_fill <= 1'b1;
      unsent.delete(pick);
    end else if ($urandom_range(99) < other_percent) begin
      wr_done_valid <= 1'b1;
      wr_done.entry <= 6'($urandom());
      wr_done.capture <= 1'($urandom());
      wr_done.tag <= 8'($urandom());
      if ($urandom_range(1) != 0) begin
        wr_done.capture <= 1'b0;
        wr_done.tag <= '0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  assign fill_ready = ready_draw;

  `include "tb_common.svh"

  // fill writes seen at the port, their sends, and the status expected from them
  int inserted;
  int sent;
  int done_count;
  longint last_insert;
  bit running_expected;
  bit done_due;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      running_expected <= 0;
      done_due <= 0;
    end else begin
      bit final_send;
      check(fill_busy == (cmd_fill || running_expected),
            $sformatf("fill_busy %0b, expected from FILL until the last fill write has left", fill_busy));
      if (fill_valid && fill_ready) begin
        check(inserted < int'(ecc_cfg.scrub_size), "fill write past the range");
        check(!read_waiting || int'(wq_count) < int'(policy.wm_read), $sformatf(
              "fill write inserted with %0d entries queued while a read waits", wq_count));
        check(fill_req.addr == ecc_cfg.scrub_base + BurstAddrWidth'(inserted), $sformatf(
              "fill write %0d at %0d", inserted, fill_req.addr));
        check(&fill_req.mask && fill_req.data == '0 && !fill_req.capture && !fill_req.writeback,
              "fill write is not a full zero line");
        inserted++;
        last_insert = cycle;
      end
      final_send = 0;
      if (done_is_fill) begin
        sent++;
        final_send = (sent == int'(ecc_cfg.scrub_size));
      end
      check(fill_done == done_due, fill_done ? "fill_done before the last fill write has left" :
            "no fill_done in the cycle after the last fill write has left");
      if (fill_done) done_count++;
      done_due <= final_send;
      if (cmd_fill) running_expected <= 1;
      else if (final_send) running_expected <= 0;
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
    other_percent = 0;
    leave_min = 10;
    leave_max = 40;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  task automatic start_fill(input eph_burst_addr_t base, input logic [26:0] size);
    ecc_cfg.scrub_base = base;
    ecc_cfg.scrub_size = size;
    inserted = 0;
    sent = 0;
    done_count = 0;
    cmd_fill = 1'b1;
    wait_cycles(1);
    cmd_fill = 1'b0;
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

  // while a read waits, no fill write enters a queue at wm_read; a single-line fill
  task automatic case_read_waiting();
    restart();
    read_waiting = 1'b1;
    wq_count = CountWidth'(policy.wm_read);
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

  // an offer made before a read waited is not taken once the read waits at the limit
  task automatic case_offer_then_read();
    restart();
    ready_percent = 0;
    wq_count = CountWidth'(policy.wm_read + 5);
    start_fill(27'd200, 27'd8);
    wait_cycles(5);
    check(fill_valid, "no fill offer while no read waits");
    read_waiting = 1'b1;
    ready_percent = 100;
    wait_cycles(40);
    check(inserted == 0, $sformatf("%0d fill writes taken while a read waits above wm_read", inserted));
    read_waiting = 1'b0;
    wait_done(300);
    // the same, with the read changing every cycle and the count moving by one at most, as the
    // queue's does
    ready_percent = 50;
    wq_count = CountWidth'(policy.wm_read - 2);
    start_fill(27'd300, 27'd60);
    for (int step = 0; step < 2000 && done_count == 0; step++) begin
      int count;
      read_waiting = $urandom_range(2) != 0;
      count = int'(wq_count) + $urandom_range(0, 2) - 1;
      if (count >= int'(policy.wm_read) - 3 && count <= int'(policy.wm_read) + 2)
        wq_count = CountWidth'(count);
      wait_cycles(1);
    end
    read_waiting = 1'b0;
    wait_done(300);
    $display("offer then read: done at cycle %0d", cycle);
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

  // other writes leaving the DFI neither end the fill nor hold it
  task automatic case_other_writes();
    restart();
    other_percent = 60;
    leave_min = 5;
    leave_max = 120;
    start_fill(27'd4000, 27'd48);
    wait_done(600);
    ready_percent = 40;
    start_fill(27'd70, 27'd3);
    wait_done(400);
    $display("other writes: done at cycle %0d", cycle);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    case_range();
    case_backpressure();
    case_read_waiting();
    case_offer_then_read();
    case_slow_drain();
    case_other_writes();
    if (errors == 0) $display("PASS tb_eph_fill");
    else $display("FAIL tb_eph_fill: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

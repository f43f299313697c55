`timescale 1ns / 1ps

module tb_eph_ecc_regs;
  import eph_pkg::*;
  import eph_regs_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.8335 clk = ~clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic write_en = 1'b0;
  logic read_setup = 1'b0;
  logic [ApbAddrWidth-1:0] addr = '0;
  logic [31:0] write_data = '0;
  logic [31:0] read_data;
  logic hit;
  logic read_only;
  logic cmd_fill;
  logic scrub_restart;
  eph_ecc_cfg_t ecc_cfg;
  eph_ecc_inject_t inject;
  eph_ecc_event_t ecc_event = '0;
  logic counter_clear = 1'b0;
  logic [31:0] corrected = '0;
  logic [3:0] corrected_add = '0;
  logic irq_uncorrectable;
  logic irq_corrected;
  logic irq_fill_done;

  eph_ecc_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_en),
      .read_setup(read_setup),
      .addr(addr),
      .write_data(write_data),
      .read_data(read_data),
      .hit(hit),
      .read_only(read_only),
      .load(1'b0),
      .counter_clear(counter_clear),
      .fill_accept(1'b0),
      .cmd_fill(cmd_fill),
      .scrub_restart(scrub_restart),
      .scrub_base('0),
      .scrub_size('0),
      .scrub_interval('0),
      .scrub_wait('0),
      .ecc_cfg(ecc_cfg),
      .inject(inject),
      .inject_claim(1'b0),
      .inject_sent(1'b0),
      .ecc_event(ecc_event),
      .scrub_busy(1'b0),
      .scrub_pos('0),
      .fill_busy(1'b0),
      .fill_done(1'b0),
      .ecc_corrected(corrected),
      .ecc_corrected_add(corrected_add),
      .ecc_uncorrectable('0),
      .scrub_passes('0),
      .rmw_count('0),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_corrected(irq_corrected),
      .irq_fill_done(irq_fill_done)
  );

  // what each log must hold, as the register reads show it
  typedef struct {
    logic [31:0] info;
    logic [31:0] addr;
  } entry_t;

  entry_t ce_model;
  entry_t ue_model;
  int takes_in_clear = 0;

  `include "tb_common.svh"

  function automatic entry_t ce_entry(input eph_ecc_event_t found);
    entry_t entry;
    entry.info = {1'b1, 12'd0, 1'b0, 2'(found.ce_src), found.ce_syndrome, 4'd0, found.ce_beat};
    entry.addr = 32'(found.ce_addr);
    return entry;
  endfunction

  function automatic entry_t ue_entry(input eph_ecc_event_t found);
    entry_t entry;
    entry.info = {1'b1, 12'd0, found.ue_poisoned, 2'(found.ue_src), found.ue_syndrome, 4'd0, found.ue_beat};
    entry.addr = 32'(found.ue_addr);
    return entry;
  endfunction

  // an event as the decode stage gives it, with the fields of an absent kind at zero
  function automatic eph_ecc_event_t random_event(input bit ce, input bit ue);
    eph_ecc_event_t found = '0;
    if (ce) begin
      found.ce_count = 4'($urandom_range(1, 8));
      found.ce_valid = 1'b1;
      found.ce_addr = BurstAddrWidth'($urandom);
      found.ce_beat = 4'($urandom);
      found.ce_syndrome = 8'($urandom_range(1, 255));
      found.ce_src = eph_read_src_e'($urandom_range(0, 2));
    end
    if (ue) begin
      found.ue_count = 4'($urandom_range(1, 8));
      found.ue_valid = 1'b1;
      found.ue_addr = BurstAddrWidth'($urandom);
      found.ue_beat = 4'($urandom);
      found.ue_syndrome = 8'($urandom_range(1, 255));
      found.ue_src = eph_read_src_e'($urandom_range(0, 2));
      found.ue_poisoned = 1'($urandom);
    end
    return found;
  endfunction

  // setup phase, then the access phase's value before its closing edge
  task automatic read_reg(input logic [11:0] reg_addr, output logic [31:0] value);
    addr = reg_addr;
    read_setup = 1'b1;
    @(posedge clk);
    #0.1;
    read_setup = 1'b0;
    value = read_data;
  endtask

  task automatic check_logs(input string what);
    logic [31:0] ce_info;
    logic [31:0] ce_addr;
    logic [31:0] ue_info;
    logic [31:0] ue_addr;

    read_reg(RegEccCeInfo, ce_info);
    read_reg(RegEccCeAddr, ce_addr);
    read_reg(RegEccUeInfo, ue_info);
    read_reg(RegEccUeAddr, ue_addr);
    check(ce_info == ce_model.info && ce_addr == ce_model.addr,
          $sformatf("%s: correctable log %07h info %08h, expected %07h info %08h", what, ce_addr, ce_info,
                    ce_model.addr, ce_model.info));
    check(ue_info == ue_model.info && ue_addr == ue_model.addr,
          $sformatf("%s: uncorrectable log %07h info %08h, expected %07h info %08h", what, ue_addr, ue_info,
                    ue_model.addr, ue_model.info));
  endtask

  // one cycle with an optional ECC_LOG_CLEAR write, where a log takes a codeword while its valid
  // bit is low or when the same cycle clears it
  task automatic step(input logic [1:0] clear, input eph_ecc_event_t found, input string what);
    bit ce_take = found.ce_valid && (!ce_model.info[31] || clear[0]);
    bit ue_take = found.ue_valid && (!ue_model.info[31] || clear[1]);
    logic irq_in_take;
    logic corrected_in_take;

    write_en = clear != '0;
    addr = RegEccLogClear;
    write_data = 32'(clear);
    ecc_event = found;
    if (ue_take && clear[1] && ue_model.info[31]) takes_in_clear++;

    // the cause is high in the take cycle, so IRQ_STATUS is set at the same edge as the log
    #0.01;
    irq_in_take = irq_uncorrectable;
    corrected_in_take = irq_corrected;
    @(posedge clk);
    #0.1;
    write_en = 1'b0;
    write_data = '0;
    ecc_event = '0;

    if (ce_take) ce_model = ce_entry(found);
    else if (clear[0]) ce_model = '{default: '0};
    if (ue_take) ue_model = ue_entry(found);
    else if (clear[1]) ue_model = '{default: '0};

    check(irq_in_take == ue_take,
          $sformatf("%s: irq_uncorrectable %0b in a cycle whose take was %0b", what, irq_in_take, ue_take));
    check(!corrected_in_take, $sformatf("%s: irq_corrected with ce_threshold 0", what));
    check_logs(what);
  endtask

  task automatic idle(input int cycles, input string what);
    repeat (cycles) step(2'b00, '0, what);
  endtask

  task automatic clear_both();
    step(2'b11, '0, "clear both");
    check(ce_model.info == '0 && ue_model.info == '0, "clear both: model not empty");
  endtask

  // taken on an empty log, then held against later codewords
  task automatic case_take_and_hold();
    eph_ecc_event_t first = random_event(1, 1);
    eph_ecc_event_t later = random_event(1, 1);
    clear_both();
    step(2'b00, first, "take on empty logs");
    check(ue_model.addr == 32'(first.ue_addr) && ce_model.addr == 32'(first.ce_addr), "take on empty logs: not taken");
    step(2'b00, later, "later codewords");
    check(ue_model.addr == 32'(first.ue_addr) && ce_model.addr == 32'(first.ce_addr), "later codewords: log replaced");
    idle(2, "hold");
  endtask

  // a clear alone empties only the log it names
  task automatic case_clear_alone();
    clear_both();
    step(2'b00, random_event(1, 1), "fill both logs");
    step(2'b10, '0, "clear uncorrectable");
    check(ue_model.info == '0 && ce_model.info[31], "clear uncorrectable: wrong log emptied");
    step(2'b00, random_event(1, 1), "refill uncorrectable");
    step(2'b01, '0, "clear correctable");
    check(ce_model.info == '0 && ue_model.info[31], "clear correctable: wrong log emptied");
  endtask

  // a codeword in the cycle of the clearing write replaces the older entry
  task automatic case_take_in_clear();
    eph_ecc_event_t older = random_event(1, 1);
    eph_ecc_event_t newer = random_event(1, 1);

    clear_both();
    step(2'b00, older, "older codewords");
    step(2'b10, newer, "uncorrectable clear with new codewords");
    check(ue_model.addr == 32'(newer.ue_addr) && ue_model.info[31], "uncorrectable clear: new codeword not taken");
    check(ce_model.addr == 32'(older.ce_addr), "uncorrectable clear: correctable log replaced");

    newer = random_event(1, 1);
    step(2'b01, newer, "correctable clear with new codewords");
    check(ce_model.addr == 32'(newer.ce_addr) && ce_model.info[31], "correctable clear: new codeword not taken");

    newer = random_event(1, 1);
    step(2'b11, newer, "clear of both with new codewords");
    check(ce_model.addr == 32'(newer.ce_addr) && ue_model.addr == 32'(newer.ue_addr),
          "clear of both: new codewords not taken");

    // a poisoned codeword keeps its flag through the clear
    newer = random_event(0, 1);
    newer.ue_poisoned = 1'b1;
    step(2'b10, newer, "uncorrectable clear with a poisoned codeword");
    check(ue_model.info[18], "uncorrectable clear: poisoned flag lost");
    idle(2, "after the clears");
  endtask

  // a clear one cycle after the take empties the log and raises no second interrupt
  task automatic case_clear_after_take();
    clear_both();
    step(2'b00, random_event(1, 1), "take");
    step(2'b11, '0, "clear after the take");
    check(ce_model.info == '0 && ue_model.info == '0, "clear after the take: log kept");
    idle(2, "after the clear");
  endtask

  // One cycle of the counter as eph_counters drives it, with an optional ECC_CTRL write of the
  // threshold. irq_corrected must be high in exactly the cycle whose edge takes the count or the
  // threshold from below to at or above it.
  task automatic threshold_step(input logic [31:0] count, input logic [3:0] add, input logic clear,
                                input int threshold, input bit expected, input string what);
    logic seen;
    corrected = count;
    corrected_add = add;
    counter_clear = clear;
    write_en = threshold >= 0;
    addr = RegEccCtrl;
    write_data = {16'(threshold), 14'd0, 2'b01};
    #0.01;
    seen = irq_corrected;
    @(posedge clk);
    #0.1;
    write_en = 1'b0;
    write_data = '0;
    counter_clear = 1'b0;
    check(seen == expected, $sformatf("%s: irq_corrected %0b, expected %0b", what, seen, expected));
  endtask

  task automatic case_threshold();
    threshold_step(0, 0, 0, 10, 0, "threshold written above the count");
    threshold_step(7, 2, 0, -1, 0, "count steps to 9");
    threshold_step(9, 1, 0, -1, 1, "count steps to the threshold");
    threshold_step(10, 4, 0, -1, 0, "count past the threshold");
    threshold_step(14, 0, 0, 20, 0, "threshold raised above the count");
    threshold_step(14, 0, 0, 12, 1, "threshold lowered to the count");
    threshold_step(14, 0, 1, -1, 0, "counter cleared");
    threshold_step(0, 0, 0, -1, 0, "after the clear");
    threshold_step(32'h0001_0000, 0, 0, -1, 1, "count with an upper bit set");
    threshold_step(32'h0001_0000, 3, 0, 0, 0, "threshold written to 0");
    threshold_step(32'hffff_fff0, 8, 0, 16'hffff, 1, "threshold written under a large count");
    threshold_step(0, 0, 1, 0, 0, "back to rest");
    corrected = '0;
  endtask

  task automatic case_random(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      logic [1:0] clear = {$urandom_range(0, 5) == 0, $urandom_range(0, 5) == 0};
      step(clear, random_event($urandom_range(0, 3) == 0, $urandom_range(0, 3) == 0), $sformatf("random %0d", i));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ce_model = '{default: '0};
    ue_model = '{default: '0};
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    idle(2, "after reset");

    case_take_and_hold();
    case_clear_alone();
    case_take_in_clear();
    case_clear_after_take();
    case_threshold();
    case_random(20_000);
    $display("uncorrectable takes in a clearing cycle: %0d", takes_in_clear);
    check(takes_in_clear > 0, "no take in a clearing cycle");

    if (errors == 0) $display("PASS tb_eph_ecc_regs");
    else $display("FAIL tb_eph_ecc_regs: %0d errors", errors);
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

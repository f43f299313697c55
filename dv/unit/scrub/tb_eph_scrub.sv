`timescale 1ns / 1ps

module tb_eph_scrub;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgEcc;
  localparam longint Never = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.8335 clk = ~clk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  eph_ecc_cfg_t ecc_cfg;
  logic scrub_restart;
  logic init_done;
  logic init_busy;
  logic fill_busy;
  logic power_active;

  logic scrub_valid;
  eph_burst_addr_t scrub_addr;
  logic scrub_ready;
  logic scrub_lookup_valid;
  logic scrub_skip;
  logic scrub_due;
  logic scrub_result_valid;
  logic scrub_correctable;
  logic scrub_uncorrectable;
  logic scrub_release;
  logic wb_valid;
  eph_wq_req_t wb_req;
  logic wb_ready;
  logic insert_event_valid;
  eph_burst_addr_t insert_event_addr;
  logic wb_release;
  logic scrub_busy;
  eph_burst_addr_t scrub_pos;
  logic scrub_pass;

  eph_scrub #(
      .CFG(CFG)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .ecc_cfg(ecc_cfg),
      .scrub_restart(scrub_restart),
      .init_done(init_done),
      .init_busy(init_busy),
      .fill_busy(fill_busy),
      .power_active(power_active),
      .scrub_valid(scrub_valid),
      .scrub_addr(scrub_addr),
      .scrub_ready(scrub_ready),
      .scrub_lookup_valid(scrub_lookup_valid),
      .scrub_skip(scrub_skip),
      .scrub_due(scrub_due),
      .scrub_result_valid(scrub_result_valid),
      .scrub_correctable(scrub_correctable),
      .scrub_uncorrectable(scrub_uncorrectable),
      .scrub_release(scrub_release),
      .wb_valid(wb_valid),
      .wb_req(wb_req),
      .wb_ready(wb_ready),
      .insert_event_valid(insert_event_valid),
      .insert_event_addr(insert_event_addr),
      .wb_release(wb_release),
      .scrub_busy(scrub_busy),
      .scrub_pos(scrub_pos),
      .scrub_pass(scrub_pass)
  );

  // read queue and data path stand-in: lookup answer, then the line's result
  int ready_percent;
  int lookup_delay;
  int read_latency;
  bit hold_read;
  int skip_percent;
  int ce_percent;
  int ue_percent;

  logic ready_draw;
  longint lookup_at;
  logic planned_skip;
  logic planned_ce;
  logic planned_ue;
  logic result_pending;
  longint result_at;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_draw <= 1'b0;
      lookup_at <= Never;
      planned_skip <= 1'b0;
      planned_ce <= 1'b0;
      planned_ue <= 1'b0;
      result_pending <= 1'b0;
      result_at <= Never;
    end else begin
      ready_draw <= ($urandom_range(99) < ready_percent);
      if (scrub_valid && scrub_ready) begin
        lookup_at <= cycle + longint'(lookup_delay);
        planned_skip <= ($urandom_range(99) < skip_percent);
        planned_ce <= ($urandom_range(99) < ce_percent);
        planned_ue <= ($urandom_range(99) < ue_percent);
      end
      if (scrub_lookup_valid && !scrub_skip) begin
        result_pending <= 1'b1;
        result_at <= cycle + longint'(read_latency);
      end
      if (scrub_result_valid) begin
        result_pending <= 1'b0;
      end
    end
  end

  assign scrub_ready = ready_draw;
  assign scrub_lookup_valid = (cycle == lookup_at);
  assign scrub_skip = planned_skip;
  assign scrub_result_valid = result_pending && (cycle >= result_at) && !hold_read;
  assign scrub_correctable = planned_ce;
  assign scrub_uncorrectable = planned_ue;

  // write queue stand-in: other inserts, the write-back's own insert and its entry's free
  int insert_percent;
  int match_percent;
  int wb_ready_percent;
  int free_delay;
  logic force_insert;
  eph_burst_addr_t force_addr;

  logic other_draw;
  eph_burst_addr_t other_addr;
  logic wb_ready_draw;
  logic free_pending;
  longint free_at;
  logic other_insert;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_draw <= 1'b0;
      other_addr <= '0;
      wb_ready_draw <= 1'b0;
      free_pending <= 1'b0;
      free_at <= Never;
    end else begin
      other_draw <= ($urandom_range(99) < insert_percent);
      other_addr <= ($urandom_range(
          99
      ) < match_percent) ? scrub_pos : scrub_pos + BurstAddrWidth'($urandom_range(
          1, 40
      ));
      wb_ready_draw <= ($urandom_range(99) < wb_ready_percent);
      if (wb_valid && wb_ready) begin
        free_pending <= 1'b1;
        free_at <= cycle + longint'(free_delay);
      end
      if (wb_release) begin
        free_pending <= 1'b0;
      end
    end
  end

  assign other_insert = other_draw || force_insert;
  assign wb_ready = wb_ready_draw && !other_insert;
  assign insert_event_valid = other_insert || (wb_valid && wb_ready);
  assign insert_event_addr = force_insert ? force_addr : (other_draw ? other_addr : wb_req.addr);
  assign wb_release = free_pending && (cycle == free_at);

  // lines seen at the ports
  typedef struct {
    eph_burst_addr_t addr;
    bit last;
    longint start;
    longint taken;
    longint inserted;
    bit skipped;
    longint result;
    bit ce;
    bit dropped;
    longint dropped_at;
    longint writeback;
    longint released;
    longint ended;
  } line_t;

  line_t lines[$];
  bit line_open;
  bit checking;

  // walk model
  eph_burst_addr_t walk_next;
  bit walk_restart;
  int passes;

  // the previous cycle, for the start conditions and the registered pulses
  bit valid_before;
  bit conditions_before;
  // only the range and the interval are read back
  /* verilator lint_off UNUSEDSIGNAL */
  eph_ecc_cfg_t cfg_before;
  /* verilator lint_on UNUSEDSIGNAL */
  bit end_before;
  bit last_before;
  logic [23:0] interval_at_start;

  `include "tb_common.svh"

  // a line takes the settings of the cycle in which it was started
  function automatic bit range_last(input eph_burst_addr_t addr);
    return BurstAddrWidth'(addr - cfg_before.scrub_base) == cfg_before.scrub_size - 1'b1;
  endfunction

  function automatic void open_line();
    line_t line;
    eph_burst_addr_t expected;
    expected = walk_restart ? cfg_before.scrub_base : walk_next;
    check(!line_open, "a line started while one is outstanding");
    check(conditions_before, "a line started outside its conditions");
    check(scrub_addr == expected, $sformatf("line at %0d, expected %0d", scrub_addr, expected));
    if (lines.size() > 0) begin
      check(cycle - lines[$].start >= longint'(interval_at_start), $sformatf(
            "line started %0d cycles after the previous, interval %0d",
            cycle - lines[$].start,
            interval_at_start
            ));
      check(cycle >= lines[$].ended + 2, "line started before the previous one ended");
    end
    line = '{
        addr: scrub_addr,
        last: range_last(scrub_addr),
        start: cycle,
        taken: Never,
        inserted: Never,
        skipped: 0,
        result: Never,
        ce: 0,
        dropped: 0,
        dropped_at: Never,
        writeback: Never,
        released: Never,
        ended: Never
    };
    lines.push_back(line);
    interval_at_start = cfg_before.scrub_interval;
    walk_restart = line.last;
    walk_next = scrub_addr + 1'b1;
    line_open = 1;
  endfunction

  function automatic void close_line();
    lines[$].ended = cycle;
    line_open = 0;
  endfunction

  // port rules, checked every cycle on the values before the edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      line_open = 0;
      walk_restart <= 1;
      valid_before <= 0;
      conditions_before <= 0;
      end_before <= 0;
      last_before <= 0;
    end else if (checking) begin
      automatic bit ended_now = 0;
      automatic bit last_now = 0;

      if (scrub_valid && !valid_before) open_line();
      check(!scrub_valid || (line_open && lines[$].taken == Never), "lookup outside a new line");
      if (line_open) check(scrub_pos == lines[$].addr, "scrub_pos is not the line's address");

      if (scrub_valid && scrub_ready) lines[$].taken = cycle;

      if (line_open && lines[$].taken != Never && lines[$].writeback == Never &&
          insert_event_valid && insert_event_addr == lines[$].addr && !(wb_valid && wb_ready) &&
          !lines[$].dropped) begin
        lines[$].dropped = 1;
        lines[$].dropped_at = cycle;
      end

      if (scrub_lookup_valid) begin
        check(line_open && lines[$].taken != Never && lines[$].inserted == Never,
              "lookup answer without a lookup");
        if (scrub_skip) begin
          lines[$].skipped = 1;
          ended_now = 1;
        end else begin
          lines[$].inserted = cycle;
        end
      end

      // the read's wait, cleared with its result
      if (line_open && lines[$].inserted != Never && lines[$].inserted < cycle &&
          lines[$].result == Never) begin
        check(scrub_due == (cycle - lines[$].inserted >= longint'(ecc_cfg.scrub_wait)), $sformatf(
              "scrub_due %0d after %0d cycles of wait %0d",
              scrub_due,
              cycle - lines[$].inserted,
              ecc_cfg.scrub_wait
              ));
      end else begin
        check(!scrub_due, "scrub_due without a waiting read");
      end

      if (scrub_result_valid) begin
        lines[$].result = cycle;
        lines[$].ce = scrub_correctable;
        if (!scrub_correctable || lines[$].dropped) ended_now = 1;
      end

      // a write-back follows the result at once, unless an insert to the line dropped it
      if (line_open && lines[$].result != Never && lines[$].result < cycle &&
          lines[$].ce && lines[$].writeback == Never && !ended_now) begin
        if (lines[$].dropped && lines[$].dropped_at < cycle) begin
          check(!wb_valid, "write-back offered after a matching insert");
        end else begin
          check(wb_valid, "no write-back for a correctable line");
          if (lines[$].dropped) ended_now = 1;
        end
      end else begin
        check(!wb_valid, "write-back offered without a correctable result");
      end

      if (wb_valid && wb_ready) begin
        lines[$].writeback = cycle;
        check(
            wb_req.addr == lines[$].addr && wb_req.writeback && wb_req.mask == '0 &&
              !wb_req.capture && wb_req.data == '0 && wb_req.tag == '0,
            "write-back request malformed");
      end

      if (scrub_release) begin
        check(
            lines.size() > 0 && lines[$].result != Never && lines[$].writeback == Never &&
              lines[$].released == Never && lines[$].ended == cycle - 1,
            "slot released outside the end of a read line");
        if (lines.size() > 0) lines[$].released = cycle;
      end else if (lines.size() > 0 && !line_open && lines[$].ended == cycle - 1 &&
                   lines[$].result != Never && lines[$].writeback == Never) begin
        fail("line ended without releasing its slot");
      end

      if (wb_release) begin
        check(line_open && lines[$].writeback != Never, "write-back freed without a write-back");
        ended_now = 1;
      end

      check(scrub_pass == (end_before && last_before), "scrub_pass not at the end of a pass");
      if (scrub_pass) passes++;

      check(scrub_busy == line_open, "scrub_busy does not follow the line");

      if (ended_now) begin
        last_now = lines[$].last;
        close_line();
      end

      valid_before <= scrub_valid;
      end_before <= ended_now;
      last_before <= last_now;
      cfg_before <= ecc_cfg;
      conditions_before <= ecc_cfg.scrub_enable && (ecc_cfg.scrub_size != '0) && init_done &&
          !init_busy && !fill_busy && power_active && !scrub_restart;
      if (scrub_restart) walk_restart <= 1;
    end
  end
  /* verilator lint_on BLKSEQ */

  task automatic quiet_environment();
    ready_percent = 100;
    lookup_delay = 2;
    read_latency = 20;
    hold_read = 0;
    skip_percent = 0;
    ce_percent = 0;
    ue_percent = 0;
    insert_percent = 0;
    match_percent = 0;
    wb_ready_percent = 100;
    free_delay = 30;
    force_insert = 0;
    force_addr = '0;
  endtask

  task automatic restart(input eph_burst_addr_t base, input logic [26:0] size,
                         input logic [23:0] interval);
    rst_n = 1'b0;
    checking = 0;
    quiet_environment();
    ecc_cfg = '0;
    ecc_cfg.check_enable = 1'b1;
    ecc_cfg.scrub_enable = 1'b1;
    ecc_cfg.scrub_base = base;
    ecc_cfg.scrub_size = size;
    ecc_cfg.scrub_interval = interval;
    ecc_cfg.scrub_wait = 16'd2048;
    scrub_restart = 1'b0;
    init_done = 1'b1;
    init_busy = 1'b0;
    fill_busy = 1'b0;
    power_active = 1'b1;
    lines.delete();
    passes = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    checking = 1;
  endtask

  task automatic pulse_restart();
    scrub_restart = 1'b1;
    wait_cycles(1);
    scrub_restart = 1'b0;
  endtask

  task automatic insert_write(input eph_burst_addr_t addr);
    force_insert = 1'b1;
    force_addr   = addr;
    wait_cycles(1);
    force_insert = 1'b0;
  endtask

  task automatic wait_lines(input int count, input int limit);
    for (int waited = 0; waited < limit; waited++) begin
      if (lines.size() >= count && !line_open && lines[count-1].ended < cycle - 1) return;
      wait_cycles(1);
    end
    fail($sformatf("%0d lines not done within %0d cycles (%0d seen)", count, limit, lines.size()));
  endtask

  task automatic wait_state(input bit busy, input int limit);
    for (int waited = 0; waited < limit; waited++) begin
      if (scrub_busy == busy) return;
      wait_cycles(1);
    end
    fail($sformatf("scrub_busy not %0d within %0d cycles", busy, limit));
  endtask

  // two passes over three lines, spaced by the interval, and the pass count
  task automatic case_walk();
    restart(27'd100, 27'd3, 24'd40);
    wait_lines(6, 400);
    wait_cycles(2);
    for (int i = 0; i < 6; i++) begin
      check(lines[i].addr == 27'd100 + 27'(i % 3), $sformatf("line %0d at %0d", i, lines[i].addr));
      check(lines[i].released != Never, $sformatf("line %0d slot not released", i));
      if (i > 0)
        check(lines[i].start - lines[i-1].start == 40, $sformatf(
              "line %0d started %0d after the previous", i, lines[i].start - lines[i-1].start));
    end
    check(passes == 2, $sformatf("%0d passes after two", passes));
    $display("walk: %0d lines, %0d passes", lines.size(), passes);
  endtask

  // a line longer than the interval delays the next start to its end
  task automatic case_interval_after_end();
    restart(27'd5, 27'd10, 24'd8);
    read_latency = 50;
    wait_lines(3, 400);
    for (int i = 1; i < 3; i++) begin
      check(lines[i].start == lines[i-1].ended + 2, $sformatf(
            "line %0d started %0d after the previous end", i, lines[i].start - lines[i-1].ended));
    end
    $display("interval after end: starts %0d, %0d, %0d", lines[0].start, lines[1].start,
             lines[2].start);
  endtask

  // an enable set before init is kept; each condition holds the start back
  task automatic case_conditions();
    restart(27'd0, 27'd4, 24'd4);
    init_done = 1'b0;
    wait_cycles(30);
    check(lines.size() == 0, "line started before init done");
    init_done = 1'b1;
    init_busy = 1'b1;
    wait_cycles(30);
    check(lines.size() == 0, "line started while init runs");
    init_busy = 1'b0;
    fill_busy = 1'b1;
    wait_cycles(30);
    check(lines.size() == 0, "line started during a fill");
    fill_busy = 1'b0;
    power_active = 1'b0;
    wait_cycles(30);
    check(lines.size() == 0, "line started outside the active state");
    ecc_cfg.scrub_size = '0;
    power_active = 1'b1;
    wait_cycles(30);
    check(lines.size() == 0, "line started with an empty range");
    ecc_cfg.scrub_size = 27'd4;
    wait_cycles(5);
    check(lines.size() == 1, "no line once every condition holds");
    // the outstanding line runs on when the bus leaves the active state
    read_latency = 60;
    wait_cycles(3);
    power_active = 1'b0;
    wait_lines(1, 200);
    wait_cycles(40);
    check(lines.size() == 1, "line started outside the active state");
    power_active = 1'b1;
    wait_lines(2, 200);
    $display("conditions: first line at cycle %0d", lines[0].start);
  endtask

  // clean, uncorrectable, correctable and mixed results
  task automatic case_results();
    restart(27'd200, 27'd64, 24'd4);
    ue_percent = 100;
    wait_lines(2, 300);
    check(lines[0].released != Never && lines[1].released != Never,
          "uncorrectable line not released");
    ce_percent = 100;
    wait_lines(lines.size() + 2, 500);
    check(lines[$].writeback != Never && lines[$-1].writeback != Never,
          "correctable line not written back");
    check(lines[$].ended - lines[$].writeback == longint'(free_delay),
          "line did not end at the entry's free");
    ue_percent = 0;
    wait_lines(lines.size() + 1, 300);
    check(lines[$].writeback != Never, "correctable line not written back");
    $display("results: %0d lines", lines.size());
  endtask

  // a lookup that finds an unissued write skips the line without a read
  task automatic case_skip();
    restart(27'd7, 27'd2, 24'd4);
    skip_percent = 100;
    wait_lines(3, 200);
    foreach (lines[i]) check(lines[i].skipped && lines[i].released == Never, "skip not taken");
    check(lines[2].addr == 27'd7, "walk did not move on over skipped lines");
    $display("skip: %0d lines skipped", lines.size());
  endtask

  // inserts to the line drop its write-back, in the lookup cycle, during the read and while
  // the write-back waits; an insert after the write-back changes nothing
  task automatic case_drop();
    restart(27'd300, 27'd16, 24'd4);
    ce_percent = 100;
    ready_percent = 0;
    wait_state(1, 20);
    ready_percent = 100;
    wait_cycles(1);
    insert_write(scrub_pos);
    wait_lines(1, 200);
    check(lines[0].taken == lines[0].dropped_at && lines[0].writeback == Never,
          "insert in the lookup cycle did not drop the write-back");

    wait_state(1, 50);
    hold_read = 1;
    wait_cycles(10);
    insert_write(scrub_pos + 1'b1);
    insert_write(scrub_pos);
    hold_read = 0;
    wait_lines(2, 200);
    check(lines[1].dropped && lines[1].writeback == Never && lines[1].released != Never,
          "insert during the read did not drop the write-back");

    wb_ready_percent = 0;
    wait_state(1, 50);
    while (!wb_valid) wait_cycles(1);
    wait_cycles(5);
    insert_write(scrub_pos);
    wait_lines(3, 200);
    check(lines[2].dropped && lines[2].writeback == Never && lines[2].released != Never,
          "insert while the write-back waits did not drop it");

    wb_ready_percent = 100;
    free_delay = 60;
    wait_state(1, 50);
    while (lines[$].writeback == Never) wait_cycles(1);
    wait_cycles(2);
    insert_write(scrub_pos);
    wait_lines(4, 200);
    check(!lines[3].dropped && lines[3].writeback != Never && lines[3].released == Never,
          "insert after the write-back changed the line");
    $display("drop: %0d lines", lines.size());
  endtask

  // a clear of scrub_enable or a restart leaves the outstanding line to run to its end
  task automatic case_enable_and_restart();
    restart(27'd40, 27'd8, 24'd4);
    ce_percent   = 100;
    read_latency = 40;
    wait_lines(2, 300);
    wait_state(1, 50);
    ecc_cfg.scrub_enable = 1'b0;
    wait_lines(3, 300);
    check(lines[2].writeback != Never, "line cut short by the enable clear");
    wait_cycles(100);
    check(lines.size() == 3, "line started with the enable clear");
    ecc_cfg.scrub_enable = 1'b1;
    pulse_restart();
    wait_lines(4, 300);
    check(lines[3].addr == 27'd40, "enable set again did not restart at the base");

    wait_state(1, 50);
    ecc_cfg.scrub_base = 27'd500;
    ecc_cfg.scrub_size = 27'd2;
    pulse_restart();
    wait_lines(5, 300);
    check(lines[4].addr == 27'd41 && lines[4].writeback != Never,
          "line outstanding at the restart changed");
    wait_lines(7, 300);
    check(lines[5].addr == 27'd500 && lines[6].addr == 27'd501,
          "restart did not take the new base");
    $display("enable and restart: %0d lines", lines.size());
  endtask

  // scrub_due after scrub_wait cycles of a waiting read
  task automatic case_due();
    restart(27'd0, 27'd4, 24'd4);
    ecc_cfg.scrub_wait = 16'd25;
    read_latency = 100;
    wait_lines(2, 400);
    ecc_cfg.scrub_wait = 16'd1;
    read_latency = 10;
    wait_lines(4, 400);
    $display("due: %0d lines", lines.size());
  endtask

  // everything at random, with the rules checked on every cycle
  task automatic case_random();
    restart(27'($urandom_range(0, 1000)), 27'($urandom_range(1, 9)), 24'($urandom_range(0, 30)));
    ecc_cfg.scrub_wait = 16'($urandom_range(1, 40));
    ready_percent = 60;
    lookup_delay = 2;
    skip_percent = 20;
    ce_percent = 50;
    ue_percent = 30;
    insert_percent = 30;
    match_percent = 15;
    wb_ready_percent = 50;
    for (int step = 0; step < 100; step++) begin
      read_latency = $urandom_range(3, 60);
      free_delay   = $urandom_range(1, 40);
      lookup_delay = $urandom_range(1, 2);
      power_active = ($urandom_range(9) != 0);
      if ($urandom_range(19) == 0) ecc_cfg.scrub_enable = !ecc_cfg.scrub_enable;
      if ($urandom_range(29) == 0) begin
        ecc_cfg.scrub_base = 27'($urandom_range(0, 1000));
        ecc_cfg.scrub_size = 27'($urandom_range(1, 9));
        ecc_cfg.scrub_interval = 24'($urandom_range(0, 30));
        pulse_restart();
      end
      wait_cycles($urandom_range(5, 60));
    end
    ecc_cfg.scrub_enable = 1'b1;
    power_active = 1'b1;
    wait_cycles(400);
    $display("random: %0d lines, %0d passes", lines.size(), passes);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    case_walk();
    case_interval_after_end();
    case_conditions();
    case_results();
    case_skip();
    case_drop();
    case_enable_and_restart();
    case_due();
    for (int run = 0; run < 5; run++) case_random();
    if (errors == 0) $display("PASS tb_eph_scrub");
    else $display("FAIL tb_eph_scrub: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb: watchdog");
  end

endmodule

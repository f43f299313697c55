  // A clearing write in cycle W against an event in cycle E: the bit stays set for W <= E and is clear for
  // W > E, and irq is high from E + 1 until W + 1 or the end of the trial.
  int irq_near[3];

  task automatic irq_check_trial(input string name, input logic [31:0] mask, input longint event_cycle,
                                 input longint clear_cycle);
    logic [31:0] status;
    longint last;
    longint offset = clear_cycle - event_cycle;
    bit kept = offset <= 0;
    longint rise = port_irq_rise(event_cycle - 4);
    longint fall = -1;

    u_apb.read_ok(RegIrqStatus, status);
    last = cycle - 3;
    for (longint c = rise; rise >= 0 && c <= last && port_irq.exists(c); c++)
      if (!port_irq[c]) begin
        fall = c;
        break;
      end
    $display("%s: %s event in cycle %0d, clear in %0d (%0d), irq high from %0d to %0d, status bit %0b", test_name, name,
             event_cycle, clear_cycle, offset, rise, fall < 0 ? last : fall - 1, (status & mask) != 0);
    if (offset >= -1 && offset <= 1) irq_near[offset+1]++;
    tb_check(((status & mask) != 0) == kept,
             $sformatf("%s: event in cycle %0d, clearing write in %0d: IRQ_STATUS bit %0b", name, event_cycle,
                       clear_cycle, (status & mask) != 0));
    tb_check(rise == event_cycle + 1, $sformatf("%s: event in cycle %0d, irq rose in %0d", name, event_cycle, rise));
    if (kept) tb_check(fall < 0, $sformatf("%s: irq fell in cycle %0d with the bit kept", name, fall));
    else tb_check(fall == clear_cycle + 1,
                  $sformatf("%s: clearing write in cycle %0d, irq fell in %0d", name, clear_cycle, fall));
    u_apb.write_ok(RegIrqStatus, mask);
  endtask

  function automatic void irq_sweep_start();
    foreach (irq_near[i]) irq_near[i] = 0;
  endfunction

  function automatic void irq_sweep_end(input string name);
    tb_check(irq_near[0] > 0 && irq_near[1] > 0 && irq_near[2] > 0,
             $sformatf("%s: clears one before, in and one after the event cycle: %0d, %0d, %0d", name, irq_near[0],
                       irq_near[1], irq_near[2]));
  endfunction

  // an order error record in the cycle the test chooses
  task automatic irq_order_error();
    irq_sweep_start();
    u_apb.write_ok(RegIrqEnable, IrqOrderError);
    for (int k = -2; k <= 2; k++) begin
      longint start;
      longint record_cycle;
      logic [31:0] unused;
      int from_index;
      u_apb.write_ok(RegIrqStatus, IrqOrderError);
      wait_cycles(4);
      from_index = port_record_cycle.size();
      start = cycle + 10;
      fork
        timing_drive(1, start, 1, 64'd5, 0);
        timing_access_at(start + k, 1'b1, RegIrqStatus, IrqOrderError, unused);
      join
      wait_cycles(6);
      record_cycle = port_record_cycle.size() > from_index ? port_record_cycle[from_index] : -1;
      irq_check_trial("ORDER_ERROR", IrqOrderError, record_cycle, start + k);
    end
    irq_sweep_end("ORDER_ERROR");
  endtask

  // the episode's first dropped record, found once, then the sweep
  task automatic irq_loss();
    longint start;
    longint episode;
    int dropped;
    int first_dropped;

    irq_sweep_start();
    timing_rearm();
    u_apb.write_ok(RegIrqEnable, IrqLoss);
    timing_episode(2, 0, '0, '0, start, episode, dropped);
    if (episode < 0) return;
    first_dropped = int'(episode - start);
    u_apb.write_ok(RegIrqStatus, IrqLoss);
    for (int k = -2; k <= 2; k++) begin
      wait_cycles(4);
      timing_episode(1, first_dropped + k, '0, '0, start, episode, dropped);
      if (episode < 0) continue;
      irq_check_trial("LOSS", IrqLoss, episode, start + first_dropped + k);
    end
    irq_sweep_end("LOSS");
  endtask

  // three records, so DISARM leaves a half burst whose last data phase is the entry to Done
  task automatic irq_capture_done();
    irq_sweep_start();
    u_apb.write_ok(RegIrqEnable, IrqCaptureDone);
    for (int k = -2; k <= 2; k++) begin
      longint start;
      longint disarm;
      longint predicted;
      longint last_data;
      int writes;
      int waited = 0;
      logic slverr;
      logic [31:0] unused;

      timing_rearm();
      start = cycle + 8;
      timing_drive(2, start, 3, 64'(u_streams.ts_base + start + 4), 1);
      wait_cycles(400);
      u_apb.write_ok(RegIrqStatus, IrqCaptureDone);
      wait_cycles(4);
      writes = port_wr_clock.size();
      u_apb.apb_write(RegCmd, CmdDisarm, slverr);
      disarm = cycle - 1;
      tb_check(!slverr, "DISARM refused");
      while (port_wr_clock.size() == writes && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (port_wr_clock.size() == writes) begin
        tb_error("no WR after DISARM");
        continue;
      end
      predicted = (port_wr_clock[writes] + longint'(cfg_timing.tcwl) + BurstPhases - 1) / 4;
      timing_access_at(predicted + k, 1'b1, RegIrqStatus, IrqCaptureDone, unused);
      wait_cycles(20);
      last_data = port_last(port_wrdata_cycle, disarm);
      tb_check(port_wr_clock.size() == writes + 1, $sformatf("%0d WRs after DISARM, one expected",
                                                             port_wr_clock.size() - writes));
      tb_check(last_data == predicted, $sformatf("last data phase in cycle %0d, the WR gives %0d", last_data,
                                                 predicted));
      irq_check_trial("CAPTURE_DONE", IrqCaptureDone, last_data, predicted + k);
    end
    irq_sweep_end("CAPTURE_DONE");
  endtask

  // the request is raised by the test, so r + phyupd_limit is known ahead
  task automatic irq_update_timeout();
    int delay;
    int limit;
    int waited;
    int late = 0;

    irq_sweep_start();
    upd_program(UpdatePrepareMin - 1, 0);
    wait_quiet(100);
    port_phyupd_req = -1;
    port_phyupd_ack = -1;
    u_phy.phyupd_begin(4095, waited);
    wait_cycles(16);
    u_phy.phyupd_end();
    delay = int'(port_phyupd_ack - port_phyupd_req);
    limit = delay >= 3 ? delay - 2 : delay - 1;
    $display("%s: ack %0d cycles after the request on an idle bus, limit set to %0d", test_name, delay, limit);
    if (limit < 1) begin
      tb_error($sformatf("ack delay %0d leaves no late limit, 0 turns the limit off", delay));
      return;
    end
    upd_program(limit, 0);
    u_apb.write_ok(RegIrqEnable, IrqUpdateTimeout);
    for (int k = -2; k <= 2; k++) begin
      longint request;
      logic [31:0] unused;
      wait_quiet(100);
      u_apb.write_ok(RegIrqStatus, IrqUpdateTimeout);
      wait_cycles(4);
      port_phyupd_req = -1;
      port_phyupd_ack = -1;
      request = cycle + 6;
      fork
        begin
          timing_wait_until(request);
          u_phy.phyupd_begin(4095, waited);
          wait_cycles(16);
          u_phy.phyupd_end();
        end
        timing_access_at(request + limit + k, 1'b1, RegIrqStatus, IrqUpdateTimeout, unused);
      join
      wait_cycles(8);
      if (port_phyupd_req != request) tb_error($sformatf("request first high in cycle %0d, raised for %0d",
                                                         port_phyupd_req, request));
      if (port_phyupd_ack - port_phyupd_req <= limit) begin
        $display("%s: ack %0d cycles after the request, on time, trial left out", test_name,
                 port_phyupd_ack - port_phyupd_req);
        continue;
      end
      late++;
      irq_check_trial("UPDATE_TIMEOUT", IrqUpdateTimeout, port_phyupd_req + limit, request + limit + k);
    end
    tb_check(late >= 3, $sformatf("only %0d of 5 requests had a late ack", late));
    irq_sweep_end("UPDATE_TIMEOUT");
    upd_program(int'(UpdateReset), 0);
  endtask

  // Each trial resets the block, because STATE.INIT_DONE rises only with the first table after reset. The
  // first trial finds the set cycle from the table's last command, five sweep the clear and two read STATE.
  localparam int InitLastWait = 160;

  task automatic irq_init_done();
    longint offset = -1;
    irq_sweep_start();
    for (int trial = 0; trial < 8; trial++) begin
      logic [31:0] reason;
      logic [31:0] state;
      logic [31:0] value;
      longint last_cycle;
      longint passed;
      longint event_cycle;
      longint target;
      int polls = 0;
      int waited = 0;
      eph_dfi_cmd_t entry;

      apply_reset();
      do begin
        u_apb.read_ok(RegState, state);
        polls++;
      end while (!(state & StatePhyReady) && polls < 1000);
      load_timing(reason);
      tb_check(reason == ErrNone, $sformatf("LOAD_TIMING refused, reason %0d", reason));
      u_apb.write_ok(RegIrqEnable, IrqInitDone);
      default_init_table(1);
      init_table[$].wait_clocks = InitLastWait;
      foreach (init_table[i]) begin
        entry.cmd = init_table[i].cmd;
        entry.bg = init_table[i].bg;
        entry.bank = init_table[i].bank;
        entry.addr = init_table[i].addr;
        u_apb.write_init_entry(i, entry, init_table[i].wait_clocks);
      end
      u_apb.write_ok(RegInitLen, 32'(init_table.size()));
      u_phy.u_device.expect_init(init_table);
      port_init_addr = init_table[$].addr;
      port_init_clock = -1;
      dmc_command(CmdRunInit, reason);
      tb_check(reason == ErrNone, $sformatf("RUN_INIT refused, reason %0d", reason));
      while (port_init_clock < 0 && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (port_init_clock < 0) begin
        tb_error("last init table command not seen");
        continue;
      end
      last_cycle = port_init_clock / 4;
      passed = (port_init_clock + InitLastWait) / 4;
      target = last_cycle + offset;
      if (trial >= 1 && trial <= 5) timing_write_at(target + trial - 3, RegIrqStatus, IrqInitDone);
      if (trial >= 6) timing_access_at(target + trial - 6, 1'b0, RegState, '0, value);
      wait_cycles(InitLastWait / 4 + 40);

      event_cycle = port_irq_rise(last_cycle) - 1;
      if (event_cycle < 0) begin
        tb_error("IRQ_STATUS.INIT_DONE never raised irq");
        continue;
      end
      tb_check(event_cycle + 1 >= passed,
               $sformatf("INIT_DONE shown from cycle %0d, the last wait passes in cycle %0d", event_cycle + 1, passed));
      $display("%s: last table command in cycle %0d, its wait passes in %0d, INIT_DONE set in %0d", test_name,
               last_cycle, passed, event_cycle);
      if (trial == 0) begin
        offset = event_cycle - last_cycle;
        u_apb.write_ok(RegIrqStatus, IrqInitDone);
      end else if (trial <= 5) irq_check_trial("INIT_DONE", IrqInitDone, event_cycle, target + trial - 3);
      else begin
        bit shown = target + trial - 6 > event_cycle;
        tb_check(((value & StateInitDone) != 0) == shown && ((value & StateInitBusy) != 0) == !shown,
                 $sformatf("STATE read in cycle %0d, INIT_DONE set in %0d: INIT_DONE %0b, INIT_BUSY %0b",
                           target + trial - 6, event_cycle, (value & StateInitDone) != 0,
                           (value & StateInitBusy) != 0));
        u_apb.write_ok(RegIrqStatus, IrqInitDone);
      end
    end
    irq_sweep_end("INIT_DONE");
  endtask

  task automatic test_irq_set_timing();
    set_watchdog(400_000);
    cfg_policy.idle_pd = 16'd0;
    cfg_policy.idle_sr = 16'd0;
    cfg_buffer = cap_buffer(0, 4096, 0, 0);
    port_start();
    irq_init_done();
    irq_update_timeout();
    timing_rearm();
    irq_order_error();
    irq_loss();
    irq_capture_done();
  endtask

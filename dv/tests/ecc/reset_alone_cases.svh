  // port outputs in the cycles that reset is applied
  bit ra_watch = 0;
  int ra_reset_cycles = 0;
  int ra_irq_cycles = 0;

  always @(posedge clk)
    if (ra_watch && !rst_n) begin
      ra_reset_cycles++;
      if (irq !== 1'b0) ra_irq_cycles++;
    end

  // Reset alone on an idle block that holds ECC state: a pending interrupt, both logs, the counters,
  // an armed injection, FILL_DONE and a scrub position. An APB read and an AXI read and write start
  // with the release.
  task automatic test_ecc_reset_idle();
    eph_burst_addr_t b = ecc_line(4, 2, 1900);
    logic [31:0] data;
    logic [31:0] reason;
    logic [31:0] status;
    logic slverr;
    eph_axi_txn read_after;
    eph_axi_txn write_after;
    longint done;
    int apb_first = -1;
    int ar_first = -1;
    int aw_first = -1;
    int corrected;
    int flagged;

    set_watchdog(300_000);
    sc_bring_up(ScBase, 4);
    sc_prefill(ScBase, 4);
    ecc_plant(b, random_line());
    ecc_flip(b, 2, 7);
    ecc_flip(b, 9, 1, 2);
    u_apb.write_ok(RegIrqEnable, IrqEccUncorrectable | IrqEccCorrected | IrqFillDone);

    // ECC state away from its reset values
    ecc_read_expect(b, 1, "read before the reset", corrected, flagged);
    ecc_plant(ecc_line(5, 2, 1900), random_line());
    ecc_rmw_expect(ecc_line(5, 2, 1900), random_line(), ecc_partial_strobes(), "partial write before the reset");
    fl_fill(reason);
    ecc_expect(reason == ErrNone, $sformatf("FILL refused, reason %0d", reason));
    fl_wait_done(20_000, done);
    sc_control(1, 5);
    sc_wait_passes(1, 20_000);
    sc_stop(5);
    u_apb.write_ok(RegEccInjectData, 32'h0000_0100);
    u_apb.write_ok(RegEccInject, ecc_inject_word(8'h00, 3, 1));
    u_apb.read_ok(RegEccStatus, status);
    ecc_expect(status == (EccStatusFillDone | EccStatusInjectArmed),
               $sformatf("ECC_STATUS %08h before the reset", status));
    wait_cycles(200);
    ecc_expect(irq, "irq low before the reset with interrupts pending");

    // reset applied on its own
    ra_reset_cycles = 0;
    ra_irq_cycles = 0;
    ra_watch = 1;
    rst_n <= 1'b0;
    wait_cycles(16);
    ra_watch = 0;
    ecc_expect(ra_reset_cycles >= 15 && ra_irq_cycles == 0,
               $sformatf("irq high in %0d of %0d cycles with reset applied", ra_irq_cycles, ra_reset_cycles));

    // an APB read and an AXI read and write from the release on
    read_after = u_axi.new_read(ecc_id(), byte_of(b), 1);
    rst_n <= 1'b1;
    u_axi.start_read(read_after);
    start_line_write(ecc_id(), ecc_line(6, 2, 1900), random_line(), '1, write_after);
    fork
      u_apb.apb_read(RegId, data, slverr);
      for (int c = 0; c < 8; c++) begin
        @(posedge clk);
        if (apb_psel && apb_penable && apb_pready && apb_first < 0) apb_first = c;
        if (s_axi_arvalid && s_axi_arready && ar_first < 0) ar_first = c;
        if (s_axi_awvalid && s_axi_awready && aw_first < 0) aw_first = c;
      end
    join
    $display("%s: first cycles after release: APB access done in %0d, AR in %0d, AW in %0d", test_name, apb_first,
             ar_first, aw_first);
    ecc_expect(data == IdValue && !slverr, "APB read in the first cycle after reset failed");

    // the synchronizer's second edge ends reset, so an access phase there is the first allowed
    ecc_expect(apb_first == 2, $sformatf("APB access completed in cycle %0d after the release, expected 2", apb_first));
    ecc_expect(ar_first >= 0 && ar_first <= 2, $sformatf("AR accepted in cycle %0d after the release", ar_first));
    ecc_expect(aw_first >= 0 && aw_first <= 2, $sformatf("AW accepted in cycle %0d after the release", aw_first));
    wait_done(read_after, 500);
    wait_done(write_after, 500);
    ecc_expect(read_after.resp.size() == 2 && read_after.resp[0] == RespSlverr && read_after.resp[1] == RespSlverr &&
               read_after.data[0] == '0 && read_after.data[1] == '0,
               "read right after reset not answered SLVERR with zero data");
    ecc_expect(write_after.bresp == RespSlverr, "write right after reset not answered SLVERR");
    er_expect_reset_values();
    reset_expect_values(test_name);
    ecc_expect(!irq, "irq high after reset");
  endtask

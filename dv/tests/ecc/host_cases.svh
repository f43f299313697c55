  // reset values and a clean read of a planted line
  task automatic test_ecc_registers();
    logic [11:0] status_regs[10] = '{RegEccCorrected, RegEccUncorrectable, RegEccCeAddr, RegEccCeInfo, RegEccUeAddr,
                                     RegEccUeInfo, RegEccStatus, RegScrubPos, RegScrubPasses, RegRmwCount};
    eph_burst_addr_t b = ecc_line(0);
    ecc_counts_t start;
    int corrected;
    int flagged;

    ecc_reg_expect(RegEccCtrl, EccCtrlReset, "ECC_CTRL");
    ecc_reg_expect(RegEccInject, 0, "ECC_INJECT");
    ecc_reg_expect(RegEccInjectData, 0, "ECC_INJECT_DATA");
    ecc_reg_expect(RegScrubInterval, ScrubIntervalReset, "SCRUB_INTERVAL");
    ecc_reg_expect(RegScrubWait, ScrubWaitReset, "SCRUB_WAIT");
    ecc_reg_expect(RegScrubBase, 0, "SCRUB_BASE");
    ecc_reg_expect(RegScrubSize, 0, "SCRUB_SIZE");
    foreach (status_regs[i]) ecc_reg_expect(status_regs[i], 0, $sformatf("register 0x%03x", status_regs[i]));

    // fields
    ecc_reg_write(RegEccCtrl, 32'hffff_ffff);
    ecc_reg_expect(RegEccCtrl, 32'hffff_0003, "ECC_CTRL after writing ones");
    ecc_reg_write(RegEccInject, 32'hfffe_ffff);
    ecc_reg_expect(RegEccInject, 32'h0000_0fff, "ECC_INJECT after writing ones without arm");
    ecc_reg_write(RegEccInject, 0);
    ecc_reg_write(RegEccCtrl, EccCtrlReset);

    bring_up();
    ecc_counts(start);
    ecc_plant(b, random_line());
    ecc_read_expect(b, 1, "clean read", corrected, flagged);
    ecc_expect_steps(start, 0, 0, 1, 0, "clean read");
    ecc_expect_log_empty(0, "clean read");
    ecc_expect_log_empty(1, "clean read");
  endtask

  // single-bit errors in data and check bits: corrected data with OKAY, counts, the first-error log,
  // and ECC_CORRECTED in IRQ_STATUS once per crossing of ce_threshold
  task automatic test_ecc_host_corrected();
    eph_burst_addr_t lines[6];
    ecc_counts_t start;
    ecc_line_t stored;
    eph_ecc_ref_pkg::ref_ecc_find_t first;
    int corrected;
    int flagged;
    int data_bit = $urandom_range(31);

    set_watchdog(400_000);
    ecc_bring_up();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i);
      ecc_plant(lines[i], random_line());
    end
    u_apb.write_ok(RegIrqEnable, IrqEccCorrected);

    // threshold 0 never raises the interrupt
    ecc_counts(start);
    ecc_flip(lines[0], 3, data_bit);
    stored = ecc_stored(lines[0]);
    first = eph_ecc_ref_pkg::ecc_ref_find(stored, 0);
    ecc_read_expect(lines[0], 1, "data bit", corrected, flagged);
    ecc_expect(corrected == 1 && flagged == 0, "model: one correctable codeword");
    ecc_expect_steps(start, 1, 0, 1, 0, "data bit");
    ecc_expect_log(0, lines[0], 3, eph_ecc_ref_pkg::RefEccColumns[data_bit], EccSourceHost, 0, "data bit");
    ecc_expect(first.syndrome == eph_ecc_ref_pkg::RefEccColumns[data_bit], "model: data column syndrome");
    ecc_expect_log_empty(1, "data bit");
    ecc_expect(!irq, "irq pin with ce_threshold 0");
    ecc_expect_irq(IrqEccCorrected, 0, "threshold 0");

    // a host read leaves DRAM as it was
    ecc_expect(ecc_stored(lines[0]) === stored, "a host read changed the stored line");

    // the log holds its first codeword
    ecc_set_ctrl(1, 0, 3);
    ecc_flip(lines[1], 9, 32 + 6);
    ecc_read_expect(lines[1], 1, "check bit", corrected, flagged);
    ecc_expect_steps(start, 2, 0, 2, 0, "check bit");
    ecc_expect_log(0, lines[0], 3, eph_ecc_ref_pkg::RefEccColumns[data_bit], EccSourceHost, 0,
                   "log after a second error");
    ecc_expect(!irq, "irq pin below the threshold");
    ecc_expect_irq(IrqEccCorrected, 0, "below the threshold");

    // two codewords of one line cross the threshold of 3
    ecc_flip(lines[2], 0, 17);
    ecc_flip(lines[2], 12, 32);
    ecc_read_expect(lines[2], 1, "two codewords", corrected, flagged);
    ecc_expect(corrected == 2, "model: two correctable codewords");
    ecc_expect_steps(start, 4, 0, 3, 0, "two codewords");
    ecc_expect(irq, "irq pin after the crossing");
    ecc_expect_irq(IrqEccCorrected, IrqEccCorrected, "crossing");
    wait_cycles(2);
    ecc_expect(!irq, "irq pin after the clear");

    // no second interrupt past the threshold
    ecc_flip(lines[3], 15, 31);
    ecc_read_expect(lines[3], 1, "past the threshold", corrected, flagged);
    ecc_expect_steps(start, 5, 0, 4, 0, "past the threshold");
    ecc_expect_irq(IrqEccCorrected, 0, "past the threshold");

    // a cleared log takes the next one
    ecc_clear_logs();
    ecc_expect_log_empty(0, "after ECC_LOG_CLEAR");
    ecc_flip(lines[4], 7, 32 + 2);
    ecc_read_expect(lines[4], 1, "after the clear", corrected, flagged);
    ecc_expect_log(0, lines[4], 7, 8'h04, EccSourceHost, 0, "after the clear");

    // COUNTER_CLEAR restarts the count, so the threshold is crossed again
    u_apb.write_ok(RegCounterClear, 32'h1);
    ecc_reg_expect(RegEccCorrected, 0, "ECC_CORRECTED after COUNTER_CLEAR");
    ecc_flip(lines[5], 1, 0);
    ecc_flip(lines[5], 2, 1);
    ecc_flip(lines[5], 8, 2);
    ecc_read_expect(lines[5], 1, "after COUNTER_CLEAR", corrected, flagged);
    ecc_reg_expect(RegEccCorrected, 3, "ECC_CORRECTED after three");
    ecc_expect_irq(IrqEccCorrected, IrqEccCorrected, "crossing after COUNTER_CLEAR");
    u_apb.write_ok(RegIrqEnable, 0);
  endtask

  // uncorrectable and poisoned codewords: SLVERR on the R beat that holds one, the other beat OKAY,
  // the UE log and interrupt, and no HOST_READS or LAT_SUM for the burst
  task automatic test_ecc_host_uncorrectable();
    eph_burst_addr_t lines[4];
    ecc_counts_t start;
    int corrected;
    int flagged;
    logic [7:0] syndrome;

    set_watchdog(300_000);
    ecc_bring_up();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i, 2);
      ecc_plant(lines[i], random_line());
    end
    u_apb.write_ok(RegIrqEnable, IrqEccUncorrectable);

    // two data bits in codeword 10, in the upper R beat, and a correctable one in the lower
    ecc_counts(start);
    ecc_flip(lines[0], 10, 4, 20);
    ecc_flip(lines[0], 2, 9);
    syndrome = eph_ecc_ref_pkg::RefEccColumns[4] ^ eph_ecc_ref_pkg::RefEccColumns[20];
    ecc_read_expect(lines[0], 1, "double in the upper beat", corrected, flagged);
    ecc_expect(corrected == 1 && flagged == 1, "model: one of each");
    ecc_expect_steps(start, 1, 1, 0, 0, "double in the upper beat");
    ecc_expect_log(1, lines[0], 10, syndrome, EccSourceHost, 0, "double in the upper beat");
    ecc_expect_log(0, lines[0], 2, eph_ecc_ref_pkg::RefEccColumns[9], EccSourceHost, 0,
                   "correctable beside it");
    ecc_expect(irq, "irq pin after an uncorrectable read");
    ecc_expect_irq(IrqEccUncorrectable, IrqEccUncorrectable, "double in the upper beat");

    // a poisoned codeword in the lower beat; the log keeps the first
    ecc_poison(lines[1], 5);
    ecc_read_expect(lines[1], 1, "poisoned in the lower beat", corrected, flagged);
    ecc_expect_steps(start, 1, 2, 0, 0, "poisoned in the lower beat");
    ecc_expect_log(1, lines[0], 10, syndrome, EccSourceHost, 0, "log held");
    ecc_expect_irq(IrqEccUncorrectable, 0, "a held log raises nothing");

    // cleared, the log takes the poisoned codeword with its poisoned bit
    u_apb.write_ok(RegEccLogClear, EccLogClearUncorrectable);
    ecc_expect_log_empty(1, "after clearing the UE log");
    ecc_expect_log(0, lines[0], 2, eph_ecc_ref_pkg::RefEccColumns[9], EccSourceHost, 0,
                   "CE log kept by a UE clear");
    ecc_read_expect(lines[1], 1, "poisoned again", corrected, flagged);
    ecc_expect_log(1, lines[1], 5, eph_ecc_ref_pkg::RefEccPoison, EccSourceHost, 1, "poisoned");
    ecc_expect_irq(IrqEccUncorrectable, IrqEccUncorrectable, "poisoned");

    // both beats flagged, and a counted read after them
    ecc_flip(lines[2], 0, 32, 33);
    ecc_flip(lines[2], 15, 0, 39);
    ecc_read_expect(lines[2], 1, "both beats", corrected, flagged);
    ecc_expect(flagged == 2, "model: both beats flagged");
    ecc_expect_steps(start, 1, 5, 0, 0, "both beats");
    ecc_read_expect(lines[3], 1, "clean after errors", corrected, flagged);
    ecc_expect_steps(start, 1, 5, 1, 0, "clean after errors");
    u_apb.write_ok(RegIrqEnable, 0);
  endtask

  // every double-bit error is flagged, in data, in check bits and across both, and never corrected;
  // all-zero and all-one beats are flagged too
  task automatic test_ecc_double_detect();
    ecc_counts_t start;
    int corrected;
    int flagged;
    int expected_flagged = 0;
    int rounds = 24;
    void'($value$plusargs("rounds=%d", rounds));

    set_watchdog(200_000 + 8000 * rounds);
    ecc_bring_up();
    ecc_counts(start);
    for (int round = 0; round < rounds; round++) begin
      eph_burst_addr_t b = ecc_line(round, 3, 700);
      int kind = round % 3;
      int bit_a = kind == 1 ? 32 + $urandom_range(7) : $urandom_range(31);
      int bit_b;
      do bit_b = kind == 0 ? $urandom_range(31) : 32 + $urandom_range(7); while (bit_b == bit_a);
      ecc_plant(b, random_line());
      ecc_flip(b, $urandom_range(15), bit_a, bit_b);
      ecc_read_expect(b, 1, $sformatf("double, bits %0d and %0d", bit_a, bit_b), corrected, flagged);
      ecc_expect(corrected == 0 && flagged == 1, "model: a double flagged");
      expected_flagged++;
    end

    // beats read as all zeros and all ones
    for (int value = 0; value < 2; value++) begin
      eph_burst_addr_t b = ecc_line(value, 0, 760);
      ecc_line_t line = eph_ecc_ref_pkg::ecc_ref_encode_line(random_line());
      line[40*(4+value)+:40] = value != 0 ? '1 : '0;
      ecc_plant_stored(b, line);
      ecc_read_expect(b, 1, value ? "all-one beat" : "all-zero beat", corrected, flagged);
      ecc_expect(flagged == 1, "model: constant beats flagged");
      expected_flagged++;
    end
    ecc_expect_steps(start, 0, expected_flagged, 0, 0, "doubles");
  endtask

  // with check_enable clear a host read returns what DRAM holds with OKAY and counts nothing
  task automatic test_ecc_check_disabled();
    eph_burst_addr_t lines[3];
    logic [LineBits-1:0] raw;
    ecc_counts_t start;
    eph_axi_txn t;
    int corrected;
    int flagged;

    set_watchdog(200_000);
    ecc_bring_up();
    foreach (lines[i]) begin
      lines[i] = ecc_line(i, 0);
      ecc_plant(lines[i], random_line());
    end
    ecc_flip(lines[0], 6, 11);
    ecc_flip(lines[1], 9, 3, 35);
    ecc_poison(lines[2], 14);

    ecc_set_ctrl(0);
    ecc_counts(start);
    foreach (lines[i]) begin
      raw = dram_read_line(lines[i]);
      ecc_read(lines[i], t);
      ecc_check_read(t, raw, RespOkay, RespOkay, $sformatf("unchecked line %0d", i));
    end
    ecc_expect_steps(start, 0, 0, 3, 0, "unchecked");
    ecc_expect_log_empty(0, "unchecked");
    ecc_expect_log_empty(1, "unchecked");
    ecc_expect_irq(IrqEccCorrected | IrqEccUncorrectable, 0, "unchecked");

    ecc_set_ctrl(1);
    foreach (lines[i]) ecc_read_expect(lines[i], 1, $sformatf("checked line %0d", i), corrected, flagged);
    ecc_expect_steps(start, 1, 2, 4, 0, "checked again");
  endtask

  // ECC_INJECT on host writes: data and check bits, the beat, arm clearing once the write is sent,
  // and what a read finds
  typedef struct {
    logic [31:0] data_bits;
    logic [7:0] check_bits;
    int beat;
    bit flagged;
  } ecc_injection_t;

  task automatic test_ecc_inject();
    ecc_injection_t cases[5] = '{
        '{32'h0000_0001, 8'h00, 4, 0},
        '{32'h0000_0000, 8'h80, 15, 0},
        '{32'h0000_0300, 8'h00, 7, 1},
        '{32'h0001_0000, 8'h01, 8, 1},
        '{32'h8000_0000, 8'h00, 0, 0}
    };
    ecc_counts_t start;
    logic [31:0] word;
    int corrected;
    int flagged;

    set_watchdog(300_000);
    ecc_bring_up();
    ecc_counts(start);
    foreach (cases[i]) begin
      eph_burst_addr_t b = ecc_line(i, 1, 800);
      eph_burst_addr_t next = ecc_line(i + 8, 1, 800);
      logic [LineBits-1:0] data = random_line();
      logic [LineBits-1:0] next_data = random_line();
      ecc_line_t want;
      eph_axi_txn t;

      ecc_inject(cases[i].data_bits, cases[i].check_bits, cases[i].beat);
      ecc_reg_expect(RegEccInject, ecc_inject_word(cases[i].check_bits, cases[i].beat, 1), "ECC_INJECT armed");
      u_apb.read_ok(RegEccStatus, word);
      ecc_expect((word & EccStatusInjectArmed) != 0, "ECC_STATUS.inject_armed after arming");
      ecc_write(b, data, '1, t);
      ecc_write(next, next_data, '1, t);
      ecc_drain();
      ecc_reg_expect(RegEccInject, ecc_inject_word(cases[i].check_bits, cases[i].beat, 0),
                     "ECC_INJECT after the write");
      u_apb.read_ok(RegEccStatus, word);
      ecc_expect((word & EccStatusInjectArmed) == 0, "ECC_STATUS.inject_armed after the write");

      want = eph_ecc_ref_pkg::ecc_ref_inject(eph_ecc_ref_pkg::ecc_ref_encode_line(data), cases[i].beat, cases[i].data_bits,
                                             cases[i].check_bits);
      ecc_expect_stored(b, want, $sformatf("injection %0d", i));
      ecc_expect_stored(next, eph_ecc_ref_pkg::ecc_ref_encode_line(next_data), $sformatf("write after injection %0d", i));
      ecc_read_expect(b, 1, $sformatf("injection %0d", i), corrected, flagged);
      ecc_expect(flagged == int'(cases[i].flagged) && corrected == int'(!cases[i].flagged),
                 $sformatf("model: injection %0d outcome", i));
    end
    ecc_expect_steps(start, 3, 2, -1, 0, "injections");
    ecc_expect_log(0, ecc_line(0, 1, 800), 4, eph_ecc_ref_pkg::RefEccColumns[0], EccSourceHost, 0,
                   "first injection");
    ecc_expect_log(1, ecc_line(2, 1, 800), 7,
                   eph_ecc_ref_pkg::RefEccColumns[8] ^ eph_ecc_ref_pkg::RefEccColumns[9], EccSourceHost, 0,
                   "first double injection");
  endtask

  // ECC_INJECT written again at a swept delay after the WR of the injected write. Written before
  // that write's fetch it replaces the open arm, and written later it arms the next write, also
  // while the first write's data is still on its way. The re-arm is a single write of ECC_INJECT,
  // so both arms share the data bits and differ in beat and check bits.
  task automatic test_ecc_inject_rearm();
    localparam int Delays = 20;
    localparam logic [31:0] DataBits = 32'h0000_0010;
    int outcome[Delays];
    int replaced = 0;
    int next_armed = 0;
    int first_next = -1;
    logic [31:0] word;

    set_watchdog(400_000);
    ecc_bring_up();
    u_apb.write_ok(RegEccInjectData, DataBits);
    for (int delay = 0; delay < Delays; delay++) begin
      eph_burst_addr_t x = ecc_line(2 * delay, 1, 1200);
      eph_burst_addr_t y = ecc_line(2 * delay + 1, 1, 1200);
      eph_dram_addr_t dx = map_burst(x, cfg_hash);
      logic [LineBits-1:0] x_data = random_line();
      logic [LineBits-1:0] y_data = random_line();
      int first_beat = delay % 16;
      int second_beat = (delay + 5) % 16;
      logic [7:0] first_check = 8'h01;
      logic [7:0] second_check = 8'h20;
      ecc_line_t x_first;
      ecc_line_t x_second;
      ecc_line_t y_second;
      ecc_line_t y_clean;
      ecc_line_t x_seen;
      ecc_line_t y_seen;
      eph_axi_txn tx;
      eph_axi_txn ty;
      longint from = 4 * cycle;

      u_apb.write_ok(RegEccInject, ecc_inject_word(first_check, first_beat, 1));
      start_line_write(ecc_id(), x, x_data, '1, tx);
      while (find_command(from, CmdWr, int'(dx.bg), int'(dx.bank), int'(dx.row), int'(dx.col)) < 0 &&
             4 * cycle - from < 80_000)
        @(posedge clk);
      wait_cycles(delay);
      u_apb.write_ok(RegEccInject, ecc_inject_word(second_check, second_beat, 1));
      wait_done(tx);
      ecc_write(y, y_data, '1, ty);
      ecc_drain();
      ecc_reg_expect(RegEccInject, ecc_inject_word(second_check, second_beat, 0),
                     $sformatf("delay %0d: ECC_INJECT after both writes", delay));
      u_apb.read_ok(RegEccStatus, word);
      ecc_expect((word & EccStatusInjectArmed) == 0,
                 $sformatf("delay %0d: ECC_STATUS.inject_armed after both writes", delay));

      x_first = eph_ecc_ref_pkg::ecc_ref_inject(eph_ecc_ref_pkg::ecc_ref_encode_line(x_data), first_beat, DataBits, first_check);
      x_second = eph_ecc_ref_pkg::ecc_ref_inject(eph_ecc_ref_pkg::ecc_ref_encode_line(x_data), second_beat, DataBits, second_check);
      y_second = eph_ecc_ref_pkg::ecc_ref_inject(eph_ecc_ref_pkg::ecc_ref_encode_line(y_data), second_beat, DataBits, second_check);
      y_clean = eph_ecc_ref_pkg::ecc_ref_encode_line(y_data);
      x_seen = ecc_stored(x);
      y_seen = ecc_stored(y);
      if (x_seen === x_second && y_seen === y_clean) begin
        outcome[delay] = 1;
        replaced++;
      end else if (x_seen === x_first && y_seen === y_second) begin
        outcome[delay] = 2;
        next_armed++;
        if (first_next < 0) first_next = delay;
      end else begin
        outcome[delay] = 0;
        ecc_expect(0, $sformatf("delay %0d: second arm %s, first arm %s", delay,
                                y_seen === y_second ? "on the next write" : y_seen === y_clean ? "lost" : "garbled",
                                x_seen === x_first ? "on its write" : x_seen === x_second ? "replaced" : "garbled"));
      end
    end
    $display("%s: outcomes by delay %p", test_name, outcome);

    // Arms written before the fetch must replace the open one and later ones arm the next write,
    // and at least six delays follow the fetch, which covers the cycles up to the first write's send.
    ecc_expect(replaced > 0 && first_next > 0 && Delays - first_next >= 6,
               $sformatf("the sweep did not span the fetch: %0d replaced, first next-write arm at delay %0d",
                         replaced, first_next));
    for (int delay = 0; delay < Delays; delay++)
      ecc_expect(outcome[delay] == (first_next >= 0 && delay >= first_next ? 2 : 1),
                 $sformatf("delay %0d: outcome %0d out of order", delay, outcome[delay]));
  endtask

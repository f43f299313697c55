  // shared state and helpers of the ECC build's tests
  int unsigned ecc_checks = 0;
  int ecc_next_id = 0;

  typedef logic [eph_ecc_ref_pkg::RefEccStoredBits-1:0] ecc_line_t;

  typedef struct {
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] host_reads;
    logic [63:0] lat_sum;
    logic [31:0] lat_max;
    logic [31:0] rmw;
  } ecc_counts_t;

  typedef struct {
    logic [31:0] addr;
    logic [31:0] info;
  } ecc_log_t;

  function automatic void ecc_expect(input bit condition, input string what);
    ecc_checks++;
    if (!condition) tb_error($sformatf("ecc: %s", what));
  endfunction

  function automatic int ecc_id();
    ecc_next_id = (ecc_next_id + 1) % 16;
    return ecc_next_id;
  endfunction

  // lines away from each other's rows and banks unless a test wants them close
  function automatic eph_burst_addr_t ecc_line(input int index, input int bank = 1, input int row = 600);
    return burst_of(index % BankGroups, bank, row + index / BankGroups, 5 + index % 7, cfg_hash);
  endfunction

  // stored codewords of a line, stuck bits applied as a RD would see them
  function automatic ecc_line_t ecc_stored(input eph_burst_addr_t b);
    return ecc_line_t'(dram_read_stored(b));
  endfunction

  function automatic void ecc_plant(input eph_burst_addr_t b, input logic [LineBits-1:0] data);
    dram_write_line(b, data);
  endfunction

  function automatic void ecc_plant_stored(input eph_burst_addr_t b, input ecc_line_t line);
    eph_dram_addr_t d = map_burst(b, cfg_hash);
    u_phy.u_device.backdoor_write_stored(int'(d.bank) * BankGroups + int'(d.bg), int'(d.row), int'(d.col),
                                         line);
  endfunction

  // codeword bit 0..31 is data, 32..39 the check bits
  function automatic void ecc_flip(input eph_burst_addr_t b, input int beat, input int bit_a, input int bit_b = -1);
    logic [eph_ecc_ref_pkg::RefEccBeatBits-1:0] bits = '0;
    bits[bit_a] = 1'b1;
    if (bit_b >= 0) bits[bit_b] = 1'b1;
    dram_flip(b, beat, bits);
  endfunction

  // the poison pattern over a stored codeword, as a read-modify-write leaves it
  function automatic void ecc_poison(input eph_burst_addr_t b, input int beat);
    dram_flip(b, beat, {eph_ecc_ref_pkg::RefEccPoison, 32'd0});
  endfunction

  function automatic void ecc_stick(input eph_burst_addr_t b, input int beat, input int bit_index, input bit value);
    logic [eph_ecc_ref_pkg::RefEccBeatBits-1:0] bits = '0;
    bits[bit_index] = 1'b1;
    dram_stick(b, beat, bits, value ? bits : '0);
  endfunction

  // the register helpers
  task automatic ecc_reg_write(input logic [11:0] addr, input logic [31:0] data);
    u_apb.write_ok(addr, data);
  endtask

  task automatic ecc_reg_read(input logic [11:0] addr, output logic [31:0] data);
    u_apb.read_ok(addr, data);
  endtask

  task automatic ecc_reg_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    u_apb.read_ok(addr, data);
    ecc_expect(data == want, $sformatf("%s reads 0x%08x, expected 0x%08x", what, data, want));
  endtask

  task automatic ecc_set_ctrl(input bit check_enable, input bit scrub_enable = 0, input int ce_threshold = 0);
    u_apb.write_ok(RegEccCtrl, ecc_ctrl_word(check_enable, scrub_enable, ce_threshold));
  endtask

  task automatic ecc_counts(output ecc_counts_t c);
    u_apb.read_ok(RegEccCorrected, c.corrected);
    u_apb.read_ok(RegEccUncorrectable, c.uncorrectable);
    u_apb.read_ok(RegHostReads, c.host_reads);
    read_status64(RegLatSumLo, c.lat_sum);
    u_apb.read_ok(RegLatMax, c.lat_max);
    u_apb.read_ok(RegRmwCount, c.rmw);
  endtask

  // counter steps from a snapshot; -1 leaves a counter unchecked
  task automatic ecc_expect_steps(input ecc_counts_t start, input int corrected, input int uncorrectable,
                                  input int host_reads, input int rmw, input string what);
    ecc_counts_t now;
    ecc_counts(now);
    if (corrected >= 0)
      ecc_expect(now.corrected - start.corrected == corrected,
                 $sformatf("%s: ECC_CORRECTED rose by %0d, expected %0d", what, now.corrected - start.corrected,
                           corrected));
    if (uncorrectable >= 0)
      ecc_expect(now.uncorrectable - start.uncorrectable == uncorrectable,
                 $sformatf("%s: ECC_UNCORRECTABLE rose by %0d, expected %0d", what,
                           now.uncorrectable - start.uncorrectable, uncorrectable));
    if (host_reads >= 0) begin
      ecc_expect(now.host_reads - start.host_reads == host_reads,
                 $sformatf("%s: HOST_READS rose by %0d, expected %0d", what, now.host_reads - start.host_reads,
                           host_reads));
      if (host_reads == 0)
        ecc_expect(now.lat_sum == start.lat_sum && now.lat_max == start.lat_max,
                   $sformatf("%s: LAT_SUM or LAT_MAX moved for a read that is not counted", what));
    end
    if (rmw >= 0)
      ecc_expect(now.rmw - start.rmw == rmw,
                 $sformatf("%s: RMW_COUNT rose by %0d, expected %0d", what, now.rmw - start.rmw, rmw));
  endtask

  // kind 0 the correctable log, 1 the uncorrectable log
  task automatic ecc_read_log(input bit kind, output ecc_log_t entry);
    u_apb.read_ok(kind ? RegEccUeAddr : RegEccCeAddr, entry.addr);
    u_apb.read_ok(kind ? RegEccUeInfo : RegEccCeInfo, entry.info);
  endtask

  task automatic ecc_expect_log(input bit kind, input eph_burst_addr_t b, input int beat,
                                input logic [7:0] syndrome, input logic [1:0] source, input bit poisoned,
                                input string what);
    ecc_log_t entry;
    logic [31:0] want = EccInfoValid | {13'd0, kind & poisoned, source, syndrome, 4'd0, 4'(beat)};
    ecc_read_log(kind, entry);
    ecc_expect(entry.addr == 32'(b) && entry.info == want,
               $sformatf("%s: %s log 0x%07x info 0x%08x, expected 0x%07x info 0x%08x", what,
                         kind ? "UE" : "CE", entry.addr, entry.info, b, want));
  endtask

  task automatic ecc_expect_log_empty(input bit kind, input string what);
    ecc_log_t entry;
    ecc_read_log(kind, entry);
    ecc_expect(!entry.info[31], $sformatf("%s: %s log holds 0x%07x info 0x%08x", what, kind ? "UE" : "CE",
                                        entry.addr, entry.info));
  endtask

  task automatic ecc_clear_logs();
    u_apb.write_ok(RegEccLogClear, EccLogClearCorrectable | EccLogClearUncorrectable);
  endtask

  // IRQ_STATUS bits in mask must read as want; the bits are cleared afterwards
  task automatic ecc_expect_irq(input logic [31:0] mask, input logic [31:0] want, input string what);
    logic [31:0] status;
    u_apb.read_ok(RegIrqStatus, status);
    ecc_expect((status & mask) == (want & mask),
               $sformatf("%s: IRQ_STATUS 0x%08x, expected 0x%08x under 0x%08x", what, status, want, mask));
    u_apb.write_ok(RegIrqStatus, mask);
  endtask

  task automatic ecc_clear_irq();
    u_apb.write_ok(RegIrqStatus, IrqEccCorrected | IrqEccUncorrectable | IrqFillDone);
  endtask

  // injection into the next write the block fetches
  task automatic ecc_inject(input logic [31:0] data_bits, input logic [7:0] check_bits, input int beat);
    u_apb.write_ok(RegEccInjectData, data_bits);
    u_apb.write_ok(RegEccInject, ecc_inject_word(check_bits, beat, 1));
  endtask

  // a read's data and responses against the line the model expects, per R beat
  task automatic ecc_check_read(input eph_axi_txn t, input logic [LineBits-1:0] data, input logic [1:0] resp_low,
                                input logic [1:0] resp_high, input string what);
    logic [1:0] want[2] = '{resp_low, resp_high};
    if (!t.done || t.resp.size() != 2) begin
      ecc_expect(0, $sformatf("%s: read at 0x%09x done %0b with %0d beats", what, t.addr, t.done, t.resp.size()));
      return;
    end
    for (int half = 0; half < 2; half++) begin
      ecc_expect(t.resp[half] == want[half],
                 $sformatf("%s: R beat %0d at 0x%09x answered %0d, expected %0d", what, half, t.addr,
                           t.resp[half], want[half]));
      ecc_expect(t.data[half] === data[256*half+:256],
                 $sformatf("%s: R beat %0d at 0x%09x returned\n  %064x\n  expected\n  %064x", what, half, t.addr,
                           t.data[half], data[256*half+:256]));
    end
  endtask

  task automatic ecc_read(input eph_burst_addr_t b, output eph_axi_txn t, input int limit = 20000);
    t = u_axi.new_read(ecc_id(), byte_of(b), 1);
    u_axi.start_read(t);
    wait_done(t, limit);
  endtask

  // reads a line that nothing else touches and checks it against its stored codewords
  task automatic ecc_read_expect(input eph_burst_addr_t b, input bit check_enable, input string what,
                                 output int corrected, output int flagged);
    logic [LineBits-1:0] data;
    logic [1:0][1:0] resp;
    eph_axi_txn t;
    eph_ecc_ref_pkg::ecc_ref_host_read(ecc_stored(b), check_enable, data, resp, corrected, flagged);
    ecc_read(b, t);
    ecc_check_read(t, data, resp[0], resp[1], what);
  endtask

  // stored codewords against the model's line, beat by beat
  function automatic void ecc_expect_stored(input eph_burst_addr_t b, input ecc_line_t want, input string what);
    ecc_line_t seen = ecc_stored(b);
    for (int i = 0; i < eph_ecc_ref_pkg::RefEccBeats; i++) begin
      logic [39:0] seen_beat = seen[40*i+:40];
      logic [39:0] want_beat = want[40*i+:40];
      ecc_expect(seen_beat === want_beat,
                 $sformatf("%s: line 0x%07x codeword %0d stored %010x, expected %010x", what, b, i, seen_beat,
                           want_beat));
    end
  endfunction

  // one write over AXI, two beats with per-byte strobes, waited for until B
  task automatic ecc_write(input eph_burst_addr_t b, input logic [LineBits-1:0] data,
                           input logic [LineBytes-1:0] strobes, output eph_axi_txn t, input int limit = 20000);
    start_line_write(ecc_id(), b, data, strobes, t);
    wait_done(t, limit);
    if (t.done) ecc_expect(t.bresp == RespOkay, $sformatf("write at 0x%09x answered %0d", t.addr, t.bresp));
  endtask

  // every queued write has reached DRAM
  task automatic ecc_drain(input int limit = 20000);
    logic [31:0] state;
    int waited = 0;
    u_axi.wait_idle();
    do begin
      u_apb.read_ok(RegState, state);
      waited++;
    end while ((state & StateWritesBusy) != 0 && waited < limit);
    ecc_expect((state & StateWritesBusy) == 0, "writes still busy");
    wait_cycles(40);
  endtask

  // bring-up with the injection, logs and interrupts clear and checking on
  task automatic ecc_bring_up();
    bring_up();
    ecc_set_ctrl(1);
    ecc_clear_logs();
    ecc_clear_irq();
  endtask

  // the zero-loss load with scrubbing at its reset interval over the buffer and the host's lines,
  // and random single-bit upsets in the read data
  localparam int EccUpsetsPerMillion = 10_000;

  task automatic test_ecc_zero_loss();
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] passes;
    logic [31:0] position;

    // the enable is kept until init is done, and LOAD_TIMING applies the range
    u_apb.write_ok(RegScrubBase, 0);
    u_apb.write_ok(RegScrubSize, 32'h42_0000);
    ecc_set_ctrl(1, 1);
    u_phy.u_device.upset_per_million = EccUpsetsPerMillion;
    cap_zero_loss(200_000);

    u_apb.read_ok(RegEccCorrected, corrected);
    u_apb.read_ok(RegEccUncorrectable, uncorrectable);
    u_apb.read_ok(RegScrubPasses, passes);
    u_apb.read_ok(RegScrubPos, position);
    $display("ecc_zero_loss: %0d upsets, ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, scrub at line 0x%07x, %0d passes",
             u_phy.u_device.upsets, corrected, uncorrectable, position, passes);
    ecc_expect(u_phy.u_device.upsets != 0, "no upsets planted");
    ecc_expect(corrected == u_phy.u_device.upsets,
               $sformatf("ECC_CORRECTED %0d for %0d upsets", corrected, u_phy.u_device.upsets));
    ecc_expect(uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d", uncorrectable));
    ecc_expect(position > 16 || passes != 0, $sformatf("scrub reached only line 0x%07x", position));
  endtask

  // scrubbing at its reset interval over a range, and upsets in the read data
  task automatic ecc_scrub_and_upsets(input eph_burst_addr_t base, input int size);
    u_apb.write_ok(RegScrubBase, 32'(base));
    u_apb.write_ok(RegScrubSize, 32'(size));
    ecc_set_ctrl(1, 1);
    u_phy.u_device.upset_per_million = EccUpsetsPerMillion;
  endtask

  task automatic ecc_expect_upsets_corrected();
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] passes;
    u_apb.read_ok(RegEccCorrected, corrected);
    u_apb.read_ok(RegEccUncorrectable, uncorrectable);
    u_apb.read_ok(RegScrubPasses, passes);
    $display("%s: %0d upsets, ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, %0d scrub passes", test_name,
             u_phy.u_device.upsets, corrected, uncorrectable, passes);
    ecc_expect(corrected == u_phy.u_device.upsets,
               $sformatf("ECC_CORRECTED %0d for %0d upsets", corrected, u_phy.u_device.upsets));
    ecc_expect(uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d", uncorrectable));
  endtask

  // the utilization run on the ECC build, scrubbing the buffer
  task automatic test_ecc_utilization();
    ecc_scrub_and_upsets(0, 32'h2_0000);
    test_utilization();
    ecc_expect_upsets_corrected();
  endtask

  // the hit and conflict latencies on the ECC build, scrubbing lines away from the test's rows
  task automatic test_ecc_hit_conflict();
    ecc_scrub_and_upsets(27'h40_0000, 4096);
    test_hit_conflict_latency();
    ecc_expect_upsets_corrected();
  endtask

  // the zero-loss run of ecc_zero_loss with single-bit flips stored in buffer lines that capture has
  // written, a few lines ahead of the scrub, so that the scrub reads and writes back every one
  localparam int StoredFlipLead = 4;
  localparam int StoredFlipEvery = 4;
  localparam longint StoredFlipFrom = 20_000;
  localparam longint StoredFlipUntil = 150_000;
  localparam eph_burst_addr_t StoredFlipBufferEnd = 27'h2_0000;

  bit stored_flip_finished = 0;
  eph_burst_addr_t stored_flip_lines[$];
  longint stored_flip_cycle[$];
  ecc_line_t stored_flip_clean[$];

  // The beat and bit follow the line, so that the planting draws no random number and the load is that
  // of ecc_zero_loss on the same seed.
  task automatic ecc_plant_scrub_flips();
    longint from_cycle = cycle;
    int seen = 0;
    while (!stored_flip_finished) begin
      wait_cycles(32);
      while (seen < rs_rd.size()) begin
        eph_burst_addr_t b = burst_of(rs_rd[seen].bg, rs_rd[seen].bank, rs_rd[seen].row, rs_rd[seen].col,
                                      cfg_hash);
        eph_burst_addr_t target = b + StoredFlipLead;
        int beat = int'(target) % eph_ecc_ref_pkg::RefEccBeats;
        int position = (7 * int'(target) + 3) % eph_ecc_ref_pkg::RefEccBeatBits;
        ecc_line_t line;
        seen++;

        // every RD below the buffer's end is a scrub read, since the host reads lie above it
        if (b >= StoredFlipBufferEnd || b % StoredFlipEvery != 0) continue;
        if (cycle - from_cycle < StoredFlipFrom || cycle - from_cycle > StoredFlipUntil) continue;
        if (stored_flip_lines.size() != 0 && stored_flip_lines[$] >= target) continue;
        line = ecc_stored(target);
        if (eph_ecc_ref_pkg::ecc_ref_syndrome(line[40*beat+:40]) != '0) continue;
        stored_flip_clean.push_back(line);
        stored_flip_lines.push_back(target);
        stored_flip_cycle.push_back(cycle);
        ecc_flip(target, beat, position);
      end
    end
  endtask

  task automatic test_ecc_zero_loss_stored();
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] passes;
    logic [31:0] position;
    int scrubbed = 0;

    u_apb.write_ok(RegScrubBase, 0);
    u_apb.write_ok(RegScrubSize, 32'h42_0000);
    ecc_set_ctrl(1, 1);
    u_phy.u_device.upset_per_million = EccUpsetsPerMillion;
    fork
      begin
        cap_zero_loss(200_000);
        stored_flip_finished = 1;
      end
      ecc_plant_scrub_flips();
    join

    // every flipped line read after its flip and stored clean again
    foreach (stored_flip_lines[i]) begin
      eph_dram_addr_t d = map_burst(stored_flip_lines[i], cfg_hash);
      bit read_after = 0;
      foreach (rs_rd[r])
        if (rs_rd[r].cycle > stored_flip_cycle[i] && rs_rd[r].bg == int'(d.bg) &&
            rs_rd[r].bank == int'(d.bank) && rs_rd[r].row == int'(d.row) && rs_rd[r].col == int'(d.col))
          read_after = 1;
      ecc_expect(read_after, $sformatf("line 0x%07x flipped in cycle %0d was not read again",
                                       stored_flip_lines[i], stored_flip_cycle[i]));
      if (ecc_stored(stored_flip_lines[i]) === stored_flip_clean[i]) scrubbed++;
      else ecc_expect_stored(stored_flip_lines[i], stored_flip_clean[i], "stored flip after the scrub");
    end

    u_apb.read_ok(RegEccCorrected, corrected);
    u_apb.read_ok(RegEccUncorrectable, uncorrectable);
    u_apb.read_ok(RegScrubPasses, passes);
    u_apb.read_ok(RegScrubPos, position);
    $display("ecc_zero_loss_stored: %0d stored flips in lines 0x%07x to 0x%07x, %0d written back clean, %0d upsets, ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, scrub at line 0x%07x, %0d passes",
             stored_flip_lines.size(), stored_flip_lines.size() != 0 ? stored_flip_lines[0] : '0,
             stored_flip_lines.size() != 0 ? stored_flip_lines[$] : '0, scrubbed, u_phy.u_device.upsets, corrected,
             uncorrectable, position, passes);
    ecc_expect(stored_flip_lines.size() != 0, "no stored flips planted");
    ecc_expect(corrected == u_phy.u_device.upsets + stored_flip_lines.size(),
               $sformatf("ECC_CORRECTED %0d for %0d upsets and %0d stored flips", corrected,
                         u_phy.u_device.upsets, stored_flip_lines.size()));
    ecc_expect(uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d", uncorrectable));
  endtask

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

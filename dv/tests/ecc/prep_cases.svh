  // Prep phases whose batch shows empty, and how long each then stays in Prep
  localparam int PrepEmptyDwell = 4;

  bit pe_watch = 0;
  bit pe_form_before = 0;
  bit pe_empty = 0;
  int pe_dwell = 0;
  int pe_empty_phases = 0;
  int pe_held_phases = 0;
  int pe_dwell_max = 0;

  always @(posedge clk) begin
    if (rst_n && pe_watch) begin
      if (probe_mode != eph_sched_pkg::ModePrep) begin
        pe_empty = 0;
        pe_dwell = 0;
      end else begin
        if (pe_form_before && probe_batch == '0) begin
          pe_empty = 1;
          pe_empty_phases++;
          if (pe_empty_phases <= 3) $display("%s: Prep batch empty in cycle %0d", test_name, cycle);
        end
        if (pe_empty && probe_batch == '0) begin
          pe_dwell++;
          if (pe_dwell > pe_dwell_max) pe_dwell_max = pe_dwell;
          if (pe_dwell == PrepEmptyDwell + 1) begin
            pe_held_phases++;
            if (pe_held_phases <= 3)
              tb_error($sformatf("Prep held an empty batch %0d cycles", pe_dwell));
          end
        end
      end
    end
    pe_form_before = probe_batch_form;
  end

  // random host reads and full and partial writes with the scrub running, as in random_traffic
  task automatic test_ecc_prep_empty_batch();
    ecc_scrub_and_upsets(27'h40_0000, 4096);
    pe_watch = 1;
    test_random_traffic();
    pe_watch = 0;
    ecc_expect_upsets_corrected();
    $display("ecc_prep_empty_batch: %0d Prep phases with an empty batch, %0d held past %0d cycles, longest %0d cycles",
             pe_empty_phases, pe_held_phases, PrepEmptyDwell, pe_dwell_max);
    ecc_expect(pe_empty_phases > 0, "no Prep phase formed an empty batch");
  endtask

module tb_eph_write_data;
  import eph_pkg::*;
  import eph_ecc_ref_pkg::*;

  localparam eph_cfg_t Cfg = EphCfgEcc;
  localparam eph_cfg_t PlainCfg = EphCfgDefault;
  localparam int Entries = Cfg.wq_depth;
  localparam int Slots = eph_merge_slots(Cfg);
  localparam int SlotWidth = $clog2(Slots);
  localparam int EccWidth = eph_dfi_data_width(Cfg);
  localparam int Writes = 6000;
  localparam logic [7:0] Tcwl = 8'd38;

  typedef struct {
    int unsigned entry;
    logic merge;
    int unsigned slot;
    logic [LineBits-1:0] data;
    logic [LineBytes-1:0] mask;
    logic [LineBits-1:0] slot_data;
    logic [LineBeats-1:0] slot_flags;
    logic injected;
    logic capture;
    logic [7:0] tag;
  } write_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // inputs shared by both builds
  logic col_issue_valid;
  eph_col_issue_t col_issue;
  logic [Entries-1:0] wq_capture;
  logic [Entries-1:0][Cfg.tag_width-1:0] wq_tag;
  logic [Entries-1:0] wq_merge;
  logic [Entries-1:0][SlotWidth-1:0] wq_merge_slot;
  eph_ecc_inject_t inject;
  logic merge_fill_valid;
  eph_merge_fill_t merge_fill;
  logic [Slots-1:0] merge_release;
  logic [LineBits-1:0] buffer_data[Entries];
  logic [LineBytes-1:0] buffer_mask[Entries];

  // ECC build with its merge buffer
  logic fetch_en;
  logic [$clog2(Entries)-1:0] fetch_entry;
  logic [LineBits-1:0] fetch_data;
  logic [LineBytes-1:0] fetch_mask;
  logic merge_read_en;
  logic [SlotWidth-1:0] merge_read_slot;
  logic [LineBits-1:0] merge_read_data;
  logic [LineBeats-1:0] merge_read_uncorrectable;
  logic [Slots-1:0] merge_filled;
  logic inject_claim;
  logic inject_sent;
  logic wr_done_valid;
  eph_wr_done_t wr_done;
  logic [DfiPhases-1:0] dfi_wrdata_en;
  logic [DfiPhases-1:0][EccWidth-1:0] dfi_wrdata;
  logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask;
  logic idle;

  eph_write_data_path #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tcwl(Tcwl),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .wq_capture(wq_capture),
      .wq_tag(wq_tag),
      .wq_merge(wq_merge),
      .wq_merge_slot(wq_merge_slot),
      .fetch_en(fetch_en),
      .fetch_entry(fetch_entry),
      .fetch_data(fetch_data),
      .fetch_mask(fetch_mask),
      .merge_read_en(merge_read_en),
      .merge_read_slot(merge_read_slot),
      .merge_read_data(merge_read_data),
      .merge_read_uncorrectable(merge_read_uncorrectable),
      .inject(inject),
      .inject_claim(inject_claim),
      .inject_sent(inject_sent),
      .wr_done_valid(wr_done_valid),
      .wr_done(wr_done),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_mask(dfi_wrdata_mask),
      .idle(idle)
  );

  eph_merge_buffer #(
      .CFG(Cfg)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .fill_valid(merge_fill_valid),
      .fill(merge_fill),
      .filled(merge_filled),
      .release_slot(merge_release),
      .read_en(merge_read_en),
      .read_slot(merge_read_slot),
      .read_data(merge_read_data),
      .read_uncorrectable(merge_read_uncorrectable)
  );

  // 32-bit build on the same writes, which must pass data and mask through
  logic plain_fetch_en;
  logic [$clog2(Entries)-1:0] plain_fetch_entry;
  logic [LineBits-1:0] plain_fetch_data;
  logic [LineBytes-1:0] plain_fetch_mask;
  logic plain_wr_done_valid;
  eph_wr_done_t plain_wr_done;
  logic [DfiPhases-1:0] plain_wrdata_en;
  logic [DfiPhases-1:0][DfiDataWidth-1:0] plain_wrdata;
  logic [DfiPhases-1:0][DfiMaskWidth-1:0] plain_wrdata_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  logic plain_merge_read_en;
  logic [SlotWidth-1:0] plain_merge_read_slot;
  logic plain_inject_claim;
  logic plain_inject_sent;
  logic plain_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  eph_write_data_path #(
      .CFG(PlainCfg)
  ) plain_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tcwl(Tcwl),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .wq_capture(wq_capture),
      .wq_tag(wq_tag),
      .wq_merge(wq_merge),
      .wq_merge_slot(wq_merge_slot),
      .fetch_en(plain_fetch_en),
      .fetch_entry(plain_fetch_entry),
      .fetch_data(plain_fetch_data),
      .fetch_mask(plain_fetch_mask),
      .merge_read_en(plain_merge_read_en),
      .merge_read_slot(plain_merge_read_slot),
      .merge_read_data('0),
      .merge_read_uncorrectable('0),
      .inject(inject),
      .inject_claim(plain_inject_claim),
      .inject_sent(plain_inject_sent),
      .wr_done_valid(plain_wr_done_valid),
      .wr_done(plain_wr_done),
      .dfi_wrdata_en(plain_wrdata_en),
      .dfi_wrdata(plain_wrdata),
      .dfi_wrdata_mask(plain_wrdata_mask),
      .idle(plain_idle)
  );

  // write data buffer, registered read
  always_ff @(posedge clk) begin
    if (fetch_en) begin
      fetch_data <= buffer_data[fetch_entry];
      fetch_mask <= buffer_mask[fetch_entry];
    end
    if (plain_fetch_en) begin
      plain_fetch_data <= buffer_data[plain_fetch_entry];
      plain_fetch_mask <= buffer_mask[plain_fetch_entry];
    end
  end

  // bookkeeping
  write_t issued[$];
  write_t fetched[$];
  write_t plain_fetched[$];
  logic [RefEccStoredBits-1:0] expected_lines[$];
  logic [Slots-1:0] slot_free;
  logic inject_claimed;
  int injected_unsent;
  int unsigned next_entry;
  int lines_checked;
  int plain_checked;
  int merges;
  int poisoned;
  int injections;
  int rearms_in_flight;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL %0t %s", $time, what);
  endtask

  function automatic logic [LineBytes-1:0] random_mask();
    logic [LineBytes-1:0] mask;
    case ($urandom_range(
        9, 0
    ))
      0: mask = '0;
      1: mask = '1;
      2: mask = {$urandom(), $urandom()};
      default: begin
        // whole, empty or partial codewords
        for (int beat = 0; beat < LineBeats; beat++) begin
          case ($urandom_range(
              2, 0
          ))
            0: mask[4*beat+:4] = 4'hf;
            1: mask[4*beat+:4] = 4'h0;
            default: mask[4*beat+:4] = 4'($urandom_range(14, 1));
          endcase
        end
      end
    endcase
    return mask;
  endfunction

  function automatic logic [LineBits-1:0] random_line();
    logic [LineBits-1:0] line;
    for (int word = 0; word < LineBits / 32; word++) line[32*word+:32] = $urandom();
    return line;
  endfunction

  // the line on the DFI, from the reference code
  function automatic logic [RefEccStoredBits-1:0] expected_line(write_t write);
    logic [RefEccStoredBits-1:0] line;
    for (int beat = 0; beat < LineBeats; beat++) begin
      logic [31:0] data;
      logic [3:0] mask;
      logic [RefEccBeatBits-1:0] word;
      data = write.data[32*beat+:32];
      mask = write.mask[4*beat+:4];
      if (write.merge) begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (!mask[byte_index]) begin
            data[8*byte_index+:8] = write.slot_data[32*beat+8*byte_index+:8];
          end
        end
      end
      if (write.merge && write.slot_flags[beat] && (mask != 4'hf)) word = ecc_ref_poison(data);
      else word = ecc_ref_encode(data);
      if (write.injected && (beat == int'(inject.beat))) word ^= {inject.check, inject.data};
      line[RefEccBeatBits*beat+:RefEccBeatBits] = word;
    end
    return line;
  endfunction

  // issue writes with WR spacing and random gaps
  task automatic issue_write();
    write_t write;
    write.entry = next_entry;
    next_entry = (next_entry + 1) % Entries;
    write.merge = 1'b0;
    write.slot = 0;
    write.injected = 1'b0;
    write.data = random_line();
    write.mask = '1;
    write.slot_data = '0;
    write.slot_flags = '0;
    if ($urandom_range(9, 0) < 6) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_free[slot] && !write.merge) begin
          write.merge = 1'b1;
          write.slot  = slot;
        end
      end
    end
    if (write.merge) begin
      write.mask = random_mask();
      write.slot_data = random_line();
      for (int beat = 0; beat < LineBeats; beat++)
      write.slot_flags[beat] = ($urandom_range(3, 0) == 0);
      slot_free[write.slot] = 1'b0;
      merge_fill_valid = 1'b1;
      merge_fill.slot = 3'(write.slot);
      merge_fill.data = write.slot_data;
      merge_fill.uncorrectable = write.slot_flags;
      merge_fill.correctable = 16'($urandom());
      merges++;
    end
    buffer_data[write.entry] = write.data;
    buffer_mask[write.entry] = write.mask;
    wq_merge[write.entry] = write.merge;
    wq_merge_slot[write.entry] = SlotWidth'(write.slot);
    write.capture = 1'($urandom());
    write.tag = 8'($urandom());
    wq_capture[write.entry] = write.capture;
    wq_tag[write.entry] = write.tag;
    col_issue_valid = 1'b1;
    col_issue.write = 1'b1;
    col_issue.phase = 2'($urandom());
    col_issue.entry = 6'(write.entry);
    issued.push_back(write);
  endtask

  // The registers' side of injection: an arm is written at random, also while it is open or while
  // an injected write is on its way, and a fetch closes it. A write at the edge of the fetch wins.
  initial begin
    inject = '0;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        inject = '0;
      end else if ($urandom_range(99, 0) == 0) begin
        if (injected_unsent != 0) rearms_in_flight++;
        inject.armed = 1'b1;
        inject.beat  = 4'($urandom());
        inject.check = ($urandom_range(1, 0) == 0) ? 8'($urandom()) : 8'h00;
        inject.data  = ($urandom_range(1, 0) == 0) ? 32'(1) << $urandom_range(31, 0) : $urandom();
      end else if (inject_claimed) begin
        inject.armed = 1'b0;
      end
      inject_claimed = 1'b0;
    end
  end

  // a released slot is free from the cycle after the release
  initial begin
    forever begin
      @(posedge clk);
      #1;
      for (int slot = 0; slot < Slots; slot++) begin
        if (merge_release[slot]) slot_free[slot] = 1'b1;
      end
      merge_release = '0;
    end
  end

  // checks, at the middle of each cycle
  logic [RefEccStoredBits-1:0] collected;
  int collected_phases;
  logic [LineBits-1:0] plain_collected_data;
  logic [LineBytes-1:0] plain_collected_mask;
  int plain_collected_phases;

  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        // the first write fetched while an arm is open carries the injection
        if (inject_claim != (fetch_en && inject.armed)) fail("inject_claim not at the first fetch while armed");
        if (plain_inject_claim || plain_inject_sent) fail("injection on the 32-bit build");
        if (fetch_en) begin
          write_t write;
          if (issued.size() == 0) fail("fetch without an issued write");
          else begin
            write = issued.pop_front();
            if (int'(fetch_entry) != write.entry) fail("fetch of the wrong entry");
            if (inject.armed) begin
              write.injected = 1'b1;
              inject_claimed = 1'b1;
              injected_unsent++;
              injections++;
            end
            for (int beat = 0; beat < LineBeats; beat++) begin
              if (write.merge && write.slot_flags[beat] && (write.mask[4*beat+:4] != 4'hf))
                poisoned++;
            end
            expected_lines.push_back(expected_line(write));
            fetched.push_back(write);
            plain_fetched.push_back(write);
          end
        end
        if (fetch_en != plain_fetch_en) fail("fetch times of the two builds differ");

        for (int q = 0; q < DfiPhases; q++) begin
          if (dfi_wrdata_mask[q] != '0) fail("write mask set on the ECC build");
          if (!dfi_wrdata_en[q] && (dfi_wrdata[q] != '0)) fail("write data outside a write phase");
          if (dfi_wrdata_en[q]) begin
            collected[EccWidth*collected_phases+:EccWidth] = dfi_wrdata[q];
            collected_phases++;
            if (collected_phases == BurstPhases) begin
              if (expected_lines.size() == 0) fail("write data without a fetch");
              else begin
                logic [RefEccStoredBits-1:0] expected;
                expected = expected_lines.pop_front();
                if (collected != expected) begin
                  fail($sformatf(
                       "line %0d: sent %h, expected %h", lines_checked, collected, expected));
                end
              end
              lines_checked++;
              collected_phases = 0;
            end
          end
          if (plain_wrdata_en[q]) begin
            plain_collected_data[DfiDataWidth*plain_collected_phases+:DfiDataWidth] = plain_wrdata[q];
            plain_collected_mask[DfiMaskWidth*plain_collected_phases+:DfiMaskWidth] =
              ~plain_wrdata_mask[q];
            plain_collected_phases++;
            if (plain_collected_phases == BurstPhases) begin
              write_t write;
              write = plain_fetched.pop_front();
              if (plain_collected_data != write.data || plain_collected_mask != write.mask) begin
                fail($sformatf("32-bit line %0d not passed through", plain_checked));
              end
              plain_checked++;
              plain_collected_phases = 0;
            end
          end
        end
        if (dfi_wrdata_en != plain_wrdata_en) fail("data phases of the two builds differ");
        if ((merge_filled & slot_free) != '0) fail("a free slot is filled");

        if (wr_done_valid) begin
          write_t write;
          write = fetched.pop_front();
          if (wr_done.entry != 6'(write.entry) || wr_done.capture != write.capture
            || wr_done.tag != write.tag) begin
            fail("wr_done out of order");
          end
          if (plain_wr_done != wr_done) fail("wr_done of the two builds differ");
          if (inject_sent != write.injected) fail("inject_sent not with the injected write");
          if (write.merge) begin
            merge_release[write.slot] = 1'b1;
          end
          if (inject_sent) injected_unsent--;
        end else if (inject_sent) begin
          fail("inject_sent without wr_done");
        end
        if (plain_wr_done_valid != wr_done_valid) fail("wr_done times of the two builds differ");
      end
    end

  initial begin
    int gap;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    lines_checked = 0;
    plain_checked = 0;
    merges = 0;
    poisoned = 0;
    injections = 0;
    collected_phases = 0;
    plain_collected_phases = 0;
    next_entry = 0;
    slot_free = '1;
    inject_claimed = 1'b0;
    injected_unsent = 0;
    rearms_in_flight = 0;
    col_issue_valid = 1'b0;
    col_issue = '0;
    wq_capture = '0;
    wq_tag = '0;
    wq_merge = '0;
    wq_merge_slot = '0;
    merge_fill_valid = 1'b0;
    merge_fill = '0;
    merge_release = '0;
    buffer_data = '{default: '0};
    buffer_mask = '{default: '0};
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    for (int count = 0; count < Writes; count++) begin
      #1;
      issue_write();
      @(posedge clk);
      #1;
      col_issue_valid = 1'b0;
      merge_fill_valid = 1'b0;
      // WRs at least three cycles apart, so that bursts never overlap on the DFI
      gap = ($urandom_range(3, 0) == 0) ? $urandom_range(12, 2) : 2;
      for (int cycle = 0; cycle < gap; cycle++) begin
        @(posedge clk);
      end
    end
    repeat (40) @(posedge clk);

    if (lines_checked != Writes || plain_checked != Writes) begin
      fail($sformatf("%0d and %0d lines of %0d checked", lines_checked, plain_checked, Writes));
    end
    if (expected_lines.size() != 0 || fetched.size() != 0) fail("writes left over");
    if (merges == 0 || poisoned == 0 || injections == 0 || rearms_in_flight == 0)
      fail("a case was never made");
    if (!idle) fail("not idle at the end");
    $display("%0d lines, %0d merges, %0d poisoned codewords, %0d injections, %0d arms written in flight",
             lines_checked, merges, poisoned, injections, rearms_in_flight);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule

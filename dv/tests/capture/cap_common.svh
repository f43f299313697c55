  // shared state of the capture and host tests
  eph_ref_pkg::eph_ref_model cap_model = new();
  bit cap_monitor_on = 0;
  int cap_dump_fd = 0;
  longint cap_wr_phases = 0;
  longint cap_checks = 0;
  string cap_case_dir = "dv/tests/cases/capture";

  typedef struct {
    longint cycle;
    logic [AddrWidth-1:0] commit;
    longint index;
    logic [63:0] records;
    logic [LineBits-1:0] line_below;
  } cap_sample_t;

  cap_sample_t cap_samples[$];
  logic [LineBits-1:0] cap_snapshot[longint];

  function automatic void cap_fail(input string what);
    tb_error($sformatf("capture: %s", what));
  endfunction

  function automatic void cap_expect(input bit condition, input string what);
    cap_checks++;
    if (!condition) cap_fail(what);
  endfunction

  // stimulus as the ports see it, and the commands the block accepted
  always @(posedge clk) begin
    if (rst_n && cap_monitor_on) begin
      for (int s = 0; s < CFG.num_streams; s++) begin
        if (stream_valid[s]) begin
          eph_record_t rec;
          int outcome;
          rec = stream_record[s];
          outcome = cap_model.offer(cycle, s, rec);
          if (cap_dump_fd != 0 && outcome == 0)
            $fdisplay(cap_dump_fd, "%0d %0d %016x %04x %04x", cycle, s, rec.ts, rec.source,
                      rec.flags);
        end
        cap_model.heartbeat(cycle, s, stream_heartbeat[s]);
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == RegCmd &&
          !apb_pslverr) begin
        case (apb_pwdata)
          CmdArm: cap_model.arm(cycle);
          CmdDisarm: cap_model.disarm(cycle);
          CmdForceTrigger: cap_model.force_trigger(cycle);
          default: ;
        endcase
      end
    end
    cap_wr_phases += longint'($countones(dut_wrdata_en));
  end

  // streams quiet, then all bounds past every record in flight
  task automatic cap_quiesce(input int cycles = 1500);
    u_streams.stop();
    wait_cycles(cycles);
  endtask

  task automatic cap_configure_streams(input int records_per_1024, input int burst = 0,
                                       input int gap = 0);
    for (int s = 0; s < CFG.num_streams; s++) begin
      u_streams.configure(s, records_per_1024, 0, burst, gap);
      u_streams.silent[s] = 0;
      u_streams.heartbeat_lag[s] = 0;
      u_streams.trigger_per_million[s] = 0;
    end
  endtask

  // LOAD_TIMING with the given buffer, RUN_INIT, and the model told of the buffer
  task automatic cap_bring_up(input eph_buffer_cfg_t buffer);
    cfg_buffer = buffer;
    bring_up();
    cap_model.set_buffer(buffer);
    cap_monitor_on = 1;
  endtask

  task automatic cap_load(input eph_buffer_cfg_t buffer, output logic [31:0] reason);
    cfg_buffer = buffer;
    load_timing(reason);
    if (reason == ErrNone) cap_model.set_buffer(buffer);
  endtask

  function automatic eph_buffer_cfg_t cap_buffer(input longint base, input longint size,
                                                 input longint pre, input longint post);
    eph_buffer_cfg_t buffer;
    buffer.base = 27'(base);
    buffer.size = 27'(size);
    buffer.pre_count = 28'(pre);
    buffer.post_count = 28'(post);
    return buffer;
  endfunction

  // lines of the buffer before ARM, to check the slots a capture leaves alone
  task automatic cap_snapshot_buffer(input eph_buffer_cfg_t buffer);
    cap_snapshot.delete();
    if (buffer.size > 8192) return;
    for (longint b = 0; b < longint'(buffer.size); b++)
      cap_snapshot[longint'(buffer.base) + b] = dram_read_line(eph_burst_addr_t'(longint'(buffer.base) + b));
  endtask

  // the model's memory of the buffer as the snapshot at ARM found it
  function automatic void cap_preset_snapshot();
    foreach (cap_snapshot[b]) begin
      cap_model.memory.preset(2 * b, cap_snapshot[b][255:0]);
      cap_model.memory.preset(2 * b + 1, cap_snapshot[b][511:256]);
    end
  endfunction

  task automatic cap_arm(output logic [31:0] reason);
    dmc_command(CmdArm, reason);
  endtask

  task automatic cap_arm_ok();
    logic [31:0] reason;
    cap_snapshot_buffer(cap_model.buffer);
    cap_samples.delete();
    cap_sample_index = 0;
    cap_arm(reason);
    if (reason != ErrNone) cap_fail($sformatf("ARM refused, reason %0d", reason));
  endtask

  task automatic cap_state(output logic [2:0] state);
    logic [31:0] word;
    u_apb.read_ok(RegState, word);
    state = word[2:0];
  endtask

  // committed pointer with the burst below it, then the record count
  longint cap_sample_index = 0;

  task automatic cap_sample();
    cap_sample_t sample;
    logic [63:0] commit;
    eph_ref_pkg::eph_ref_capture capture = cap_model.current();
    read_status64(RegCommitLo, commit);
    sample.cycle = cycle;
    sample.commit = commit[AddrWidth-1:0];
    sample.index = (capture == null) ? -1 : capture.unwrap(sample.commit, cap_sample_index);
    sample.line_below = '0;
    if (sample.index > 0) begin
      cap_sample_index = sample.index;
      sample.line_below = dram_read_line(eph_burst_addr_t'(capture.addr(sample.index - 1) >> 6));
    end
    read_status64(RegRecordsLo, sample.records);
    cap_samples.push_back(sample);
  endtask

  // waits for a state, sampling the pointers on the way
  task automatic cap_wait_state(input logic [2:0] want, input longint timeout,
                                input int sample_every = 64);
    logic [2:0] state;
    longint start = cycle;
    int polls = 0;
    forever begin
      cap_state(state);
      if (state == want) return;
      if (cycle - start > timeout) begin
        cap_fail($sformatf("capture state %0d, still not %0d after %0d cycles", state, want,
                           timeout));
        return;
      end
      if (polls++ % 4 == 0) cap_sample();
      wait_cycles(sample_every);
    end
  endtask

  task automatic cap_run(input longint cycles, input int sample_every = 64);
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      cap_sample();
      wait_cycles(sample_every);
    end
  endtask

  function automatic logic [255:0] cap_slot_data(input logic [LineBits-1:0] line, input longint slot);
    return line[256*int'(slot&1)+:256];
  endfunction

  // sampled pointers: forward only, even until the end, and never ahead of DRAM
  function automatic void cap_check_samples(input eph_ref_pkg::eph_ref_capture capture);
    longint previous = 0;
    foreach (cap_samples[i]) begin
      longint index = cap_samples[i].index;
      string where = $sformatf("sample at cycle %0d", cap_samples[i].cycle);
      cap_checks++;
      if (index < 0) begin
        cap_fail($sformatf("%s: commit pointer %09h outside the buffer", where,
                           cap_samples[i].commit));
        continue;
      end
      if (index < previous) cap_fail($sformatf("%s: commit index fell from %0d to %0d", where,
                                               previous, index));
      if (index > capture.stored)
        cap_fail($sformatf("%s: commit index %0d beyond the %0d records stored", where, index,
                           capture.stored));
      if (index % 2 != 0 && index != capture.stored)
        cap_fail($sformatf("%s: odd commit index %0d before the final half burst", where, index));
      if (longint'(cap_samples[i].records) < index)
        cap_fail($sformatf("%s: commit index %0d ahead of record count %0d", where, index,
                           cap_samples[i].records));

      // the burst below the pointer is in DRAM unless a later wrap may have replaced it
      if (index > 0 && index <= capture.stored &&
          index - 1 + capture.slots() >= longint'(cap_samples[i].records)) begin
        longint slot = longint'(capture.addr(index - 1)) >> 5;
        cap_checks++;
        if (cap_slot_data(cap_samples[i].line_below, slot) != capture.merged[index-1].rec)
          cap_fail($sformatf("%s: committed record %0d not in DRAM: %s", where, index - 1,
                             eph_ref_pkg::eph_ref_format(capture.merged[index-1].rec)));
      end
      previous = index;
    end
  endfunction

  // status registers and the buffer image against the model
  task automatic cap_check_capture(input eph_ref_pkg::eph_ref_capture capture,
                                   input bit check_samples = 1);
    logic [63:0] value;
    logic [2:0] state;
    logic [31:0] word;
    eph_record_t slot_record[longint];
    longint slot_index[longint];
    int mismatches = 0;

    $display("capture: %0d records merged, trigger index %0d, %0d stored, state %s",
             capture.merged.size(), capture.trigger_index, capture.stored,
             capture.final_state().name());

    cap_state(state);
    cap_expect(state == capture.final_state(),
               $sformatf("state %0d, model %0d", state, capture.final_state()));
    read_status64(RegRecordsLo, value);
    cap_expect(longint'(value) == capture.stored,
               $sformatf("record count %0d, model %0d", value, capture.stored));
    if (capture.trigger_index >= 0) begin
      read_status64(RegTrigAddrLo, value);
      cap_expect(value[AddrWidth-1:0] == capture.trigger_addr(),
                 $sformatf("trigger address %09h, model %09h (index %0d)", value,
                           capture.trigger_addr(), capture.trigger_index));
    end
    read_status64(RegOldestLo, value);
    cap_expect(value[AddrWidth-1:0] == capture.oldest_addr(),
               $sformatf("oldest %09h, model %09h", value, capture.oldest_addr()));
    if (capture.stopped) begin
      read_status64(RegCommitLo, value);
      cap_expect(value[AddrWidth-1:0] == capture.commit_addr(),
                 $sformatf("commit %09h, model %09h", value, capture.commit_addr()));
    end
    u_apb.read_ok(RegLossTotal, word);
    cap_expect(word == cap_model.total_dropped(),
               $sformatf("loss total %0d, model %0d", word, cap_model.total_dropped()));

    capture.image(slot_record, slot_index);
    foreach (slot_record[slot]) begin
      logic [LineBits-1:0] line = dram_read_line(eph_burst_addr_t'(slot >> 1));
      cap_checks++;
      if (cap_slot_data(line, slot) != slot_record[slot]) begin
        mismatches++;
        if (mismatches <= 5)
          cap_fail($sformatf("slot %09h record %0d: DRAM %s, model %s", slot << 5,
                             slot_index[slot],
                             eph_ref_pkg::eph_ref_format(eph_record_t'(cap_slot_data(line, slot))),
                             eph_ref_pkg::eph_ref_format(slot_record[slot])));
      end
    end
    foreach (cap_snapshot[burst]) begin
      for (longint half = 0; half < 2; half++) begin
        longint slot = 2 * burst + half;
        if (slot_record.exists(slot)) continue;
        cap_checks++;
        if (cap_slot_data(dram_read_line(eph_burst_addr_t'(burst)), slot) !=
            cap_slot_data(cap_snapshot[burst], slot)) begin
          mismatches++;
          if (mismatches <= 5) cap_fail($sformatf("slot %09h written, model leaves it", slot << 5));
        end
      end
    end
    if (mismatches > 5) cap_fail($sformatf("%0d buffer slots differ in all", mismatches));
    if (check_samples) cap_check_samples(capture);
    $display("capture: image of %0d slots checked, %0d pointer samples", slot_record.num(),
             cap_samples.size());
  endtask

  // trace in buffer order, for the merge cross-check
  task automatic cap_dump_trace(input eph_ref_pkg::eph_ref_capture capture, input string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      cap_fail($sformatf("cannot open %s", path));
      return;
    end
    $fdisplay(fd, "# index ts source flags");
    for (longint i = capture.oldest_index(); i < capture.stored; i++) begin
      longint slot = longint'(capture.addr(i)) >> 5;
      eph_record_t rec = eph_record_t'(cap_slot_data(dram_read_line(eph_burst_addr_t'(slot >> 1)),
                                                     slot));
      $fdisplay(fd, "%0d %016x %04x %04x", i, rec.ts, rec.source, rec.flags);
    end
    $fclose(fd);
  endtask

  function automatic eph_ref_pkg::eph_ref_capture cap_finish();
    eph_ref_pkg::eph_ref_capture capture = cap_model.finish();
    if (cap_model.errors != 0) cap_fail($sformatf("%0d reference model errors", cap_model.errors));
    return capture;
  endfunction

  function automatic void cap_expect_no_loss();
    cap_expect(cap_model.total_order_errors() == 0,
               $sformatf("%0d order errors in the stimulus", cap_model.total_order_errors()));
  endfunction

  // no loss marker may appear where the model predicts none
  function automatic void cap_expect_no_markers(input eph_ref_pkg::eph_ref_capture capture);
    eph_record_t slot_record[longint];
    longint slot_index[longint];
    int markers = 0;
    capture.image(slot_record, slot_index);
    foreach (slot_record[slot]) begin
      logic [LineBits-1:0] line = dram_read_line(eph_burst_addr_t'(slot >> 1));
      eph_record_t rec = eph_record_t'(cap_slot_data(line, slot));
      if (rec.source == LossMarkerSource) markers++;
    end
    cap_expect(markers == 0, $sformatf("%0d loss markers in a zero-loss run", markers));
  endfunction

package eph_ref_pkg;
  import eph_pkg::*;

  localparam int RefStreams = 8;
  localparam int RefFifoDepth = 64;
  localparam int RefResumeFree = 8;
  localparam longint RefCmdSlack = 2;
  localparam int unsigned RefCountMax = 32'h00ff_ffff;
  localparam longint RefNever = 64'sh7fff_ffff_ffff_ffff;
  localparam logic [63:0] RefReservedTs = '1;

  typedef logic [AddrWidth-1:0] eph_ref_addr_t;

  // AXI responses
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  function automatic eph_record_t eph_ref_marker(input int stream, input logic [63:0] first_ts,
                                                 input logic [63:0] last_ts,
                                                 input int unsigned count, input bit flag);
    eph_loss_payload_t payload;
    eph_record_t marker;
    payload = '0;
    payload.first_ts = first_ts;
    payload.last_ts = last_ts;
    payload.count = count[23:0];
    payload.stream = stream[5:0];
    marker = '0;
    marker.ts = first_ts;
    marker.source = LossMarkerSource;
    marker.flags = {15'd0, flag};
    marker.payload = payload;
    return marker;
  endfunction

  function automatic string eph_ref_format(input eph_record_t rec);
    return $sformatf("ts=%016h src=%04h flags=%04h payload=%040h", rec.ts, rec.source, rec.flags,
                     rec.payload);
  endfunction

  class eph_ref_item;
    eph_record_t rec;
    int stream;
    longint cycle;
    bit marker;

    function new(eph_record_t rec, int stream, longint cycle, bit marker);
      this.rec = rec;
      this.stream = stream;
      this.cycle = cycle;
      this.marker = marker;
    endfunction
  endclass

  // one ingress lane
  class eph_ref_lane;
    int index;
    bit hb_seen;
    logic [63:0] hb_now;
    longint hb_now_cycle;
    logic [63:0] hb_before;
    bit last_valid;
    logic [63:0] last_ts;

    // occupancy is tracked only while the test controls the drain
    bit exact;
    int occupancy;
    bit episode;
    logic [63:0] lost_first_ts;
    logic [63:0] lost_last_ts;
    int unsigned lost_count;
    bit lost_flag;

    int unsigned order_errors;
    int unsigned dropped;
    int unsigned markers;
    eph_ref_item kept[$];
    // records dropped into the open episode, in arrival order
    eph_ref_item lost[$];

    function new(int index);
      this.index = index;
      hb_seen = 0;
      hb_now = '0;
      hb_now_cycle = -1;
      hb_before = '0;
      last_valid = 0;
      last_ts = '0;
      exact = 0;
      order_errors = 0;
      dropped = 0;
      markers = 0;
      flush();
    endfunction

    function void flush();
      occupancy = 0;
      episode = 0;
      lost_count = 0;
      lost_flag = 0;
      kept.delete();
      lost.delete();
    endfunction

    // lower heartbeats are ignored, so the bound only rises
    function void heartbeat(longint cycle, logic [63:0] ts);
      if (!hb_seen) begin
        hb_seen = 1;
        hb_now = ts;
        hb_now_cycle = cycle;
        return;
      end
      if (cycle > hb_now_cycle) begin
        if (hb_now > hb_before) hb_before = hb_now;
        hb_now_cycle = cycle;
      end
      if (ts > hb_now) hb_now = ts;
    endfunction

    function logic [63:0] bound(longint cycle);
      if (!hb_seen) return '0;
      return (hb_now_cycle < cycle) ? hb_now : hb_before;
    endfunction

    function void close_episode(longint cycle);
      eph_ref_item item;
      item = new(eph_ref_marker(index, lost_first_ts, lost_last_ts, lost_count, lost_flag), index,
                 cycle, 1);
      kept.push_back(item);
      markers++;
      occupancy++;
      episode = 0;
      lost.delete();
    endfunction

    // returns 0 kept, 1 order error, 2 dropped
    function int offer(longint cycle, eph_record_t rec);
      if ((last_valid && rec.ts < last_ts) || rec.ts < bound(cycle) || rec.ts == RefReservedTs) begin
        order_errors++;
        return 1;
      end
      last_valid = 1;
      last_ts = rec.ts;

      if (exact && episode && RefFifoDepth - occupancy >= RefResumeFree) close_episode(cycle);

      if (exact && episode) begin
        lost_last_ts = rec.ts;
        if (lost_count < RefCountMax) lost_count++;
        lost_flag |= rec.flags[TriggerFlagBit];
        dropped++;
        lose(cycle, rec);
        return 2;
      end

      if (exact && occupancy >= RefFifoDepth) begin
        episode = 1;
        lost_first_ts = rec.ts;
        lost_last_ts = rec.ts;
        lost_count = 1;
        lost_flag = rec.flags[TriggerFlagBit];
        dropped++;
        lost.delete();
        lose(cycle, rec);
        return 2;
      end

      begin
        eph_ref_item item;
        item = new(rec, index, cycle, 0);
        kept.push_back(item);
      end
      if (exact) occupancy++;
      return 0;
    endfunction

    function void lose(longint cycle, eph_record_t rec);
      eph_ref_item item;
      item = new(rec, index, cycle, 0);
      lost.push_back(item);
    endfunction

    // The cycle in which the FIFO regains 8 free slots is the design's. Given the number of records
    // the design counted into the open episode, the record after them arrived with the marker and
    // went through the holding register, and every later one was kept behind it.
    function bit settle_episode(int unsigned count);
      eph_ref_item later[$];
      if (!episode || count == 0 || count >= lost.size()) return 0;
      later = lost[count:$];
      lost_last_ts = lost[count-1].rec.ts;
      lost_count = (count < RefCountMax) ? count : RefCountMax;
      lost_flag = 0;
      for (int i = 0; i < int'(count); i++) lost_flag |= lost[i].rec.flags[TriggerFlagBit];
      dropped -= later.size();
      close_episode(later[0].cycle);
      foreach (later[i]) begin
        kept.push_back(later[i]);
        occupancy++;
      end
      return 1;
    endfunction

    function void drain(longint cycle, int count);
      occupancy -= count;
      if (occupancy < 0) occupancy = 0;
      if (episode && RefFifoDepth - occupancy >= RefResumeFree) close_episode(cycle);
    endfunction
  endclass

  // one capture, from its ARM to the next
  class eph_ref_capture;
    longint arm_cycle;
    eph_buffer_cfg_t cfg;
    // the ECC build writes the final half burst as a full line with a zero second half
    bit ecc;
    longint force_cycle;
    longint disarm_cycle;
    eph_ref_item items[RefStreams][$];

    eph_ref_item merged[$];
    longint trigger_index;
    longint flag_index;
    longint force_index;
    bit force_accepted;
    longint stored;
    bit stopped;
    int unsigned ambiguous;

    function new(longint arm_cycle, eph_buffer_cfg_t cfg, bit ecc = 0);
      this.arm_cycle = arm_cycle;
      this.cfg = cfg;
      this.ecc = ecc;
      force_cycle = -1;
      disarm_cycle = -1;
      trigger_index = -1;
      flag_index = -1;
      force_index = -1;
      force_accepted = 0;
      stored = 0;
      stopped = 0;
      ambiguous = 0;
    endfunction

    function longint slots();
      return 2 * longint'(cfg.size);
    endfunction

    function eph_ref_addr_t addr(longint index);
      longint slot;
      slot = index % slots();
      return eph_ref_addr_t'(64 * longint'(cfg.base) + 32 * slot);
    endfunction

    // stable merge by (timestamp, stream index)
    function void merge();
      int head[RefStreams];
      merged.delete();
      foreach (head[s]) head[s] = 0;
      forever begin
        int best;
        best = -1;
        for (int s = 0; s < RefStreams; s++) begin
          if (head[s] < items[s].size()) begin
            if (best < 0 || items[s][head[s]].rec.ts < items[best][head[best]].rec.ts) best = s;
          end
        end
        if (best < 0) break;
        merged.push_back(items[best][head[best]]);
        head[best]++;
      end
    endfunction

    // the records offered up to the command must all sort ahead of the later ones
    function longint arrived_before(longint cycle);
      longint count;
      bit later_seen;
      count = 0;
      later_seen = 0;
      foreach (merged[i]) begin
        if (merged[i].cycle > cycle - RefCmdSlack && merged[i].cycle <= cycle + RefCmdSlack)
          ambiguous++;
        if (merged[i].cycle <= cycle) begin
          if (later_seen) ambiguous++;
          count++;
        end else begin
          later_seen = 1;
        end
      end
      return count;
    endfunction

    function void finish();
      longint total;
      longint limit;
      merge();
      total = longint'(merged.size());

      flag_index = -1;
      for (longint i = longint'(cfg.pre_count); i < total; i++) begin
        if (merged[i].rec.flags[TriggerFlagBit]) begin
          flag_index = i;
          break;
        end
      end

      // FORCE_TRIGGER applies only while still armed
      force_index = -1;
      force_accepted = 0;
      if (force_cycle >= 0) begin
        longint seen;
        seen = arrived_before(force_cycle);
        force_accepted = (flag_index < 0 || flag_index >= seen);
        if (disarm_cycle >= 0 && disarm_cycle < force_cycle) force_accepted = 0;
        if (force_accepted) begin
          force_index = (seen > longint'(cfg.pre_count)) ? seen : longint'(cfg.pre_count);
          if (force_index >= total) force_index = -1;
        end
      end

      trigger_index = flag_index;
      if (force_index >= 0 && (trigger_index < 0 || force_index < trigger_index))
        trigger_index = force_index;

      limit = total;
      if (disarm_cycle >= 0) limit = arrived_before(disarm_cycle);
      if (trigger_index >= limit) trigger_index = -1;

      stopped = (disarm_cycle >= 0);
      stored = limit;
      if (trigger_index >= 0 && trigger_index + 1 + longint'(cfg.post_count) <= limit) begin
        stored = trigger_index + 1 + longint'(cfg.post_count);
        stopped = 1;
      end
    endfunction

    // after a DISARM in traffic the design decides how many records got out of the merger
    function bit accept_stored(longint observed);
      if (disarm_cycle < 0 || observed > stored || observed < 0) return 0;
      stored = observed;
      if (trigger_index >= stored) trigger_index = -1;
      return 1;
    endfunction

    function eph_cap_state_e final_state();
      if (stopped) return CapDone;
      if (trigger_index >= 0) return CapTriggered;
      return CapArmed;
    endfunction

    function eph_ref_addr_t trigger_addr();
      return (trigger_index >= 0) ? addr(trigger_index) : '0;
    endfunction

    // the zero half of the ECC build's final line covers the oldest record after a wrap
    function longint oldest_index();
      longint kept = (ecc && stored % 2 != 0) ? slots() - 1 : slots();
      return (stored > kept) ? stored - kept : 0;
    endfunction

    function eph_ref_addr_t oldest_addr();
      return addr(oldest_index());
    endfunction

    function bit zero_half();
      return ecc && stored % 2 != 0;
    endfunction

    function eph_ref_addr_t commit_addr();
      return addr(stored);
    endfunction

    // newest record stored in each 32-byte slot, keyed by byte address / 32
    function void image(ref eph_record_t slot_record[longint], ref longint slot_index[longint]);
      slot_record.delete();
      slot_index.delete();
      for (longint i = 0; i < stored; i++) begin
        longint key;
        key = longint'(addr(i)) >> 5;
        slot_record[key] = merged[i].rec;
        slot_index[key] = i;
      end
      if (zero_half()) begin
        slot_record[longint'(addr(stored)) >> 5] = '0;
        slot_index[longint'(addr(stored)) >> 5] = stored;
      end
    endfunction

    // unwrap a reported pointer into a record index no lower than the previous one
    function longint unwrap(eph_ref_addr_t pointer, longint previous);
      longint offset;
      longint slot;
      longint index;
      offset = longint'(pointer) - 64 * longint'(cfg.base);
      if (offset < 0 || offset >= 32 * slots() || offset % 32 != 0) return -1;
      slot = offset / 32;
      index = previous - (previous % slots()) + slot;
      if (index < previous) index += slots();
      return index;
    endfunction
  endclass

  // host-visible memory, one history per 32-byte half line
  class eph_ref_write;
    logic [255:0] data;
    logic [31:0] strb;
    longint start_cycle;
    longint done_cycle;
    longint seq;
    bit capture;
  endclass

  class eph_ref_memory;
    eph_ref_write history[longint][$];
    logic [255:0] preset_data[longint];
    longint next_seq;
    longint checked_bytes;
    longint unknown_bytes;
    longint racing_bytes;

    function new();
      next_seq = 0;
      checked_bytes = 0;
      unknown_bytes = 0;
      racing_bytes = 0;
    endfunction

    function void preset(longint key, logic [255:0] data);
      preset_data[key] = data;
    endfunction

    function void write(longint key, logic [255:0] data, logic [31:0] strb, longint start_cycle,
                        longint done_cycle, bit capture);
      eph_ref_write entry;
      entry = new();
      entry.data = data;
      entry.strb = strb;
      entry.start_cycle = start_cycle;
      entry.done_cycle = done_cycle;
      entry.seq = next_seq++;
      entry.capture = capture;
      history[key].push_back(entry);
    endfunction

    // value of the newest write whose completion preceded the cycle, or the preset
    function bit settled(longint key, int byte_index, longint cycle, output logic [7:0] value);
      longint best_done;
      longint best_seq;
      bit found;
      found = preset_data.exists(key);
      if (found) value = preset_data[key][8*byte_index+:8];
      best_done = -1;
      best_seq = -1;
      if (history.exists(key)) begin
        foreach (history[key][i]) begin
          eph_ref_write entry;
          entry = history[key][i];
          if (!entry.strb[byte_index] || entry.done_cycle >= cycle) continue;
          if (entry.done_cycle > best_done ||
              (entry.done_cycle == best_done && entry.seq > best_seq)) begin
            best_done = entry.done_cycle;
            best_seq = entry.seq;
            value = entry.data[8*byte_index+:8];
            found = 1;
          end
        end
      end
      return found;
    endfunction

    // a read may return the settled value or that of any write outstanding during it
    function bit check(longint key, logic [255:0] data, longint ar_cycle, longint end_cycle,
                       output string why);
      bit ok;
      ok = 1;
      why = "";
      for (int b = 0; b < 32; b++) begin
        logic [7:0] expected;
        logic [7:0] seen;
        bit known;
        bit match;
        int racing;
        seen = data[8*b+:8];
        known = settled(key, b, ar_cycle, expected);
        match = !known || expected == seen;
        racing = 0;
        if (history.exists(key)) begin
          foreach (history[key][i]) begin
            eph_ref_write entry;
            entry = history[key][i];
            if (!entry.strb[b] || entry.done_cycle < ar_cycle || entry.start_cycle > end_cycle)
              continue;
            racing++;
            if (entry.data[8*b+:8] == seen) match = 1;
          end
        end
        if (!known && racing == 0) unknown_bytes++;
        else checked_bytes++;
        if (racing != 0) racing_bytes++;
        if (!match) begin
          ok = 0;
          if (why == "")
            why = $sformatf("byte %0d of 32-byte slot %0h: seen %02h, settled %02h, %0d racing", b,
                            key << 5, seen, expected, racing);
        end
      end
      return ok;
    endfunction
  endclass

  // whole-block model fed by the observed stimulus
  class eph_ref_model;
    eph_ref_lane lanes[RefStreams];
    eph_ref_capture captures[$];
    eph_ref_memory memory;
    eph_buffer_cfg_t buffer;
    bit ecc;
    bit capturing;
    int unsigned discarded;
    int unsigned errors;
    longint last_commit_index;
    longint burst_done_cycle[longint];
    int burst_records[longint];

    function new();
      for (int s = 0; s < RefStreams; s++) lanes[s] = new(s);
      memory = new();
      buffer = '0;
      ecc = 0;
      capturing = 0;
      discarded = 0;
      errors = 0;
      last_commit_index = 0;
    endfunction

    function void fail(string message);
      errors++;
      $display("[ref] ERROR %s", message);
    endfunction

    function void set_buffer(eph_buffer_cfg_t cfg);
      buffer = cfg;
    endfunction

    // the ECC build keeps one slot for the zero half of the final line
    function bit arm_fits(eph_buffer_cfg_t cfg);
      return longint'(cfg.pre_count) + 1 + longint'(cfg.post_count) <= 2 * longint'(cfg.size) - longint'(ecc);
    endfunction

    function eph_ref_capture current();
      return (captures.size() != 0) ? captures[$] : null;
    endfunction

    // a record must not arrive within the slack of an ARM, since its side is the design's choice
    function void arm(longint cycle);
      eph_ref_capture capture;
      capture = new(cycle, buffer, ecc);
      captures.push_back(capture);
      foreach (lanes[s]) lanes[s].flush();
      capturing = 1;
      last_commit_index = 0;
      burst_done_cycle.delete();
      burst_records.delete();
    endfunction

    function void disarm(longint cycle);
      eph_ref_capture capture;
      capture = current();
      if (capture != null && capture.disarm_cycle < 0) capture.disarm_cycle = cycle;
      capturing = 0;
      collect();
    endfunction

    function void force_trigger(longint cycle);
      eph_ref_capture capture;
      capture = current();
      if (capture != null && capture.force_cycle < 0) capture.force_cycle = cycle;
    endfunction

    function void heartbeat(longint cycle, int stream, logic [63:0] ts);
      lanes[stream].heartbeat(cycle, ts);
    endfunction

    // returns 0 kept, 1 order error, 2 dropped, 3 discarded
    function int offer(longint cycle, int stream, eph_record_t rec);
      eph_ref_capture capture;
      capture = current();
      if (!capturing || capture == null) begin
        discarded++;
        return 3;
      end
      if (cycle <= capture.arm_cycle + RefCmdSlack) capture.ambiguous++;
      return lanes[stream].offer(cycle, rec);
    endfunction

    function void drain(longint cycle, int stream, int count);
      lanes[stream].drain(cycle, count);
    endfunction

    function void set_exact(int stream, bit exact);
      lanes[stream].exact = exact;
    endfunction

    // move the lanes' kept records into the current capture
    function void collect();
      eph_ref_capture capture;
      capture = current();
      if (capture == null) return;
      foreach (lanes[s]) begin
        foreach (lanes[s].kept[i]) capture.items[s].push_back(lanes[s].kept[i]);
        lanes[s].kept.delete();
      end
    endfunction

    function eph_ref_capture finish();
      eph_ref_capture capture;
      collect();
      capture = current();
      if (capture != null) begin
        capture.finish();
        if (capture.ambiguous != 0)
          fail($sformatf("%0d records arrived within %0d cycles of a command", capture.ambiguous,
                         RefCmdSlack));
      end
      return capture;
    endfunction

    function int unsigned total_markers();
      int unsigned count;
      count = 0;
      foreach (lanes[s]) count += lanes[s].markers;
      return count;
    endfunction

    function int unsigned total_dropped();
      int unsigned count;
      count = 0;
      foreach (lanes[s]) count += lanes[s].dropped;
      return count;
    endfunction

    function int unsigned total_order_errors();
      int unsigned count;
      count = 0;
      foreach (lanes[s]) count += lanes[s].order_errors;
      return count;
    endfunction

    // a sampled committed pointer only moves forward, stays even until the final half burst,
    // and never passes the records predicted for the capture
    function longint check_commit(eph_ref_addr_t pointer, longint limit, string where);
      eph_ref_capture capture;
      longint index;
      capture = current();
      if (capture == null) begin
        fail($sformatf("%s: commit pointer with no capture", where));
        return -1;
      end
      index = capture.unwrap(pointer, last_commit_index);
      if (index < 0) begin
        fail($sformatf("%s: commit pointer %09h outside the buffer", where, pointer));
        return -1;
      end
      if (index > limit) fail($sformatf("%s: commit index %0d beyond %0d", where, index, limit));
      if (index % 2 != 0 && index != limit)
        fail($sformatf("%s: odd commit index %0d before the final half burst", where, index));
      last_commit_index = index;
      return index;
    endfunction

    // last write data phase of each capture burst, as seen on the DFI
    function void burst_done(longint burst, int records, longint cycle);
      if (burst_done_cycle.exists(burst)) begin
        fail($sformatf("capture burst %0d written twice (cycles %0d and %0d)", burst,
                       burst_done_cycle[burst], cycle));
        return;
      end
      burst_done_cycle[burst] = cycle;
      burst_records[burst] = records;
    endfunction

    // records in the longest prefix of bursts whose last data phase left before the cycle
    function longint committed_before(longint cycle);
      longint records;
      records = 0;
      for (longint burst = 0; burst_done_cycle.exists(burst); burst++) begin
        if (burst_done_cycle[burst] >= cycle) break;
        records += burst_records[burst];
        if (burst_records[burst] != 2) break;
      end
      return records;
    endfunction

    // a committed pointer read in the given cycle against the bursts done before it
    function longint check_commit_at(eph_ref_addr_t pointer, longint cycle, string where);
      return check_commit(pointer, committed_before(cycle), where);
    endfunction

    // capture bursts as memory writes; done is the first cycle the commit pointer covered them
    function void capture_writes(eph_ref_capture capture, longint commit_cycle[$],
                                 longint commit_index[$]);
      int sample;
      sample = 0;
      for (longint pair = 0; 2 * pair < capture.stored; pair++) begin
        longint first;
        longint last;
        longint start_cycle;
        longint done_cycle;
        longint key;
        first = 2 * pair;
        last = (first + 1 < capture.stored) ? first + 1 : first;
        start_cycle = capture.merged[last].cycle;
        if (capture.merged[first].cycle > start_cycle) start_cycle = capture.merged[first].cycle;
        while (sample < commit_index.size() && commit_index[sample] <= last) sample++;
        done_cycle = (sample < commit_index.size()) ? commit_cycle[sample] : RefNever;
        key = longint'(capture.addr(first)) >> 5;
        memory.write(key, capture.merged[first].rec, '1, start_cycle, done_cycle, 1);
        if (last != first) memory.write(key + 1, capture.merged[last].rec, '1, start_cycle,
                                        done_cycle, 1);
        else if (capture.ecc) memory.write(longint'(capture.addr(last + 1)) >> 5, '0, '1, start_cycle,
                                           done_cycle, 1);
      end
    endfunction
  endclass

  // response of an AXI burst, with the beat addresses it covers
  function automatic logic [1:0] eph_ref_axi_resp(input logic [32:0] addr, input logic [7:0] len,
                                                  input logic [2:0] size,
                                                  input logic [1:0] burst, input bit init_done);
    longint last_byte;
    if (!init_done) return RespSlverr;
    if (burst == 2'b00 || burst == 2'b11 || size != 3'd5) return RespSlverr;
    if (burst == 2'b10) begin
      if (!(len inside {8'd1, 8'd3, 8'd7, 8'd15})) return RespSlverr;
      if (addr[4:0] != 5'd0) return RespSlverr;
      return RespOkay;
    end
    last_byte = longint'(addr) - longint'(addr[4:0]) + 32 * (longint'(len) + 1) - 1;
    if (last_byte > 64'h1_ffff_ffff) return RespDecerr;
    return RespOkay;
  endfunction

  function automatic logic [32:0] eph_ref_beat_addr(input logic [32:0] addr, input logic [7:0] len,
                                                    input logic [1:0] burst, input int beat);
    longint start;
    longint span;
    longint lower;
    start = longint'(addr) & ~longint'(31);
    if (burst != 2'b10) return 33'(start + 32 * beat);
    span = 32 * (longint'(len) + 1);
    lower = start - (start % span);
    return 33'(lower + ((start - lower + 32 * beat) % span));
  endfunction

  // LOAD_TIMING checks, returning the EPH_CMD_ERROR code
  function automatic int eph_ref_load_check(input eph_timing_t t, input eph_policy_t p,
                                            input eph_buffer_cfg_t b);
    if (t.trc < t.tras + t.trp || t.tras < t.trcd || t.tccd_l < t.tccd_s ||
        t.trrd_l < t.trrd_s || t.twtr_l < t.twtr_s || int'(t.tcl) + 10 <= int'(t.tcwl) ||
        t.tcwl < 16 || t.tcl < 8 || t.tcl > 128 || t.tcwl > 128 ||
        t.trcd == 0 || t.trp == 0 || t.tccd_s == 0 || t.trefi == 0 || t.txp == 0 ||
        t.txs == 0 || t.tpd == 0 || t.tcsr == 0 || int'(t.trefi) <= int'(t.trfc))
      return 2;
    if (p.refsb_enable && !t.fgr_mode) return 3;
    if (b.size == 0 || longint'(b.base) + longint'(b.size) > (64'd1 << 27)) return 4;
    if (p.wm_low >= p.wm_high || p.wm_high > 64 || p.batch_count == 0 || p.batch_min == 0 ||
        p.batch_min > 32 || p.read_headroom > 64 || p.batch_time >= 16'(p.age_cap) || p.capture_age_cap == 0 || p.capture_age_cap > p.age_cap ||
        p.refresh_limit < 2 || p.refresh_limit > 8)
      return 5;
    return 0;
  endfunction

  // RUN_INIT refusal, returning the EPH_CMD_ERROR code
  function automatic int eph_ref_run_init_check(input logic [2:0] capture_state,
                                                input bit init_busy, input bit update_busy,
                                                input bit timing_loaded, input bit phy_ready);
    if (!(capture_state inside {3'd0, 3'd4}) || init_busy || update_busy) return 1;
    if (!timing_loaded) return 6;
    if (!phy_ready) return 7;
    return 0;
  endfunction

  // ARM refusal, returning the EPH_CMD_ERROR code
  function automatic int eph_ref_arm_check(input logic [2:0] capture_state, input bit init_busy,
                                           input bit writes_in_flight, input bit fill_busy,
                                           input bit timing_loaded, input bit init_done,
                                           input eph_buffer_cfg_t b, input bit ecc = 0);
    longint slots = 2 * longint'(b.size) - (ecc ? 1 : 0);
    if (!(capture_state inside {3'd0, 3'd4}) || init_busy || writes_in_flight || fill_busy) return 1;
    if (!timing_loaded) return 6;
    if (!init_done) return 7;
    if (longint'(b.pre_count) + 1 + longint'(b.post_count) > slots) return 8;
    return 0;
  endfunction

  // staging registers, locked while armed or while init runs
  function automatic bit eph_ref_staging(input logic [11:0] addr, input bit ecc = 0);
    if (ecc && addr >= 12'h0ac && addr <= 12'h0b8 && addr[1:0] == 2'b00) return 1;
    return (addr >= 12'h040 && addr <= 12'h0a4) || (addr >= 12'h400 && addr[3:0] != 4'hc);
  endfunction

  // the ECC registers exist only on the ECC build
  function automatic bit eph_ref_mapped(input logic [11:0] addr, input bit ecc = 0);
    if (addr[1:0] != 2'b00) return 0;
    if (addr <= 12'h018) return 1;
    if (addr >= 12'h040 && addr <= 12'h0a8) return 1;
    if (addr >= 12'h100 && addr <= 12'h128) return 1;
    if (addr >= 12'h140 && addr <= 12'h184) return 1;
    if (addr >= 12'h400 && addr[3:0] != 4'hc) return 1;
    if (ecc && addr >= 12'h01c && addr <= 12'h028) return 1;
    if (ecc && addr >= 12'h0ac && addr <= 12'h0b8) return 1;
    if (ecc && addr >= 12'h188 && addr <= 12'h1ac) return 1;
    return 0;
  endfunction

  // the scrub part of LOAD_TIMING on the ECC build, returning the EPH_CMD_ERROR code
  function automatic int eph_ref_scrub_check(input longint base, input longint size, input longint interval,
                                             input longint wait_cycles);
    if (base + size > (64'd1 << 27)) return 4;
    if (interval == 0 || wait_cycles == 0) return 5;
    return 0;
  endfunction

endpackage

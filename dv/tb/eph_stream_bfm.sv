module eph_stream_bfm
  import eph_pkg::*;
#(
    parameter int Streams = 8
) (
    input logic clk,
    output logic [Streams-1:0] stream_valid,
    output logic [Streams-1:0][255:0] stream_record,
    output logic [Streams-1:0][63:0] stream_heartbeat
);

  typedef struct {
    longint cycle;
    int stream;
    eph_record_t rec;
  } driven_t;

  // per-stream settings
  int rate[Streams];
  int burst_length[Streams];
  int burst_gap[Streams];
  int skew[Streams];
  int heartbeat_lag[Streams];
  bit silent[Streams];
  int trigger_per_million[Streams];
  bit trigger_next[Streams];
  bit order_error_next[Streams];
  // one record in the next cycle even while stopped, optionally with a chosen timestamp
  bit single_next[Streams];
  bit forced_next[Streams];
  logic [63:0] forced_ts[Streams];
  bit ended[Streams];
  bit random_flags = 1;

  bit running = 0;
  int tie_cycles = 0;
  longint cycle = 0;
  longint ts_base = 64'd1000;
  longint last_ts[Streams];
  int burst_left[Streams];
  int gap_left[Streams];
  longint records_driven = 0;
  driven_t driven[$];
  bit keep_log = 1;
  int dump_fd = 0;
  event record_driven;

  initial begin
    stream_valid = '0;
    stream_record = '0;
    stream_heartbeat = '0;
    for (int i = 0; i < Streams; i++) begin
      rate[i] = 0;
      burst_length[i] = 0;
      burst_gap[i] = 0;
      skew[i] = 0;
      heartbeat_lag[i] = 0;
      silent[i] = 0;
      trigger_per_million[i] = 0;
      trigger_next[i] = 0;
      order_error_next[i] = 0;
      single_next[i] = 0;
      forced_next[i] = 0;
      forced_ts[i] = '0;
      ended[i] = 0;
      last_ts[i] = 0;
      burst_left[i] = 0;
      gap_left[i] = 0;
    end
  end

  // rate is in records per 1024 cycles
  function automatic void configure(input int stream, input int records_per_1024,
                                    input int stream_skew = 0, input int burst = 0,
                                    input int gap = 0);
    rate[stream] = records_per_1024;
    skew[stream] = stream_skew;
    burst_length[stream] = burst;
    burst_gap[stream] = gap;
    burst_left[stream] = burst;
    gap_left[stream] = 0;
  endfunction

  function automatic void start();
    running = 1;
  endfunction

  function automatic void stop();
    running = 0;
  endfunction

  // every stream sends one record with the same timestamp in each of the next cycles
  function automatic void tie(input int cycles);
    tie_cycles = cycles;
  endfunction

  function automatic void open_dump(input string path);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) $error("streams: cannot open %s", path);
    else $fdisplay(dump_fd, "cycle stream ts source flags payload");
  endfunction

  function automatic void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  function automatic eph_record_t make_record(input int stream, input longint ts);
    eph_record_t rec;
    logic [15:0] source;
    logic [15:0] flags;
    source = 16'($urandom);
    if (source == LossMarkerSource) source = 16'(stream);
    flags = random_flags ? 16'($urandom) : 16'd0;
    flags[TriggerFlagBit] = trigger_next[stream] ||
        (trigger_per_million[stream] > 0 && $urandom_range(999_999) < trigger_per_million[stream]);
    trigger_next[stream] = 0;
    rec.ts = ts;
    rec.source = source;
    rec.flags = flags;
    for (int w = 0; w < 5; w++) rec.payload[32*w+:32] = $urandom;
    return rec;
  endfunction

  function automatic bit wants_record(input int stream);
    if (silent[stream] || rate[stream] == 0) return 0;
    if (burst_length[stream] > 0) begin
      if (gap_left[stream] > 0) begin
        gap_left[stream]--;
        if (gap_left[stream] == 0) burst_left[stream] = burst_length[stream];
        return 0;
      end
      if ($urandom_range(1023) >= rate[stream]) return 0;
      burst_left[stream]--;
      if (burst_left[stream] <= 0) gap_left[stream] = burst_gap[stream] > 0 ? burst_gap[stream] : 1;
      return 1;
    end
    return $urandom_range(1023) < rate[stream];
  endfunction

  always @(posedge clk) begin
    automatic longint now_ts = ts_base + cycle;
    automatic longint tie_ts = now_ts - 600;
    for (int i = 0; i < Streams; i++) if (last_ts[i] > tie_ts) tie_ts = last_ts[i];
    for (int i = 0; i < Streams; i++) begin
      automatic longint local_ts = now_ts - skew[i];
      bit send;
      if (local_ts < last_ts[i]) local_ts = last_ts[i];
      send = running && (tie_cycles > 0 ? !silent[i] : wants_record(i));
      if (tie_cycles > 0) local_ts = tie_ts;
      send = send || single_next[i] || forced_next[i];
      single_next[i] = 0;
      if (send) begin
        eph_record_t rec;
        driven_t entry;
        automatic longint ts = local_ts;
        if (order_error_next[i] && last_ts[i] > 0) ts = last_ts[i] - 1;
        order_error_next[i] = 0;
        rec = make_record(i, ts);

        // a forced timestamp leaves the stream's own sequence alone
        if (forced_next[i]) rec.ts = forced_ts[i];
        else if (ts > last_ts[i]) last_ts[i] = ts;
        forced_next[i] = 0;
        stream_valid[i] <= 1'b1;
        stream_record[i] <= rec;
        entry.cycle = cycle + 1;
        entry.stream = i;
        entry.rec = rec;
        if (keep_log) driven.push_back(entry);
        records_driven++;
        if (dump_fd != 0)
          $fdisplay(dump_fd, "%0d %0d %0d %04x %04x %040x", entry.cycle, i, rec.ts, rec.source,
                    rec.flags, rec.payload);
      end else begin
        stream_valid[i] <= 1'b0;
        stream_record[i] <= '0;
      end
      stream_heartbeat[i] <= ended[i] ? '1 : 64'(local_ts - heartbeat_lag[i]);
      if (local_ts > last_ts[i]) last_ts[i] = local_ts;
    end
    if (tie_cycles > 0) tie_cycles--;
    cycle++;
    -> record_driven;
  end

endmodule

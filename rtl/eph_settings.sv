module eph_settings
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // staging access
    input logic write_en,
    input logic [ApbAddrWidth-1:0] addr,
    input logic [31:0] write_data,
    output logic [31:0] read_data,
    output logic hit,

    // LOAD_TIMING
    input logic load,
    output logic [3:0] load_error,
    output logic arm_too_large,
    output logic spacings_differ,
    output logic refresh_differ,

    // applied set
    output eph_timing_t timing,
    output eph_policy_t policy,
    output eph_buffer_cfg_t buffer_cfg,
    output eph_hash_t hash,
    output logic timing_loaded,
    // high in the first cycle of an applied set whose spacings differ from the last
    output logic timing_new,
    output logic [6:0] init_length,

    // applied scrub range and pacing, ECC build
    output eph_burst_addr_t scrub_base,
    output logic [BurstAddrWidth-1:0] scrub_size,
    output logic [23:0] scrub_interval,
    output logic [15:0] scrub_wait
);

  localparam bit Ecc = CFG.ecc != 0;

  localparam logic [11:0] RegTClCwl = 12'h040;
  localparam logic [11:0] RegTRasRc = 12'h044;
  localparam logic [11:0] RegTCcdFaw = 12'h048;
  localparam logic [11:0] RegTWrRtp = 12'h04c;
  localparam logic [11:0] RegTRfc = 12'h050;
  localparam logic [11:0] RegTRefi = 12'h054;
  localparam logic [11:0] RegTPd = 12'h058;
  localparam logic [11:0] RegRefCtrl = 12'h05c;
  localparam logic [11:0] RegBufBaseLo = 12'h060;
  localparam logic [11:0] RegBufBaseHi = 12'h064;
  localparam logic [11:0] RegBufSize = 12'h068;
  localparam logic [11:0] RegPreCount = 12'h06c;
  localparam logic [11:0] RegPostCount = 12'h070;
  localparam logic [11:0] RegAge = 12'h074;
  localparam logic [11:0] RegWatermark = 12'h078;
  localparam logic [11:0] RegBatchTime = 12'h07c;
  localparam logic [11:0] RegHashBg0 = 12'h080;
  localparam logic [11:0] RegHashBg1 = 12'h084;
  localparam logic [11:0] RegHashBg2 = 12'h088;
  localparam logic [11:0] RegHashBa0 = 12'h08c;
  localparam logic [11:0] RegHashBa1 = 12'h090;
  localparam logic [11:0] RegIdle = 12'h094;
  localparam logic [11:0] RegUpdate = 12'h098;
  localparam logic [11:0] RegInitLen = 12'h09c;
  localparam logic [11:0] RegTPower = 12'h0a0;
  localparam logic [11:0] RegCaptureAge = 12'h0a4;
  localparam logic [11:0] RegAdmit = 12'h0a8;
  localparam logic [11:0] RegScrubBase = 12'h0ac;
  localparam logic [11:0] RegScrubSize = 12'h0b0;
  localparam logic [11:0] RegScrubInterval = 12'h0b4;
  localparam logic [11:0] RegScrubWait = 12'h0b8;
  localparam logic [11:0] RegLastStaging = Ecc ? RegScrubWait : RegAdmit;

  // refusal codes of the register header
  localparam logic [3:0] ErrNone = 4'd0;
  localparam logic [3:0] ErrTiming = 4'd2;
  localparam logic [3:0] ErrRefreshMode = 4'd3;
  localparam logic [3:0] ErrBuffer = 4'd4;
  localparam logic [3:0] ErrPolicy = 4'd5;

  localparam eph_policy_t PolicyReset = '{
      age_cap: 12'd1000,
      capture_age_cap: 12'd192,
      wm_high: 7'd64,
      wm_low: 7'd40,
      batch_count: 6'd20,
      batch_time: 16'd320,
      batch_min: 6'd20,
      read_headroom: 7'd13,
      refresh_limit: 4'd4,
      refsb_enable: 1'b1,
      idle_pd: 16'd1000,
      idle_sr: 16'd20000,
      phyupd_limit: 12'd1796,
      ctrlupd_interval: 16'd0
  };

  localparam eph_buffer_cfg_t BufferReset = '0;
  localparam eph_hash_t HashReset = '0;

  typedef struct packed {
    eph_burst_addr_t base;
    logic [BurstAddrWidth-1:0] size;
    logic [23:0] interval;
    logic [15:0] wait_cycles;
  } scrub_t;

  localparam scrub_t ScrubReset = '{
      base: '0,
      size: '0,
      interval: 24'd1024,
      wait_cycles: 16'd2048
  };

  // LOAD_TIMING checks, first failing group wins, reading only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  // the data path fetches a write line three cycles ahead and queues 16 bursts in flight
  localparam logic [7:0] MinCwl = 8'd16;
  localparam logic [7:0] MinCl = 8'd8;
  localparam logic [7:0] MaxLatency = 8'd128;
  // A changed set holds the bus until at most the longest spacing plus 19 clocks after the start of
  // the access cycle, and 391 is tCWL + 8 + tWR at their largest. The 3 clocks more leave a cycle
  // for the tick's rounding, so at most one tick falls in the hold.
  localparam logic [10:0] LongestSpacing = 11'd391;
  localparam logic [10:0] HoldMargin = 11'd22;

  function automatic logic [10:0] hold_window(input eph_timing_t t);
    logic [10:0] longest;
    longest = LongestSpacing;
    if ({1'b0, t.txs} > longest) longest = {1'b0, t.txs};
    if ({1'b0, t.trfc} > longest) longest = {1'b0, t.trfc};
    if ({1'b0, t.trfcsb} > longest) longest = {1'b0, t.trfcsb};
    return longest + HoldMargin;
  endfunction

  function automatic logic [3:0] check_staging(input eph_timing_t t, input eph_policy_t p,
                                               input eph_buffer_cfg_t b, input scrub_t s);
    logic [8:0] ras_rp;
    logic [8:0] cl_10;
    logic [BurstAddrWidth:0] buffer_end;
    logic [BurstAddrWidth:0] scrub_end;
    logic timing_bad;
    ras_rp = {1'b0, t.tras} + {1'b0, t.trp};
    cl_10 = {1'b0, t.tcl} + 9'd10;
    buffer_end = {1'b0, b.base} + {1'b0, b.size};
    scrub_end = {1'b0, s.base} + {1'b0, s.size};
    timing_bad = ({1'b0, t.trc} < ras_rp) || (t.tras < t.trcd) || (t.tccd_l < t.tccd_s) ||
        (t.trrd_l < t.trrd_s) || (t.twtr_l < t.twtr_s) || (cl_10 <= {1'b0, t.tcwl}) ||
        (t.tcl == '0) || (t.tcwl == '0) || (t.trcd == '0) || (t.trp == '0) ||
        (t.tccd_s == '0) || (t.trefi == '0) || (t.trefi <= {5'd0, hold_window(t)}) ||
        (t.txp == '0) || (t.txs == '0) || (t.tpd == '0) || (t.tcsr == '0) ||
        (t.tcwl < MinCwl) || (t.tcl < MinCl) || (t.tcwl > MaxLatency) || (t.tcl > MaxLatency);
    if (timing_bad) begin
      return ErrTiming;
    end
    if (p.refsb_enable && !t.fgr_mode) begin
      return ErrRefreshMode;
    end
    if ((b.size == '0) || (buffer_end > {1'b1, {BurstAddrWidth{1'b0}}})) begin
      return ErrBuffer;
    end
    if (Ecc && (scrub_end > {1'b1, {BurstAddrWidth{1'b0}}})) begin
      return ErrBuffer;
    end
    if ((p.wm_low >= p.wm_high) || (p.wm_high > 7'd64) || (p.batch_count == '0) ||
        (p.batch_min == '0) || (p.batch_min > 6'd32) || (p.read_headroom > 7'd64) || (p.batch_time >= 16'(p.age_cap)) ||
        (p.capture_age_cap == '0) || (p.capture_age_cap > p.age_cap) ||
        (p.refresh_limit < 4'd2) || (p.refresh_limit > 4'd8)) begin
      return ErrPolicy;
    end
    if (Ecc && ((s.interval == '0) || (s.wait_cycles == '0))) begin
      return ErrPolicy;
    end
    return ErrNone;
  endfunction

  // Pre + 1 + post must fit in twice the size, in records. On the ECC build the zero half of
  // the final line can cover the oldest record, so one record less fits.
  function automatic logic arm_size_exceeded(input eph_buffer_cfg_t b);
    logic [29:0] needed;
    needed = {2'b0, b.pre_count} + {2'b0, b.post_count} + 30'd1;
    if (Ecc) begin
      return needed >= {2'b0, b.size, 1'b0};
    end
    return needed > {2'b0, b.size, 1'b0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  eph_timing_t staged_timing;
  eph_policy_t staged_policy;
  eph_buffer_cfg_t staged_buffer;
  eph_hash_t staged_hash;
  scrub_t staged_scrub;
  scrub_t scrub;

  assign hit = (addr >= RegTClCwl) && (addr <= RegLastStaging) && (addr[1:0] == 2'b00);

  // read-back of the staging set
  always_comb begin
    read_data = '0;
    unique case (addr)
      RegTClCwl: begin
        read_data = {staged_timing.trp, staged_timing.trcd, staged_timing.tcwl, staged_timing.tcl};
      end
      RegTRasRc: begin
        read_data = {
          staged_timing.trrd_l, staged_timing.trrd_s, staged_timing.trc, staged_timing.tras
        };
      end
      RegTCcdFaw: begin
        read_data = {
          staged_timing.tfaw, staged_timing.tccd_l_wr, staged_timing.tccd_l, staged_timing.tccd_s
        };
      end
      RegTWrRtp: begin
        read_data = {
          staged_timing.trtp, staged_timing.twtr_l, staged_timing.twtr_s, staged_timing.twr
        };
      end
      RegTRfc: begin
        read_data = {6'd0, staged_timing.trfcsb, 6'd0, staged_timing.trfc};
      end
      RegTRefi: begin
        read_data = {8'd0, staged_timing.trefsbrd, staged_timing.trefi};
      end
      RegTPd: begin
        read_data = {6'd0, staged_timing.txs, 8'd0, staged_timing.txp};
      end
      RegRefCtrl: begin
        read_data[0]   = staged_timing.fgr_mode;
        read_data[1]   = staged_policy.refsb_enable;
        read_data[7:4] = staged_policy.refresh_limit;
      end
      RegBufBaseLo: begin
        read_data = {staged_buffer.base[25:0], 6'd0};
      end
      RegBufBaseHi: begin
        read_data[0] = staged_buffer.base[26];
      end
      RegBufSize: begin
        read_data = 32'(staged_buffer.size);
      end
      RegPreCount: begin
        read_data = 32'(staged_buffer.pre_count);
      end
      RegPostCount: begin
        read_data = 32'(staged_buffer.post_count);
      end
      RegAge: begin
        read_data = 32'(staged_policy.age_cap);
      end
      RegWatermark: begin
        read_data = {
          10'd0, staged_policy.batch_count, 1'b0, staged_policy.wm_low, 1'b0, staged_policy.wm_high
        };
      end
      RegBatchTime: begin
        read_data = 32'(staged_policy.batch_time);
      end
      RegHashBg0: begin
        read_data = 32'(staged_hash.bg0);
      end
      RegHashBg1: begin
        read_data = 32'(staged_hash.bg1);
      end
      RegHashBg2: begin
        read_data = 32'(staged_hash.bg2);
      end
      RegHashBa0: begin
        read_data = 32'(staged_hash.ba0);
      end
      RegHashBa1: begin
        read_data = 32'(staged_hash.ba1);
      end
      RegIdle: begin
        read_data = {staged_policy.idle_sr, staged_policy.idle_pd};
      end
      RegUpdate: begin
        read_data = {staged_policy.ctrlupd_interval, 4'd0, staged_policy.phyupd_limit};
      end
      RegInitLen: begin
        read_data = 32'(init_length);
      end
      RegTPower: begin
        read_data = {8'd0, staged_timing.tcpded, staged_timing.tcsr, staged_timing.tpd};
      end
      RegCaptureAge: begin
        read_data = 32'(staged_policy.capture_age_cap);
      end
      RegAdmit: begin
        read_data = {17'd0, staged_policy.read_headroom, 2'd0, staged_policy.batch_min};
      end
      RegScrubBase: begin
        if (Ecc) read_data = 32'(staged_scrub.base);
      end
      RegScrubSize: begin
        if (Ecc) read_data = 32'(staged_scrub.size);
      end
      RegScrubInterval: begin
        if (Ecc) read_data = 32'(staged_scrub.interval);
      end
      RegScrubWait: begin
        if (Ecc) read_data = 32'(staged_scrub.wait_cycles);
      end
      default: ;
    endcase
  end

  // staging set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_timing <= EphTimingDdr5_4800;
      staged_policy <= PolicyReset;
      staged_buffer <= BufferReset;
      staged_hash   <= HashReset;
      init_length   <= '0;
    end else if (write_en) begin
      unique case (addr)
        RegTClCwl: begin
          staged_timing.tcl  <= write_data[7:0];
          staged_timing.tcwl <= write_data[15:8];
          staged_timing.trcd <= write_data[23:16];
          staged_timing.trp  <= write_data[31:24];
        end
        RegTRasRc: begin
          staged_timing.tras <= write_data[7:0];
          staged_timing.trc <= write_data[15:8];
          staged_timing.trrd_s <= write_data[23:16];
          staged_timing.trrd_l <= write_data[31:24];
        end
        RegTCcdFaw: begin
          staged_timing.tccd_s <= write_data[7:0];
          staged_timing.tccd_l <= write_data[15:8];
          staged_timing.tccd_l_wr <= write_data[23:16];
          staged_timing.tfaw <= write_data[31:24];
        end
        RegTWrRtp: begin
          staged_timing.twr <= write_data[7:0];
          staged_timing.twtr_s <= write_data[15:8];
          staged_timing.twtr_l <= write_data[23:16];
          staged_timing.trtp <= write_data[31:24];
        end
        RegTRfc: begin
          staged_timing.trfc   <= write_data[9:0];
          staged_timing.trfcsb <= write_data[25:16];
        end
        RegTRefi: begin
          staged_timing.trefi <= write_data[15:0];
          staged_timing.trefsbrd <= write_data[23:16];
        end
        RegTPd: begin
          staged_timing.txp <= write_data[7:0];
          staged_timing.txs <= write_data[25:16];
        end
        RegRefCtrl: begin
          staged_timing.fgr_mode <= write_data[0];
          staged_policy.refsb_enable <= write_data[1];
          staged_policy.refresh_limit <= write_data[7:4];
        end
        RegBufBaseLo: staged_buffer.base[25:0] <= write_data[31:6];
        RegBufBaseHi: staged_buffer.base[26] <= write_data[0];
        RegBufSize: staged_buffer.size <= write_data[BurstAddrWidth-1:0];
        RegPreCount: staged_buffer.pre_count <= write_data[27:0];
        RegPostCount: staged_buffer.post_count <= write_data[27:0];
        RegAge: staged_policy.age_cap <= write_data[11:0];
        RegWatermark: begin
          staged_policy.wm_high <= write_data[6:0];
          staged_policy.wm_low <= write_data[14:8];
          staged_policy.batch_count <= write_data[21:16];
        end
        RegBatchTime: staged_policy.batch_time <= write_data[15:0];
        RegHashBg0: staged_hash.bg0 <= write_data[RowBits-1:0];
        RegHashBg1: staged_hash.bg1 <= write_data[RowBits-1:0];
        RegHashBg2: staged_hash.bg2 <= write_data[RowBits-1:0];
        RegHashBa0: staged_hash.ba0 <= write_data[RowBits-1:0];
        RegHashBa1: staged_hash.ba1 <= write_data[RowBits-1:0];
        RegIdle: begin
          staged_policy.idle_pd <= write_data[15:0];
          staged_policy.idle_sr <= write_data[31:16];
        end
        RegUpdate: begin
          staged_policy.phyupd_limit <= write_data[11:0];
          staged_policy.ctrlupd_interval <= write_data[31:16];
        end
        RegInitLen: init_length <= write_data[6:0];
        RegTPower: begin
          staged_timing.tpd <= write_data[7:0];
          staged_timing.tcsr <= write_data[15:8];
          staged_timing.tcpded <= write_data[23:16];
        end
        RegCaptureAge: staged_policy.capture_age_cap <= write_data[11:0];
        RegAdmit: begin
          staged_policy.batch_min <= write_data[5:0];
          staged_policy.read_headroom <= write_data[14:8];
        end
        default: ;
      endcase
    end
  end

  // spacing fields of a set; tREFI and the refresh mode belong to the refresh unit
  function automatic eph_timing_t spacing_fields(input eph_timing_t t);
    eph_timing_t fields;
    fields = t;
    fields.trefi = '0;
    fields.fgr_mode = 1'b0;
    return fields;
  endfunction

  // the fields that set the refresh account's pace and limit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic refresh_fields_differ(input eph_timing_t staged_set,
                                                 input eph_policy_t staged_limits,
                                                 input eph_timing_t working_set,
                                                 input eph_policy_t working_limits);
    return (staged_set.trefi != working_set.trefi) ||
        (staged_set.fgr_mode != working_set.fgr_mode) ||
        (staged_limits.refresh_limit != working_limits.refresh_limit);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The checks and the compares with the working set are registered to keep them
  // off the APB access path. They are always current at a CMD access because
  // every access has a setup cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_error <= check_staging(EphTimingDdr5_4800, PolicyReset, BufferReset, ScrubReset);
      arm_too_large <= arm_size_exceeded(BufferReset);
      spacings_differ <= 1'b0;
      refresh_differ <= 1'b0;
    end else begin
      load_error <= check_staging(staged_timing, staged_policy, staged_buffer, staged_scrub);
      arm_too_large <= arm_size_exceeded(buffer_cfg);
      spacings_differ <= spacing_fields(staged_timing) != spacing_fields(timing);
      refresh_differ <= refresh_fields_differ(staged_timing, staged_policy, timing, policy);
    end
  end

  // applied set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing <= EphTimingDdr5_4800;
      policy <= PolicyReset;
      buffer_cfg <= BufferReset;
      hash <= HashReset;
      timing_loaded <= 1'b0;
      timing_new <= 1'b0;
    end else begin
      timing_new <= load && spacings_differ;
      if (load) begin
        timing <= staged_timing;
        policy <= staged_policy;
        buffer_cfg <= staged_buffer;
        hash <= staged_hash;
        timing_loaded <= 1'b1;
      end
    end
  end

  // scrub staging and applied set
  if (Ecc) begin : g_scrub
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_scrub <= ScrubReset;
      end else if (write_en) begin
        unique case (addr)
          RegScrubBase: staged_scrub.base <= write_data[BurstAddrWidth-1:0];
          RegScrubSize: staged_scrub.size <= write_data[BurstAddrWidth-1:0];
          RegScrubInterval: staged_scrub.interval <= write_data[23:0];
          RegScrubWait: staged_scrub.wait_cycles <= write_data[15:0];
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub <= ScrubReset;
      end else if (load) begin
        scrub <= staged_scrub;
      end
    end
  end else begin : g_no_scrub
    assign staged_scrub = ScrubReset;
    assign scrub = ScrubReset;
  end

  assign scrub_base = scrub.base;
  assign scrub_size = scrub.size;
  assign scrub_interval = scrub.interval;
  assign scrub_wait = scrub.wait_cycles;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  eph_settings_load_checked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) load |-> load_error == ErrNone);
  eph_settings_change_on_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !load |=> $stable(
      timing
  ) && $stable(
      policy
  ) && $stable(
      buffer_cfg
  ) && $stable(
      hash
  ) && $stable(
      scrub
  ));
  eph_settings_new_only_after_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !load |=> !timing_new);
  eph_settings_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_en |-> hit);
  // the timing engine sees every change of a spacing through the pulse
  eph_settings_new_on_change :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      timing_new == (spacing_fields(timing) != spacing_fields($past(timing))));
  // the checks and the compare are current in any cycle after one without a staging write or load
  eph_settings_checks_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(!write_en && !load) |->
      (load_error == check_staging(staged_timing, staged_policy, staged_buffer, staged_scrub)) &&
      (spacings_differ == (spacing_fields(staged_timing) != spacing_fields(timing))) &&
      (refresh_differ == refresh_fields_differ(staged_timing, staged_policy, timing, policy)));
  // a set is applied only with a tREFI above its longest hold, so one tick at most falls in it
  eph_settings_trefi_above_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load |-> 32'(staged_timing.trefi) > 32'(staged_timing.txs) + 32'd22 &&
      32'(staged_timing.trefi) > 32'(staged_timing.trfc) + 32'd22 &&
      32'(staged_timing.trefi) > 32'(staged_timing.trfcsb) + 32'd22 &&
      32'(staged_timing.trefi) > 32'd413);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module eph_regs
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // applied settings
    output eph_timing_t timing,
    output eph_policy_t policy,
    output eph_buffer_cfg_t buffer_cfg,
    output eph_hash_t hash,
    output logic timing_loaded,

    // commands
    output logic cmd_arm,
    output logic cmd_disarm,
    output logic cmd_force_trigger,
    output logic cmd_run_init,

    // init table window
    output logic [6:0] init_length,
    output logic table_write_en,
    output logic [5:0] table_index,
    output logic [1:0] table_word,
    output logic [31:0] table_write_data,
    input logic [31:0] table_read_data,

    // status
    input logic arm_ok,
    input eph_cap_state_e capture_state,
    input logic init_busy,
    input logic init_done,
    input logic phy_ready,
    input eph_addr_t trigger_addr,
    input eph_addr_t oldest_addr,
    input eph_addr_t commit_addr,
    input logic [63:0] record_count,

    // events
    input logic [CFG.num_streams-1:0] loss_event,
    input logic [CFG.num_streams-1:0] order_error_event,
    input eph_sched_evt_t sched_evt,
    input logic latency_valid,
    input logic [15:0] latency_cycles,
    input logic [7:0] ref_max_postpone,
    input logic trigger_event,
    input logic capture_done_event,
    input logic update_timeout_event,

    // power states, and PHY or controller update in progress
    input logic [1:0] power_state,
    input logic pd_entry_event,
    input logic sr_entry_event,
    input logic update_busy,

    // ECC build
    output eph_ecc_cfg_t ecc_cfg,
    output logic scrub_restart,
    output logic cmd_fill,
    output eph_ecc_inject_t inject,
    input logic inject_claim,
    input logic inject_sent,
    input eph_ecc_event_t ecc_event,
    input logic scrub_busy,
    input eph_burst_addr_t scrub_pos,
    input logic scrub_pass,
    input logic fill_busy,
    input logic fill_done,
    input logic rmw_issue,
    input logic writes_busy,

    output logic irq
);

  localparam int Streams = CFG.num_streams;
  localparam bit Ecc = CFG.ecc != 0;
  localparam int IrqBits = Ecc ? 9 : 6;
  localparam int CmdBits = Ecc ? 6 : 5;

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCmd = 12'h004;
  localparam logic [11:0] RegState = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00c;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegCmdError = 12'h014;
  localparam logic [11:0] RegCounterClear = 12'h018;
  localparam logic [11:0] RegTrigAddrLo = 12'h100;
  localparam logic [11:0] RegTrigAddrHi = 12'h104;
  localparam logic [11:0] RegOldestLo = 12'h108;
  localparam logic [11:0] RegOldestHi = 12'h10c;
  localparam logic [11:0] RegCommitLo = 12'h110;
  localparam logic [11:0] RegCommitHi = 12'h114;
  localparam logic [11:0] RegRecordsLo = 12'h118;
  localparam logic [11:0] RegRecordsHi = 12'h11c;
  localparam logic [11:0] RegLossTotal = 12'h120;
  localparam logic [11:0] RegOrderErrors = 12'h124;
  localparam logic [11:0] RegOrderStreams = 12'h128;
  localparam logic [11:0] RegLossStream = 12'h140;
  localparam logic [11:0] RegRowHits = 12'h160;
  localparam logic [11:0] RegRowMisses = 12'h164;
  localparam logic [11:0] RegRowConflicts = 12'h168;
  localparam logic [11:0] RegHostReads = 12'h16c;
  localparam logic [11:0] RegLatSumLo = 12'h170;
  localparam logic [11:0] RegLatSumHi = 12'h174;
  localparam logic [11:0] RegLatMax = 12'h178;
  localparam logic [11:0] RegRefMaxPostpone = 12'h17c;
  localparam logic [11:0] RegPdEntries = 12'h180;
  localparam logic [11:0] RegSrEntries = 12'h184;

  localparam logic [31:0] IdValue = 32'h4550_4831;

  // command bits
  localparam int CmdLoadTiming = 0;
  localparam int CmdRunInit = 1;
  localparam int CmdArm = 2;
  localparam int CmdDisarm = 3;
  localparam int CmdForceTrigger = 4;
  localparam int CmdFill = 5;

  // refusal codes
  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrLocked      = 4'd1,
    ErrTiming      = 4'd2,
    ErrRefreshMode = 4'd3,
    ErrBuffer      = 4'd4,
    ErrPolicy      = 4'd5,
    ErrNoTiming    = 4'd6,
    ErrNoInit      = 4'd7,
    ErrArmSize     = 4'd8,
    ErrNotArmed    = 4'd9,
    ErrCommand     = 4'd10
  } error_e;

  // interrupt bits
  localparam int IrqTrigger = 0;
  localparam int IrqCaptureDone = 1;
  localparam int IrqLoss = 2;
  localparam int IrqOrderError = 3;
  localparam int IrqInitDone = 4;
  localparam int IrqUpdateTimeout = 5;
  localparam int IrqEccFirst = 6;

  // read sources that hardware changes
  localparam int SelState = 0;
  localparam int SelIrqStatus = 1;
  localparam int SelTrigLo = 2;
  localparam int SelTrigHi = 3;
  localparam int SelOldestLo = 4;
  localparam int SelOldestHi = 5;
  localparam int SelCommitLo = 6;
  localparam int SelCommitHi = 7;
  localparam int SelRecordsLo = 8;
  localparam int SelRecordsHi = 9;
  localparam int SelLossTotal = 10;
  localparam int SelOrderErrors = 11;
  localparam int SelOrderStreams = 12;
  localparam int SelRowHits = 13;
  localparam int SelRowMisses = 14;
  localparam int SelRowConflicts = 15;
  localparam int SelHostReads = 16;
  localparam int SelLatSumLo = 17;
  localparam int SelLatSumHi = 18;
  localparam int SelLatMax = 19;
  localparam int SelRefMaxPostpone = 20;
  localparam int SelPdEntries = 21;
  localparam int SelSrEntries = 22;
  localparam int Sources = 23;

  logic access;
  logic write_access;
  logic read_access;
  logic read_setup;
  logic read_done;
  logic idle_or_done;
  logic settings_locked;
  logic writes_state;
  logic fill_running;

  logic [31:0] staging_read_data;
  logic [3:0] load_error;
  logic arm_too_large;

  logic [31:0] static_value;
  logic [31:0] static_data;
  logic [Sources-1:0] source_select;
  logic [Sources-1:0] read_select;
  logic [31:0] source_value[Sources];
  logic [Streams-1:0] loss_select_next;
  logic [Streams-1:0] loss_select;
  logic [31:0] dynamic_data;
  logic addr_mapped;
  logic addr_read_only;
  logic addr_staging;
  logic addr_table;
  logic table_refsb;
  logic loss_stream_hit;
  logic [$clog2(Streams)-1:0] loss_stream_index;
  logic ecc_hit;
  logic ecc_read_only;
  logic [31:0] ecc_read_data;

  logic cmd_write;
  logic cmd_one_hot;
  error_e cmd_refusal;
  logic cmd_accept;
  logic load_accept;
  logic fill_accept;
  logic staging_write;
  logic write_refused;

  error_e cmd_error;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_enable;
  logic [IrqBits-1:0] irq_set;
  logic [2:0] ecc_irq_set;
  logic init_busy_q;
  logic trigger_seen;

  eph_addr_t commit_shown;
  logic trig_hi;
  logic oldest_hi;
  logic commit_hi;
  logic [31:0] records_hi;
  logic [31:0] lat_sum_hi;

  logic counter_clear;
  logic [Streams-1:0][31:0] loss_stream;
  logic [31:0] loss_total;
  logic [31:0] order_errors;
  logic [Streams-1:0] order_streams;
  logic loss_seen;
  logic order_seen;
  logic [31:0] row_hits;
  logic [31:0] row_misses;
  logic [31:0] row_conflicts;
  logic [31:0] host_reads;
  logic [63:0] latency_sum;
  logic [31:0] latency_max;
  logic [31:0] pd_entries;
  logic [31:0] sr_entries;
  logic [31:0] ecc_corrected;
  logic [3:0] ecc_corrected_add;
  logic [31:0] ecc_uncorrectable;
  logic [31:0] scrub_passes;
  logic [31:0] rmw_count;

  // applied scrub settings
  eph_burst_addr_t scrub_base;
  logic [BurstAddrWidth-1:0] scrub_size;
  logic [23:0] scrub_interval;
  logic [15:0] scrub_wait;

  // APB phases
  assign access = psel && penable;
  assign write_access = access && pwrite;
  assign read_access = access && !pwrite;
  assign read_setup = psel && !penable && !pwrite;
  assign read_done = read_access && rst_n;

  // zero wait states, held low while in reset
  assign pready = access && rst_n;

  assign idle_or_done = (capture_state == CapIdle) || (capture_state == CapDone);
  assign settings_locked = !idle_or_done || init_busy;

  // capture and host writes on both builds, and fill writes and scrub write-backs on the ECC build
  assign writes_state = writes_busy;
  assign fill_running = Ecc && (cmd_fill || fill_busy);

  // address decode
  assign addr_table = (paddr[11:10] == 2'b01) && (paddr[1:0] == 2'b00) &&
      (32'(paddr[9:4]) < CFG.init_depth);
  assign loss_stream_hit = (paddr >= RegLossStream) && (paddr[1:0] == 2'b00) &&
      (32'(paddr - RegLossStream) < 32'(4 * Streams));
  assign loss_stream_index = $clog2(Streams)'((paddr - RegLossStream) >> 2);

  always_comb begin
    static_value = '0;
    source_select = '0;
    loss_select_next = '0;
    addr_mapped = 1'b1;
    addr_read_only = 1'b1;
    if (addr_table) begin
      addr_read_only = 1'b0;
      static_value = table_read_data;
    end else if (addr_staging) begin
      addr_read_only = 1'b0;
      static_value = staging_read_data;
    end else if (loss_stream_hit) begin
      loss_select_next[loss_stream_index] = 1'b1;
    end else if (ecc_hit) begin
      addr_read_only = ecc_read_only;
    end else begin
      unique case (paddr)
        RegId: static_value = IdValue;
        RegCmd: addr_read_only = 1'b0;
        RegState: source_select[SelState] = 1'b1;
        RegIrqStatus: begin
          addr_read_only = 1'b0;
          source_select[SelIrqStatus] = 1'b1;
        end
        RegIrqEnable: begin
          addr_read_only = 1'b0;
          static_value[IrqBits-1:0] = irq_enable;
        end
        RegCmdError: static_value[3:0] = cmd_error;
        RegCounterClear: addr_read_only = 1'b0;
        RegTrigAddrLo: source_select[SelTrigLo] = 1'b1;
        RegTrigAddrHi: source_select[SelTrigHi] = 1'b1;
        RegOldestLo: source_select[SelOldestLo] = 1'b1;
        RegOldestHi: source_select[SelOldestHi] = 1'b1;
        RegCommitLo: source_select[SelCommitLo] = 1'b1;
        RegCommitHi: source_select[SelCommitHi] = 1'b1;
        RegRecordsLo: source_select[SelRecordsLo] = 1'b1;
        RegRecordsHi: source_select[SelRecordsHi] = 1'b1;
        RegLossTotal: source_select[SelLossTotal] = 1'b1;
        RegOrderErrors: source_select[SelOrderErrors] = 1'b1;
        RegOrderStreams: source_select[SelOrderStreams] = 1'b1;
        RegRowHits: source_select[SelRowHits] = 1'b1;
        RegRowMisses: source_select[SelRowMisses] = 1'b1;
        RegRowConflicts: source_select[SelRowConflicts] = 1'b1;
        RegHostReads: source_select[SelHostReads] = 1'b1;
        RegLatSumLo: source_select[SelLatSumLo] = 1'b1;
        RegLatSumHi: source_select[SelLatSumHi] = 1'b1;
        RegLatMax: source_select[SelLatMax] = 1'b1;
        RegRefMaxPostpone: source_select[SelRefMaxPostpone] = 1'b1;
        RegPdEntries: source_select[SelPdEntries] = 1'b1;
        RegSrEntries: source_select[SelSrEntries] = 1'b1;
        default: addr_mapped = 1'b0;
      endcase
    end
  end

  // The init table, staging set, IRQ_ENABLE and CMD_ERROR change only on an APB write, so they are
  // taken at the setup edge with the source selects. These flops have no reset, because every read
  // reloads them in its setup phase, also when that phase lies in reset.
  always_ff @(posedge clk) begin
    if (read_setup) begin
      static_data <= static_value;
      read_select <= source_select;
      loss_select <= loss_select_next;
    end
  end

  // live values, read in the access phase
  always_comb begin
    source_value = '{default: '0};
    source_value[SelState] = {
      19'd0,
      power_state,
      trigger_seen,
      phy_ready,
      writes_state,
      order_seen,
      loss_seen,
      timing_loaded,
      init_busy,
      init_done,
      capture_state
    };
    source_value[SelIrqStatus] = 32'(irq_status);
    source_value[SelTrigLo] = trigger_addr[31:0];
    source_value[SelTrigHi] = 32'(trig_hi);
    source_value[SelOldestLo] = oldest_addr[31:0];
    source_value[SelOldestHi] = 32'(oldest_hi);
    source_value[SelCommitLo] = commit_shown[31:0];
    source_value[SelCommitHi] = 32'(commit_hi);
    source_value[SelRecordsLo] = record_count[31:0];
    source_value[SelRecordsHi] = records_hi;
    source_value[SelLossTotal] = loss_total;
    source_value[SelOrderErrors] = order_errors;
    source_value[SelOrderStreams] = 32'(order_streams);
    source_value[SelRowHits] = row_hits;
    source_value[SelRowMisses] = row_misses;
    source_value[SelRowConflicts] = row_conflicts;
    source_value[SelHostReads] = host_reads;
    source_value[SelLatSumLo] = latency_sum[31:0];
    source_value[SelLatSumHi] = lat_sum_hi;
    source_value[SelLatMax] = latency_max;
    source_value[SelRefMaxPostpone] = 32'(ref_max_postpone);
    source_value[SelPdEntries] = pd_entries;
    source_value[SelSrEntries] = sr_entries;
  end

  always_comb begin
    dynamic_data = '0;
    for (int i = 0; i < Sources; i++) begin
      dynamic_data = dynamic_data | (source_value[i] & {32{read_select[i]}});
    end
    for (int n = 0; n < Streams; n++) begin
      dynamic_data = dynamic_data | (loss_stream[n] & {32{loss_select[n]}});
    end
  end

  assign prdata = read_access ? (static_data | dynamic_data | ecc_read_data) : '0;

  // command decode and refusal
  assign cmd_write = write_access && (paddr == RegCmd);
  assign cmd_one_hot = (pwdata[31:CmdBits] == '0) && $onehot(pwdata[CmdBits-1:0]);

  always_comb begin
    cmd_refusal = ErrNone;
    if (!cmd_one_hot) begin
      cmd_refusal = ErrCommand;
    end else if (pwdata[CmdLoadTiming]) begin
      if (settings_locked || writes_state || fill_running) begin
        cmd_refusal = ErrLocked;
      end else begin
        cmd_refusal = error_e'(load_error);
      end
    end else if (pwdata[CmdRunInit]) begin
      if (!idle_or_done || init_busy || update_busy || fill_running) begin
        cmd_refusal = ErrLocked;
      end else if (!timing_loaded) begin
        cmd_refusal = ErrNoTiming;
      end else if (!phy_ready) begin
        cmd_refusal = ErrNoInit;
      end
    end else if (pwdata[CmdArm]) begin
      if (!idle_or_done) begin
        cmd_refusal = ErrLocked;
      end else if (!timing_loaded) begin
        cmd_refusal = ErrNoTiming;
      end else if (!init_done) begin
        cmd_refusal = ErrNoInit;
      end else if (init_busy || !arm_ok || fill_running) begin
        cmd_refusal = ErrLocked;
      end else if (arm_too_large) begin
        cmd_refusal = ErrArmSize;
      end
    end else if (pwdata[CmdDisarm]) begin
      if ((capture_state != CapArmed) && (capture_state != CapTriggered)) begin
        cmd_refusal = ErrNotArmed;
      end
    end else if (pwdata[CmdForceTrigger]) begin
      if (capture_state != CapArmed) begin
        cmd_refusal = ErrNotArmed;
      end
    end else if (Ecc) begin
      if (!idle_or_done || !init_done || init_busy || writes_state || fill_running) begin
        cmd_refusal = ErrLocked;
      end else if (scrub_size == '0) begin
        cmd_refusal = ErrBuffer;
      end
    end
  end

  assign cmd_accept = cmd_write && (cmd_refusal == ErrNone);
  assign load_accept = cmd_accept && pwdata[CmdLoadTiming];
  assign fill_accept = cmd_accept && pwdata[CmdFill];
  assign staging_write = write_access && addr_staging && !settings_locked;
  // a played REFsb would fall outside the refresh unit's rounds, so the table refuses it
  assign table_refsb = addr_table && (paddr[3:2] == 2'd0) && (pwdata[3:0] == 4'(CmdRefsb));
  assign write_refused = (addr_read_only || ((addr_staging || addr_table) && settings_locked) ||
                          table_refsb || ((paddr == RegCmd) && (cmd_refusal != ErrNone)));
  assign pslverr = access && rst_n && (!addr_mapped || (pwrite && write_refused));

  // init table window
  assign table_index = paddr[9:4];
  assign table_word = paddr[3:2];
  assign table_write_en = write_access && addr_table && !settings_locked && !table_refsb;
  assign table_write_data = pwdata;

  // staging and applied set
  eph_settings #(
      .CFG(CFG)
  ) u_settings (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(staging_write),
      .addr(paddr),
      .write_data(pwdata),
      .read_data(staging_read_data),
      .hit(addr_staging),
      .load(load_accept),
      .load_error(load_error),
      .arm_too_large(arm_too_large),
      .timing(timing),
      .policy(policy),
      .buffer_cfg(buffer_cfg),
      .hash(hash),
      .timing_loaded(timing_loaded),
      .init_length(init_length),
      .scrub_base(scrub_base),
      .scrub_size(scrub_size),
      .scrub_interval(scrub_interval),
      .scrub_wait(scrub_wait)
  );

  // command pulses, one cycle after the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_run_init <= 1'b0;
      cmd_arm <= 1'b0;
      cmd_disarm <= 1'b0;
      cmd_force_trigger <= 1'b0;
    end else begin
      cmd_run_init <= cmd_accept && pwdata[CmdRunInit];
      cmd_arm <= cmd_accept && pwdata[CmdArm];
      cmd_disarm <= cmd_accept && pwdata[CmdDisarm];
      cmd_force_trigger <= cmd_accept && pwdata[CmdForceTrigger];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_error <= ErrNone;
    end else if (cmd_write) begin
      cmd_error <= cmd_refusal;
    end
  end

  // state flags, until the next arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_seen  <= 1'b0;
      order_seen <= 1'b0;
    end else if (cmd_arm) begin
      loss_seen  <= 1'b0;
      order_seen <= 1'b0;
    end else begin
      loss_seen  <= loss_seen || (|loss_event);
      order_seen <= order_seen || (|order_error_event);
    end
  end

  // interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IrqTrigger] = trigger_event;
    irq_set[IrqCaptureDone] = capture_done_event;
    irq_set[IrqLoss] = |loss_event;
    irq_set[IrqOrderError] = |order_error_event;
    irq_set[IrqInitDone] = init_busy_q && !init_busy;
    irq_set[IrqUpdateTimeout] = update_timeout_event;
    irq_set = irq_set | IrqBits'(32'(ecc_irq_set) << IrqEccFirst);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status  <= '0;
      irq_enable  <= '0;
      init_busy_q <= 1'b0;
    end else begin
      init_busy_q <= init_busy;
      if (write_access && (paddr == RegIrqStatus)) begin
        irq_status <= (irq_status & ~pwdata[IrqBits-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (write_access && (paddr == RegIrqEnable)) begin
        irq_enable <= pwdata[IrqBits-1:0];
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_seen <= 1'b0;
    end else if (cmd_accept && pwdata[CmdArm]) begin
      trigger_seen <= 1'b0;
    end else if (trigger_event) begin
      trigger_seen <= 1'b1;
    end
  end

  // one stage more, so a COMMIT read covers the bursts passed up to four cycles before its access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_shown <= '0;
    end else begin
      commit_shown <= commit_addr;
    end
  end

  // high words latched at the edge that ends their low word's access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_hi <= 1'b0;
      oldest_hi <= 1'b0;
      commit_hi <= 1'b0;
      records_hi <= '0;
      lat_sum_hi <= '0;
    end else if (read_done) begin
      if (read_select[SelTrigLo]) begin
        trig_hi <= trigger_addr[32];
      end
      if (read_select[SelOldestLo]) begin
        oldest_hi <= oldest_addr[32];
      end
      if (read_select[SelCommitLo]) begin
        commit_hi <= commit_shown[32];
      end
      if (read_select[SelRecordsLo]) begin
        records_hi <= record_count[63:32];
      end
      if (read_select[SelLatSumLo]) begin
        lat_sum_hi <= latency_sum[63:32];
      end
    end
  end

  // counters
  assign counter_clear = write_access && (paddr == RegCounterClear);

  eph_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .loss_event(loss_event),
      .order_error_event(order_error_event),
      .sched_evt(sched_evt),
      .latency_valid(latency_valid),
      .latency_cycles(latency_cycles),
      .pd_entry_event(pd_entry_event),
      .sr_entry_event(sr_entry_event),
      .loss_stream(loss_stream),
      .loss_total(loss_total),
      .order_errors(order_errors),
      .order_streams(order_streams),
      .row_hits(row_hits),
      .row_misses(row_misses),
      .row_conflicts(row_conflicts),
      .host_reads(host_reads),
      .latency_sum(latency_sum),
      .latency_max(latency_max),
      .pd_entries(pd_entries),
      .sr_entries(sr_entries),
      .ecc_ce_count(ecc_event.ce_count),
      .ecc_ue_count(ecc_event.ue_count),
      .scrub_pass(scrub_pass),
      .rmw_issue(rmw_issue),
      .ecc_corrected(ecc_corrected),
      .ecc_corrected_add(ecc_corrected_add),
      .ecc_uncorrectable(ecc_uncorrectable),
      .scrub_passes(scrub_passes),
      .rmw_count(rmw_count)
  );

  // ECC registers, error logs and their interrupt causes
  if (Ecc) begin : g_ecc
    eph_ecc_regs u_ecc_regs (
        .clk(clk),
        .rst_n(rst_n),
        .write_en(write_access),
        .read_setup(read_setup),
        .addr(paddr),
        .write_data(pwdata),
        .read_data(ecc_read_data),
        .hit(ecc_hit),
        .read_only(ecc_read_only),
        .load(load_accept),
        .counter_clear(counter_clear),
        .fill_accept(fill_accept),
        .cmd_fill(cmd_fill),
        .scrub_restart(scrub_restart),
        .scrub_base(scrub_base),
        .scrub_size(scrub_size),
        .scrub_interval(scrub_interval),
        .scrub_wait(scrub_wait),
        .ecc_cfg(ecc_cfg),
        .inject(inject),
        .inject_claim(inject_claim),
        .inject_sent(inject_sent),
        .ecc_event(ecc_event),
        .scrub_busy(scrub_busy),
        .scrub_pos(scrub_pos),
        .fill_busy(fill_busy),
        .fill_done(fill_done),
        .ecc_corrected(ecc_corrected),
        .ecc_corrected_add(ecc_corrected_add),
        .ecc_uncorrectable(ecc_uncorrectable),
        .scrub_passes(scrub_passes),
        .rmw_count(rmw_count),
        .irq_uncorrectable(ecc_irq_set[0]),
        .irq_corrected(ecc_irq_set[1]),
        .irq_fill_done(ecc_irq_set[2])
    );
  end else begin : g_no_ecc
    logic unused_ecc;
    assign unused_ecc = ^{
        inject_claim,
        inject_sent,
        ecc_event,
        scrub_busy,
        scrub_pos,
        fill_busy,
        fill_done,
        fill_accept,
        scrub_base,
        scrub_size,
        scrub_interval,
        scrub_wait,
        ecc_corrected,
        ecc_corrected_add,
        ecc_uncorrectable,
        scrub_passes,
        rmw_count
    };
    assign ecc_read_data = '0;
    assign ecc_hit = 1'b0;
    assign ecc_read_only = 1'b1;
    assign ecc_cfg = '0;
    assign inject = '0;
    assign scrub_restart = 1'b0;
    assign cmd_fill = 1'b0;
    assign ecc_irq_set = '0;
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  // an access phase held through reset is checked from the first cycle after the synchronized release,
  // because rst_n is sampled here while disable iff reads its current value
  eph_regs_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && access |-> pready);
  eph_regs_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr);
  eph_regs_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !access |-> !pready && !pslverr);
  eph_regs_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !read_access |-> prdata == '0);
  // an access phase held through the end of reset continues from its stalled cycle
  eph_regs_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $past(
      psel && (!penable || !pready)
  ));
  eph_regs_one_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {cmd_run_init, cmd_arm, cmd_disarm, cmd_force_trigger, cmd_fill}
  ));
  eph_regs_refused_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && (cmd_refusal != ErrNone) |=> !(cmd_run_init || cmd_arm || cmd_disarm ||
      cmd_force_trigger || cmd_fill));
  eph_regs_no_command_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_running |-> !load_accept && !(cmd_accept && (pwdata[CmdArm] || pwdata[CmdRunInit] ||
      pwdata[CmdFill])));
  eph_regs_no_init_in_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_busy && cmd_write && (pwdata == 32'(1 << CmdRunInit)) |-> cmd_refusal == ErrLocked);
  eph_regs_locked_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      settings_locked |-> !staging_write && !table_write_en && !load_accept);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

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
    output logic timing_new,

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
    input logic init_waiting,
    input logic init_done,
    input logic phy_ready,
    input eph_addr_t trigger_addr,
    input eph_addr_t oldest_addr,
    input eph_addr_t commit_addr,
    input logic [63:0] record_count,
    input logic trigger_seen,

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

    // refresh account and read queue, registered at the top
    input logic refresh_owed,
    input logic reads_queued,

    output logic irq
);

  localparam int Streams = CFG.num_streams;
  localparam bit Ecc = CFG.ecc != 0;

  logic access;
  logic write_access;
  logic read_access;
  logic read_setup;

  logic addr_mapped;
  logic addr_read_only;
  logic addr_table;
  logic addr_staging;
  logic addr_cmd;
  logic addr_irq_status;
  logic addr_irq_enable;
  logic addr_counter_clear;
  logic ecc_hit;
  logic ecc_read_only;
  logic [31:0] ecc_read_data;
  logic [31:0] staging_read_data;

  logic [3:0] load_error;
  logic arm_too_large;
  logic spacings_differ;
  logic refresh_differ;
  logic load_accept;
  logic fill_accept;
  logic staging_write;
  logic counter_clear;
  logic [2:0] ecc_irq_set;
  logic scrub_empty;

  logic [31:0] state;
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic [3:0] cmd_error;

  logic [Streams-1:0][31:0] loss_stream;
  logic [31:0] loss_total;
  logic [31:0] order_errors;
  logic [Streams-1:0] order_streams;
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

  // zero wait states, held low while in reset
  assign pready = access && rst_n;

  // init table window
  assign table_index = paddr[9:4];
  assign table_word = paddr[3:2];
  assign table_write_data = pwdata;

  assign scrub_empty = scrub_size == '0;

  // decode and read path
  eph_regs_file #(
      .CFG(CFG)
  ) u_file (
      .clk(clk),
      .rst_n(rst_n),
      .read_setup(read_setup),
      .read_access(read_access),
      .paddr(paddr),
      .prdata(prdata),
      .addr_mapped(addr_mapped),
      .addr_read_only(addr_read_only),
      .addr_table(addr_table),
      .addr_cmd(addr_cmd),
      .addr_irq_status(addr_irq_status),
      .addr_irq_enable(addr_irq_enable),
      .addr_counter_clear(addr_counter_clear),
      .addr_staging(addr_staging),
      .ecc_hit(ecc_hit),
      .ecc_read_only(ecc_read_only),
      .table_read_data(table_read_data),
      .staging_read_data(staging_read_data),
      .irq_enable(irq_enable),
      .cmd_error(cmd_error),
      .ecc_read_data(ecc_read_data),
      .state(state),
      .irq_status(irq_status),
      .trigger_addr(trigger_addr),
      .oldest_addr(oldest_addr),
      .commit_addr(commit_addr),
      .arm(cmd_arm),
      .buffer_base(buffer_cfg.base),
      .record_count(record_count),
      .ref_max_postpone(ref_max_postpone),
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
      .sr_entries(sr_entries)
  );

  // commands, refusals, state flags and interrupts
  eph_regs_control #(
      .CFG(CFG)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .write_access(write_access),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .table_word(table_word),
      .pslverr(pslverr),
      .addr_mapped(addr_mapped),
      .addr_read_only(addr_read_only),
      .addr_table(addr_table),
      .addr_staging(addr_staging),
      .addr_cmd(addr_cmd),
      .addr_irq_status(addr_irq_status),
      .addr_irq_enable(addr_irq_enable),
      .addr_counter_clear(addr_counter_clear),
      .load_error(load_error),
      .arm_too_large(arm_too_large),
      .spacings_differ(spacings_differ),
      .refresh_differ(refresh_differ),
      .timing_loaded(timing_loaded),
      .scrub_empty(scrub_empty),
      .cmd_arm(cmd_arm),
      .cmd_disarm(cmd_disarm),
      .cmd_force_trigger(cmd_force_trigger),
      .cmd_run_init(cmd_run_init),
      .load_accept(load_accept),
      .fill_accept(fill_accept),
      .staging_write(staging_write),
      .table_write_en(table_write_en),
      .counter_clear(counter_clear),
      .arm_ok(arm_ok),
      .capture_state(capture_state),
      .init_busy(init_busy),
      .init_waiting(init_waiting),
      .init_done(init_done),
      .phy_ready(phy_ready),
      .trigger_seen(trigger_seen),
      .power_state(power_state),
      .update_busy(update_busy),
      .writes_busy(writes_busy),
      .fill_busy(fill_busy),
      .cmd_fill(cmd_fill),
      .refresh_owed(refresh_owed),
      .reads_queued(reads_queued),
      .loss_event(loss_event),
      .order_error_event(order_error_event),
      .trigger_event(trigger_event),
      .capture_done_event(capture_done_event),
      .update_timeout_event(update_timeout_event),
      .ecc_irq_set(ecc_irq_set),
      .state(state),
      .irq_status_value(irq_status),
      .irq_enable_value(irq_enable),
      .cmd_error_value(cmd_error),
      .irq(irq)
  );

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
      .spacings_differ(spacings_differ),
      .refresh_differ(refresh_differ),
      .timing(timing),
      .policy(policy),
      .buffer_cfg(buffer_cfg),
      .hash(hash),
      .timing_loaded(timing_loaded),
      .timing_new(timing_new),
      .init_length(init_length),
      .scrub_base(scrub_base),
      .scrub_size(scrub_size),
      .scrub_interval(scrub_interval),
      .scrub_wait(scrub_wait)
  );

  // counters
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
    eph_ecc_event_t logged_event;

    // the logs take the decode event through the same stage as the counters
    eph_stage #(
        .data_t(eph_ecc_event_t)
    ) u_log_stage (
        .clk(clk),
        .rst_n(rst_n),
        .in_data(ecc_event),
        .out_data(logged_event)
    );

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
        .ecc_event(logged_event),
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
  // an access phase held through the end of reset continues from its stalled cycle
  eph_regs_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $past(
      psel && (!penable || !pready)
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module eph_dmc
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgBuild,
    parameter type record_t = eph_record_t,
    parameter type wq_req_t = eph_wq_req_t,
    parameter type rq_req_t = eph_rq_req_t,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    input logic rst_n,

    // capture streams
    input logic [CFG.num_streams-1:0] stream_valid,
    input logic [CFG.num_streams-1:0][CFG.record_width-1:0] stream_record,
    input logic [CFG.num_streams-1:0][CFG.ts_width-1:0] stream_heartbeat,

    // AXI4 subordinate
    input  logic s_axi_awvalid,
    output logic s_axi_awready,
    input  logic [CFG.axi_id_width-1:0] s_axi_awid,
    input  logic [AddrWidth-1:0] s_axi_awaddr,
    input  logic [7:0] s_axi_awlen,
    input  logic [2:0] s_axi_awsize,
    input  logic [1:0] s_axi_awburst,
    input  logic s_axi_wvalid,
    output logic s_axi_wready,
    input  logic [AxiDataWidth-1:0] s_axi_wdata,
    input  logic [AxiStrbWidth-1:0] s_axi_wstrb,
    input  logic s_axi_wlast,
    output logic s_axi_bvalid,
    input  logic s_axi_bready,
    output logic [CFG.axi_id_width-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    input  logic s_axi_arvalid,
    output logic s_axi_arready,
    input  logic [CFG.axi_id_width-1:0] s_axi_arid,
    input  logic [AddrWidth-1:0] s_axi_araddr,
    input  logic [7:0] s_axi_arlen,
    input  logic [2:0] s_axi_arsize,
    input  logic [1:0] s_axi_arburst,
    output logic s_axi_rvalid,
    input  logic s_axi_rready,
    output logic [CFG.axi_id_width-1:0] s_axi_rid,
    output logic [AxiDataWidth-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,

    // APB registers
    input  logic apb_psel,
    input  logic apb_penable,
    input  logic apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // DFI commands, phase 0 first
    output logic [DfiPhases-1:0][3:0] dfi_cmd,
    output logic [DfiPhases-1:0][BankGroupBits-1:0] dfi_bg,
    output logic [DfiPhases-1:0][BankIndexBits-1:0] dfi_bank,
    output logic [DfiPhases-1:0][DfiAddrWidth-1:0] dfi_addr,

    // DFI data
    output logic [DfiPhases-1:0] dfi_wrdata_en,
    output logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_wrdata,
    output logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask,
    output logic [DfiPhases-1:0] dfi_rddata_en,
    input  logic [DfiPhases-1:0] dfi_rddata_valid,
    input  logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_rddata,

    // DFI update and init
    output logic dfi_ctrlupd_req,
    input  logic dfi_ctrlupd_ack,
    input  logic dfi_phyupd_req,
    output logic dfi_phyupd_ack,
    output logic dfi_init_start,
    input  logic dfi_init_complete,

    output logic irq
);

  localparam int Streams = CFG.num_streams;
  localparam int TsWidth = CFG.ts_width;
  localparam int WqDepth = CFG.wq_depth;
  localparam int WqIndexWidth = $clog2(CFG.wq_depth);
  localparam int RqIndexWidth = $clog2(CFG.rq_depth);
  localparam int SlotWidth = $clog2(CFG.ret_depth);
  localparam int RqEntries = eph_rq_entries(CFG);
  localparam int MergeSlots = eph_merge_slots(CFG);

  logic rst_n_sync;

  // configuration
  eph_timing_t timing;
  eph_policy_t policy;
  eph_buffer_cfg_t buffer_cfg;
  eph_hash_t hash;
  logic timing_loaded;
  logic timing_new;
  logic cmd_arm;
  logic cmd_disarm;
  logic cmd_force_trigger;
  logic cmd_run_init;
  logic [6:0] init_length;
  logic table_write_en;
  logic [5:0] table_index;
  logic [1:0] table_word;
  logic [31:0] table_write_data;
  logic [31:0] table_read_data;

  // capture path
  logic capture_en;
  logic capture_flush;
  logic [Streams-1:0] lane_valid;
  record_t [Streams-1:0] lane_record;
  logic [Streams-1:0][TsWidth-1:0] lane_bound;
  logic [Streams-1:0] lane_ready;
  logic [Streams-1:0] loss_event;
  logic [Streams-1:0] order_error_event;
  logic merged_valid;
  record_t merged_record;
  logic merged_ready;
  logic capture_wq_valid;
  wq_req_t capture_wq_req;
  logic capture_wq_ready;
  logic arm_ok;
  eph_cap_state_e capture_state;
  eph_addr_t trigger_addr;
  eph_addr_t oldest_addr;
  eph_addr_t commit_addr;
  logic [63:0] record_count;
  logic trigger_seen;
  logic trigger_event;
  logic capture_done_event;

  // host path
  logic init_done;
  logic axi_wq_valid;
  wq_req_t axi_wq_req;
  logic axi_wq_ready;
  logic rq_valid;
  rq_req_t rq_req;
  logic rq_ready;
  logic ret_fill_valid;
  logic [SlotWidth-1:0] ret_fill_slot;
  logic ret_read_en;
  logic [SlotWidth-1:0] ret_read_slot;
  logic [LineBits-1:0] ret_read_data;
  logic latency_valid;
  logic [15:0] latency_cycles;

  // queues
  logic [NumBanks-1:0] bank_open;
  logic [NumBanks-1:0][RowBits-1:0] bank_row;
  logic bank_evt_valid;
  eph_bank_evt_t bank_evt;
  logic [WqDepth-1:0] wq_pending;
  eph_dram_addr_t [WqDepth-1:0] wq_addr;
  logic [WqDepth-1:0] wq_row_hit;
  logic [WqDepth-1:0][WqDepth-1:0] wq_older;
  logic [WqDepth-1:0] wq_urgent;
  logic [WqDepth-1:0] wq_capture_old;
  logic [WqDepth-1:0][CFG.age_width-1:0] wq_age;
  logic [WqDepth-1:0] wq_capture;
  logic [WqDepth-1:0][CFG.tag_width-1:0] wq_tag;
  logic [WqIndexWidth:0] wq_count;
  logic [RqEntries-1:0] rq_pending;
  logic [RqEntries-1:0] rq_blocked;
  eph_dram_addr_t [RqEntries-1:0] rq_addr;
  logic [RqEntries-1:0] rq_row_hit;
  logic [RqEntries-1:0][RqEntries-1:0] rq_older;
  logic [RqEntries-1:0] rq_urgent;
  logic [RqEntries-1:0] rq_due;
  logic [RqEntries-1:0][CFG.age_width-1:0] rq_age;
  logic [RqEntries-1:0][SlotWidth-1:0] rq_slot;
  logic [RqIndexWidth:0] rq_count;
  logic lookup_valid;
  eph_burst_addr_t lookup_addr;
  logic lookup_hit;
  logic lookup_full;
  logic [WqIndexWidth-1:0] lookup_entry;
  logic pin_valid;
  logic [WqIndexWidth-1:0] pin_entry;
  logic unpin_valid;
  logic [WqIndexWidth-1:0] unpin_entry;
  logic fwd_valid;
  eph_fwd_req_t fwd_req;
  logic fwd_ready;
  logic wdb_read_en;
  logic wdb_read_dfi;
  logic [WqIndexWidth-1:0] wdb_read_entry;
  logic [LineBits-1:0] wdb_read_data;
  logic [LineBytes-1:0] wdb_read_mask;
  logic wr_done_valid;
  wr_done_t wr_done;

  // ECC build
  eph_ecc_cfg_t ecc_cfg;
  eph_ecc_inject_t inject;
  logic inject_claim;
  logic inject_sent;
  eph_ecc_event_t ecc_event;
  logic scrub_restart;
  logic cmd_fill;
  logic check_enable;
  logic [1:0] ret_read_error;
  eph_burst_addr_t [RqEntries-1:0] rq_burst;
  logic [RqEntries-1:0][LineBeats-1:0] rq_covered;
  logic rmw_valid;
  rq_req_t rmw_req;
  logic rmw_ready;
  logic rmw_issue;
  logic wb_valid;
  wq_req_t wb_req;
  logic wb_ready;
  logic insert_event_valid;
  eph_burst_addr_t insert_event_addr;
  logic [MergeSlots-1:0] merge_filled;
  logic [MergeSlots-1:0] wq_merge_release;
  logic [MergeSlots-1:0] merge_release;
  logic [WqDepth-1:0] wq_merge;
  logic [WqDepth-1:0][2:0] wq_merge_slot;
  logic [WqDepth-1:0] wq_writeback;
  logic scrub_valid;
  eph_burst_addr_t scrub_addr;
  logic scrub_ready;
  logic scrub_lookup_valid;
  logic scrub_skip;
  logic scrub_result_valid;
  logic scrub_correctable;
  logic scrub_uncorrectable;
  logic scrub_release;
  logic scrub_due;
  logic scrub_busy;
  eph_burst_addr_t scrub_pos;
  logic scrub_pass;
  logic fill_valid;
  wq_req_t fill_req;
  logic fill_ready;
  logic fill_busy;
  logic fill_done;
  logic fill_draining;
  logic writes_busy;
  logic write_quiet;
  logic cap_port_valid;
  wq_req_t cap_port_req;
  logic cap_port_ready;

  // scheduling
  logic col_issue_valid;
  eph_col_issue_t col_issue;
  eph_dfi_cmd_t [DfiPhases-1:0] sched_cmd;
  eph_dfi_cmd_t [DfiPhases-1:0] init_cmd;
  eph_dfi_cmd_t [DfiPhases-1:0] out_cmd;
  eph_sched_evt_t sched_evt;
  logic sched_hold;
  logic sched_quiet;
  logic data_quiet;
  logic ref_valid;
  eph_ref_req_t ref_req;
  logic ref_done_valid;
  eph_ref_req_t ref_done;
  // the refresh unit steers by capture's indices, so the scheduler's busy mask is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BanksPerGroup-1:0] index_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BanksPerGroup-1:0] ref_pending_index;
  logic [BanksPerGroup-1:0] ref_urgent_index;
  logic queues_empty;
  logic [7:0] ref_max_postpone;
  logic [BanksPerGroup-1:0] capture_index_busy;
  logic [BankIndexBits-1:0] capture_next_index;
  logic pwr_done;
  // not yet used: the register block has no ports for the power status
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] power_state;
  logic pd_entry_event;
  logic sr_entry_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_busy;
  logic pwr_valid;
  eph_cmd_e pwr_cmd;
  logic pwr_hold;
  logic init_evt_valid;
  eph_bank_evt_t init_evt;
  logic init_flush;
  logic init_busy;
  logic init_drive;
  logic init_waiting;
  logic phy_ready;
  logic update_timeout_event;

  // power states
  logic axi_idle;
  logic bus_idle;
  logic power_active;
  logic scrub_allowed;
  logic init_active;
  logic ctrl_due;
  logic refresh_owed;
  logic refresh_owed_q;
  logic reads_queued;
  logic refresh_settled;
  logic refresh_at_limit;
  logic refresh_pay_only;
  logic self_refresh;

  // arbitration between the scheduler and its neighbours
  logic capture_pressure;
  logic capture_headroom_low;
  logic admit_hold;
  logic update_prepare;
  logic update_force;
  logic [BanksPerGroup-1:0] due_index;
  logic [BanksPerGroup-1:0] read_index;
  logic [BanksPerGroup-1:0] ref_soft_index;
  logic own_room_phase;
  logic own_room_idle;
  logic own_safe;
  logic own_busy;
  logic update_drained;
  logic read_phase_start;
  logic read_phase;
  logic read_waiting;
  logic read_near_late;
  logic [BanksPerGroup-1:0] batch_index;

  eph_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // registers
  eph_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n_sync),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr),
      .timing(timing),
      .policy(policy),
      .buffer_cfg(buffer_cfg),
      .hash(hash),
      .timing_loaded(timing_loaded),
      .timing_new(timing_new),
      .cmd_arm(cmd_arm),
      .cmd_disarm(cmd_disarm),
      .cmd_force_trigger(cmd_force_trigger),
      .cmd_run_init(cmd_run_init),
      .init_length(init_length),
      .table_write_en(table_write_en),
      .table_index(table_index),
      .table_word(table_word),
      .table_write_data(table_write_data),
      .table_read_data(table_read_data),
      .arm_ok(arm_ok),
      .capture_state(capture_state),
      .init_busy(init_busy),
      .init_waiting(init_waiting),
      .init_done(init_done),
      .phy_ready(phy_ready),
      .trigger_addr(trigger_addr),
      .oldest_addr(oldest_addr),
      .commit_addr(commit_addr),
      .record_count(record_count),
      .trigger_seen(trigger_seen),
      .loss_event(loss_event),
      .order_error_event(order_error_event),
      .sched_evt(sched_evt),
      .latency_valid(latency_valid),
      .latency_cycles(latency_cycles),
      .ref_max_postpone(ref_max_postpone),
      .trigger_event(trigger_event),
      .capture_done_event(capture_done_event),
      .update_timeout_event(update_timeout_event),
      .power_state(power_state),
      .pd_entry_event(pd_entry_event),
      .sr_entry_event(sr_entry_event),
      .update_busy(update_busy),
      .ecc_cfg(ecc_cfg),
      .scrub_restart(scrub_restart),
      .cmd_fill(cmd_fill),
      .inject(inject),
      .inject_claim(inject_claim),
      .inject_sent(inject_sent),
      .ecc_event(ecc_event),
      .scrub_busy(scrub_busy),
      .scrub_pos(scrub_pos),
      .scrub_pass(scrub_pass),
      .fill_busy(fill_busy),
      .fill_done(fill_done),
      .rmw_issue(rmw_issue),
      .writes_busy(writes_busy),
      .refresh_owed(refresh_owed_q),
      .reads_queued(reads_queued),
      .irq(irq)
  );

  // capture path
  eph_ingress #(
      .CFG(CFG),
      .record_t(record_t)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n_sync),
      .capture_en(capture_en),
      .flush(capture_flush),
      .stream_valid(stream_valid),
      .stream_record(stream_record),
      .stream_heartbeat(stream_heartbeat),
      .lane_valid(lane_valid),
      .lane_record(lane_record),
      .lane_bound(lane_bound),
      .lane_ready(lane_ready),
      .loss_event(loss_event),
      .order_error_event(order_error_event),
      .capture_pressure(capture_pressure),
      .read_headroom(policy.read_headroom),
      .capture_headroom_low(capture_headroom_low)
  );

  eph_merger #(
      .CFG(CFG),
      .record_t(record_t)
  ) u_merger (
      .clk(clk),
      .rst_n(rst_n_sync),
      .flush(capture_flush),
      .in_valid(lane_valid),
      .in_record(lane_record),
      .in_bound(lane_bound),
      .in_ready(lane_ready),
      .out_valid(merged_valid),
      .out_record(merged_record),
      .out_ready(merged_ready)
  );

  eph_trace_buffer #(
      .CFG(CFG),
      .record_t(record_t),
      .wq_req_t(wq_req_t),
      .wr_done_t(wr_done_t)
  ) u_trace_buffer (
      .clk(clk),
      .rst_n(rst_n_sync),
      .buffer_cfg(buffer_cfg),
      .hash(hash),
      .arm(cmd_arm),
      .disarm(cmd_disarm),
      .force_trigger(cmd_force_trigger),
      .arm_ok(arm_ok),
      .capture_en(capture_en),
      .flush(capture_flush),
      .rec_valid(merged_valid),
      .rec(merged_record),
      .rec_ready(merged_ready),
      .wq_valid(capture_wq_valid),
      .wq_req(capture_wq_req),
      .wq_ready(capture_wq_ready),
      .wr_done_valid(wr_done_valid),
      .wr_done(wr_done),
      .next_index(capture_next_index),
      .state(capture_state),
      .trigger_addr(trigger_addr),
      .oldest_addr(oldest_addr),
      .commit_addr(commit_addr),
      .record_count(record_count),
      .trigger_seen(trigger_seen),
      .trigger_event(trigger_event),
      .done_event(capture_done_event)
  );

  // host path
  eph_axi_port #(
      .CFG(CFG),
      .wq_req_t(wq_req_t),
      .rq_req_t(rq_req_t)
  ) u_axi_port (
      .clk(clk),
      .rst_n(rst_n_sync),
      .init_done(init_done),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .wq_valid(axi_wq_valid),
      .wq_req(axi_wq_req),
      .wq_ready(axi_wq_ready),
      .rq_valid(rq_valid),
      .rq_req(rq_req),
      .rq_ready(rq_ready),
      .ret_fill_valid(ret_fill_valid),
      .ret_fill_slot(ret_fill_slot),
      .ret_read_en(ret_read_en),
      .ret_read_slot(ret_read_slot),
      .ret_read_data(ret_read_data),
      .ret_read_error(ret_read_error),
      .latency_valid(latency_valid),
      .latency_cycles(latency_cycles),
      .idle(axi_idle)
  );

  // queues
  eph_write_queue #(
      .CFG(CFG),
      .wq_req_t(wq_req_t),
      .wr_done_t(wr_done_t)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n_sync),
      .hash(hash),
      .policy(policy),
      .cap_valid(cap_port_valid),
      .cap_req(cap_port_req),
      .cap_ready(cap_port_ready),
      .axi_valid(axi_wq_valid),
      .axi_req(axi_wq_req),
      .axi_ready(axi_wq_ready),
      .wb_valid(wb_valid),
      .wb_req(wb_req),
      .wb_ready(wb_ready),
      .insert_event_valid(insert_event_valid),
      .insert_event_addr(insert_event_addr),
      .rmw_valid(rmw_valid),
      .rmw_req(rmw_req),
      .rmw_ready(rmw_ready),
      .rmw_issue(rmw_issue),
      .merge_filled(merge_filled),
      .merge_release(wq_merge_release),
      .ent_merge(wq_merge),
      .ent_merge_slot(wq_merge_slot),
      .ent_writeback(wq_writeback),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .ent_pending(wq_pending),
      .ent_addr(wq_addr),
      .ent_row_hit(wq_row_hit),
      .ent_older(wq_older),
      .ent_urgent(wq_urgent),
      .ent_capture_old(wq_capture_old),
      .ent_age(wq_age),
      .ent_capture(wq_capture),
      .ent_tag(wq_tag),
      .count(wq_count),
      .capture_index_busy(capture_index_busy),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .lookup_valid(lookup_valid),
      .lookup_addr(lookup_addr),
      .lookup_hit(lookup_hit),
      .lookup_full(lookup_full),
      .lookup_entry(lookup_entry),
      .pin_valid(pin_valid),
      .pin_entry(pin_entry),
      .unpin_valid(unpin_valid),
      .unpin_entry(unpin_entry),
      .wdb_read_en(wdb_read_en),
      .wdb_read_dfi(wdb_read_dfi),
      .wdb_read_entry(wdb_read_entry),
      .wdb_read_data(wdb_read_data),
      .wdb_read_mask(wdb_read_mask),
      .wr_done_valid(wr_done_valid),
      .wr_done(wr_done)
  );

  eph_read_queue #(
      .CFG(CFG),
      .rq_req_t(rq_req_t)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n_sync),
      .hash(hash),
      .policy(policy),
      .rq_valid(rq_valid),
      .rq_req(rq_req),
      .rq_ready(rq_ready),
      .rmw_valid(rmw_valid),
      .rmw_req(rmw_req),
      .rmw_ready(rmw_ready),
      .scrub_valid(scrub_valid),
      .scrub_addr(scrub_addr),
      .scrub_ready(scrub_ready),
      .scrub_lookup_valid(scrub_lookup_valid),
      .scrub_skip(scrub_skip),
      .lookup_valid(lookup_valid),
      .lookup_addr(lookup_addr),
      .lookup_hit(lookup_hit),
      .lookup_full(lookup_full),
      .lookup_entry(lookup_entry),
      .pin_valid(pin_valid),
      .pin_entry(pin_entry),
      .fwd_valid(fwd_valid),
      .fwd_req(fwd_req),
      .fwd_ready(fwd_ready),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .ent_pending(rq_pending),
      .ent_blocked(rq_blocked),
      .ent_addr(rq_addr),
      .ent_row_hit(rq_row_hit),
      .ent_older(rq_older),
      .ent_urgent(rq_urgent),
      .ent_due(rq_due),
      .ent_age(rq_age),
      .ent_slot(rq_slot),
      .ent_burst(rq_burst),
      .ent_covered(rq_covered),
      .count(rq_count),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue)
  );

  // read queue not empty, registered for the register unit
  eph_stage #(
      .data_t(logic)
  ) u_reads_queued_stage (
      .clk(clk),
      .rst_n(rst_n_sync),
      .in_data(rq_count != '0),
      .out_data(reads_queued)
  );

  // scheduling
  eph_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk(clk),
      .rst_n(rst_n_sync),
      .timing(timing),
      .timing_new(timing_new),
      .policy(policy),
      .hold(sched_hold),
      .quiet(sched_quiet),
      .wq_pending(wq_pending),
      .wq_addr(wq_addr),
      .wq_row_hit(wq_row_hit),
      .wq_older(wq_older),
      .wq_urgent(wq_urgent),
      .wq_capture_old(wq_capture_old),
      .wq_age(wq_age),
      .wq_count(wq_count),
      .rq_pending(rq_pending),
      .rq_blocked(rq_blocked),
      .rq_addr(rq_addr),
      .rq_row_hit(rq_row_hit),
      .rq_older(rq_older),
      .rq_urgent(rq_urgent),
      .rq_due(rq_due),
      .rq_age(rq_age),
      .rq_count(rq_count),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_done_valid(ref_done_valid),
      .ref_done(ref_done),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .ref_soft_index(ref_soft_index),
      .index_busy(index_busy),
      .queues_empty(queues_empty),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .pwr_hold(pwr_hold),
      .pwr_done(pwr_done),
      .init_evt_valid(init_evt_valid),
      .init_evt(init_evt),
      .init_flush(init_flush),
      .capture_pressure(capture_pressure),
      .capture_headroom_low(admit_hold),
      .update_prepare(update_prepare),
      .update_force(update_force),
      .update_drained(update_drained),
      .read_phase_start(read_phase_start),
      .read_phase(read_phase),
      .batch_index(batch_index),
      .due_index(due_index),
      .read_index(read_index),
      .own_room_phase(own_room_phase),
      .own_room_idle(own_room_idle),
      .own_safe(own_safe),
      .own_busy(own_busy),
      .read_waiting(read_waiting),
      .read_near_late(read_near_late),
      .scrub_due(scrub_due),
      .capture_next_index(capture_next_index),
      .capture_index_busy(capture_index_busy),
      .capturing(capture_en),
      .wq_writeback(wq_writeback),
      .dfi_cmd(sched_cmd),
      .evt(sched_evt)
  );


  eph_refresh #(
      .CFG(CFG)
  ) u_refresh (
      .clk(clk),
      .rst_n(rst_n_sync),
      .timing(timing),
      .policy(policy),
      .enable(init_done && timing_loaded),
      .capturing(capture_en),
      .capture_index_busy(capture_index_busy),
      .capture_next_index(capture_next_index),
      .queues_empty(queues_empty),
      .read_phase_start(read_phase_start),
      .read_phase(read_phase),
      .read_waiting(read_waiting),
      .read_near_late(read_near_late),
      .batch_index(batch_index),
      .due_index(due_index),
      .read_index(read_index),
      .own_room_phase(own_room_phase),
      .own_room_idle(own_room_idle),
      .own_safe(own_safe),
      .own_busy(own_busy),
      .update_prepare(update_prepare),
      .bus_idle(bus_idle),
      .power_hold(pwr_hold),
      .pay_only(refresh_pay_only),
      .self_refresh(self_refresh),
      .owed(refresh_owed),
      .owed_q(refresh_owed_q),
      .settled(refresh_settled),
      .at_limit(refresh_at_limit),
      .ref_valid(ref_valid),
      .ref_req(ref_req),
      .ref_done_valid(ref_done_valid),
      .ref_done(ref_done),
      .ref_pending_index(ref_pending_index),
      .ref_urgent_index(ref_urgent_index),
      .ref_soft_index(ref_soft_index),
      .sched_cmd(sched_cmd),
      .max_postpone(ref_max_postpone)
  );

  eph_power u_power (
      .clk(clk),
      .rst_n(rst_n_sync),
      .timing(timing),
      .policy(policy),
      .capture_state(capture_state),
      .init_done(init_done),
      .init_active(init_active),
      .queues_empty(queues_empty),
      .axi_idle(axi_idle),
      .data_quiet(data_quiet),
      .update_busy(update_busy),
      .ctrl_due(ctrl_due),
      .scrub_busy(scrub_busy),
      .refresh_owed(refresh_owed),
      .refresh_settled(refresh_settled),
      .refresh_at_limit(refresh_at_limit),
      .refresh_pay_only(refresh_pay_only),
      .self_refresh(self_refresh),
      .pwr_valid(pwr_valid),
      .pwr_cmd(pwr_cmd),
      .pwr_hold(pwr_hold),
      .pwr_done(pwr_done),
      .sched_cmd(sched_cmd),
      .idle(bus_idle),
      .active(power_active),
      .scrub_allowed(scrub_allowed),
      .power_state(power_state),
      .pd_entry_event(pd_entry_event),
      .sr_entry_event(sr_entry_event)
  );

  eph_init_seq #(
      .CFG(CFG)
  ) u_init_seq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .timing(timing),
      .policy(policy),
      .start(cmd_run_init),
      .length(init_length),
      .table_write_en(table_write_en),
      .table_index(table_index),
      .table_word(table_word),
      .table_write_data(table_write_data),
      .table_read_data(table_read_data),
      .busy(init_busy),
      .waiting(init_waiting),
      .done(init_done),
      .phy_ready(phy_ready),
      .cmd(init_cmd),
      .drive(init_drive),
      .init_active(init_active),
      .init_evt_valid(init_evt_valid),
      .init_evt(init_evt),
      .init_flush(init_flush),
      .power_active(power_active),
      .refresh_at_limit(refresh_at_limit),
      .update_busy(update_busy),
      .ctrl_due(ctrl_due),
      .update_prepare(update_prepare),
      .update_force(update_force),
      .update_drained(update_drained),
      .sched_hold(sched_hold),
      .sched_quiet(sched_quiet),
      .data_quiet(data_quiet),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .update_timeout_event(update_timeout_event)
  );

  // data path
  eph_data_path #(
      .CFG(CFG),
      .wr_done_t(wr_done_t)
  ) u_data_path (
      .clk(clk),
      .rst_n(rst_n_sync),
      .timing(timing),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .wq_capture(wq_capture),
      .wq_tag(wq_tag),
      .rq_slot(rq_slot),
      .rq_burst(rq_burst),
      .rq_covered(rq_covered),
      .check_enable(check_enable),
      .wq_merge(wq_merge),
      .wq_merge_slot(wq_merge_slot),
      .merge_filled(merge_filled),
      .merge_release(merge_release),
      .inject(inject),
      .inject_claim(inject_claim),
      .inject_sent(inject_sent),
      .scrub_result_valid(scrub_result_valid),
      .scrub_correctable(scrub_correctable),
      .scrub_uncorrectable(scrub_uncorrectable),
      .ecc_event(ecc_event),
      .wdb_read_en(wdb_read_en),
      .wdb_read_dfi(wdb_read_dfi),
      .wdb_read_entry(wdb_read_entry),
      .wdb_read_data(wdb_read_data),
      .wdb_read_mask(wdb_read_mask),
      .wr_done_valid(wr_done_valid),
      .wr_done(wr_done),
      .fwd_valid(fwd_valid),
      .fwd_req(fwd_req),
      .fwd_ready(fwd_ready),
      .unpin_valid(unpin_valid),
      .unpin_entry(unpin_entry),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_mask(dfi_wrdata_mask),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata(dfi_rddata),
      .ret_fill_valid(ret_fill_valid),
      .ret_fill_slot(ret_fill_slot),
      .ret_read_en(ret_read_en),
      .ret_read_slot(ret_read_slot),
      .ret_read_data(ret_read_data),
      .ret_read_error(ret_read_error),
      .write_quiet(write_quiet),
      .quiet(data_quiet)
  );

  assign check_enable = ecc_cfg.check_enable;
  assign merge_release = wq_merge_release | (MergeSlots'(scrub_release) << (MergeSlots - 1));

  // capture's insert port, lent to the fill while capture is disarmed
  assign cap_port_valid = capture_wq_valid || fill_valid;
  assign cap_port_req = capture_wq_valid ? capture_wq_req : fill_req;
  assign capture_wq_ready = cap_port_ready;
  assign fill_ready = cap_port_ready && !capture_wq_valid;

  // scrub and fill
  if (CFG.ecc != 0) begin : g_scrub
    eph_scrub #(
        .CFG(CFG),
        .wq_req_t(wq_req_t)
    ) u_scrub (
        .clk(clk),
        .rst_n(rst_n_sync),
        .ecc_cfg(ecc_cfg),
        .scrub_restart(scrub_restart),
        .init_done(init_done),
        .init_busy(init_busy || init_waiting),
        .fill_busy(fill_busy),
        .power_active(scrub_allowed),
        .scrub_valid(scrub_valid),
        .scrub_addr(scrub_addr),
        .scrub_ready(scrub_ready),
        .scrub_lookup_valid(scrub_lookup_valid),
        .scrub_skip(scrub_skip),
        .scrub_due(scrub_due),
        .scrub_result_valid(scrub_result_valid),
        .scrub_correctable(scrub_correctable),
        .scrub_uncorrectable(scrub_uncorrectable),
        .scrub_release(scrub_release),
        .wb_valid(wb_valid),
        .wb_req(wb_req),
        .wb_ready(wb_ready),
        .insert_event_valid(insert_event_valid),
        .insert_event_addr(insert_event_addr),
        .wb_release(wq_merge_release[MergeSlots-1]),
        .scrub_busy(scrub_busy),
        .scrub_pos(scrub_pos),
        .scrub_pass(scrub_pass)
    );

    eph_fill #(
        .CFG(CFG),
        .wq_req_t(wq_req_t),
        .wr_done_t(wr_done_t)
    ) u_fill (
        .clk(clk),
        .rst_n(rst_n_sync),
        .cmd_fill(cmd_fill),
        .ecc_cfg(ecc_cfg),
        .fill_valid(fill_valid),
        .fill_req(fill_req),
        .fill_ready(fill_ready),
        .wr_done_valid(wr_done_valid),
        .wr_done(wr_done),
        .fill_busy(fill_busy),
        .fill_done(fill_done),
        .fill_draining(fill_draining)
    );
  end else begin : g_no_scrub
    // the scrub and fill inputs have no reader on the 32-bit build
    /* verilator lint_off UNUSEDSIGNAL */
    logic scrub_inputs_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign scrub_inputs_unused = ^{ecc_cfg, scrub_restart, cmd_fill, wb_ready, insert_event_valid,
                                   insert_event_addr, scrub_ready, scrub_lookup_valid, scrub_skip,
                                   scrub_result_valid, scrub_correctable, scrub_uncorrectable,
                                   fill_ready, scrub_allowed};
    assign scrub_valid = 1'b0;
    assign scrub_addr = '0;
    assign wb_valid = 1'b0;
    assign wb_req = '0;
    assign scrub_release = 1'b0;
    assign scrub_due = 1'b0;
    assign scrub_busy = 1'b0;
    assign scrub_pos = '0;
    assign scrub_pass = 1'b0;
    assign fill_valid = 1'b0;
    assign fill_req = '0;
    assign fill_busy = 1'b0;
    assign fill_done = 1'b0;
    assign fill_draining = 1'b0;
  end

  // no read phase is admitted while the fill's last writes drain
  assign admit_hold = capture_headroom_low || fill_draining;

  // a write is queued or on its way to the DFI
  assign writes_busy = !arm_ok || (wq_count != '0) || !write_quiet;

  // DFI command output. The init player owns the bus from the second cycle after its quiesce has
  // seen the scheduler quiet until its table ends, so every command the scheduler places is carried.
  always_comb begin
    out_cmd = init_drive ? init_cmd : sched_cmd;
    for (int phase = 0; phase < DfiPhases; phase++) begin
      dfi_cmd[phase] = out_cmd[phase].cmd;
      dfi_bg[phase] = out_cmd[phase].bg;
      dfi_bank[phase] = out_cmd[phase].bank;
      dfi_addr[phase] = out_cmd[phase].addr;
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n_sync) reset_seen <= 1'b1;

  // the fill finds its own writes at wr_done by their tag
  eph_dmc_other_writes_untagged :
  assert property (@(posedge clk) disable iff (!rst_n_sync || !reset_seen)
      (!axi_wq_valid || axi_wq_req.tag == '0) && (!wb_valid || wb_req.tag == '0));
  eph_dmc_one_command_source :
  assert property (@(posedge clk) disable iff (!rst_n_sync || !reset_seen)
      init_drive |-> (sched_cmd[0].cmd == CmdNop && sched_cmd[1].cmd == CmdNop &&
                     sched_cmd[2].cmd == CmdNop && sched_cmd[3].cmd == CmdNop));
`endif

endmodule

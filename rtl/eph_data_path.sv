module eph_data_path
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // only the CAS latencies place data
    input eph_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic col_issue_valid,
    input eph_col_issue_t col_issue,
    input logic [CFG.wq_depth-1:0] wq_capture,
    input logic [CFG.wq_depth-1:0][CFG.tag_width-1:0] wq_tag,
    input logic [eph_rq_entries(CFG)-1:0][$clog2(CFG.ret_depth)-1:0] rq_slot,
    input eph_burst_addr_t [eph_rq_entries(CFG)-1:0] rq_burst,
    input logic [eph_rq_entries(CFG)-1:0][LineBeats-1:0] rq_covered,

    // merge buffer
    input logic [CFG.wq_depth-1:0] wq_merge,
    input logic [CFG.wq_depth-1:0][$clog2(eph_merge_slots(CFG))-1:0] wq_merge_slot,
    output logic [eph_merge_slots(CFG)-1:0] merge_filled,
    input logic [eph_merge_slots(CFG)-1:0] merge_release,

    // ECC checking, results and injection
    input logic check_enable,
    input eph_ecc_inject_t inject,
    output logic inject_claim,
    output logic inject_sent,
    output logic scrub_result_valid,
    output logic scrub_correctable,
    output logic scrub_uncorrectable,
    output eph_ecc_event_t ecc_event,

    // write data buffer
    output logic wdb_read_en,
    output logic wdb_read_dfi,
    output logic [$clog2(CFG.wq_depth)-1:0] wdb_read_entry,
    input logic [LineBits-1:0] wdb_read_data,
    input logic [LineBytes-1:0] wdb_read_mask,
    output logic wr_done_valid,
    output wr_done_t wr_done,

    // forwarding copies
    input logic fwd_valid,
    input eph_fwd_req_t fwd_req,
    output logic fwd_ready,
    output logic unpin_valid,
    output logic [$clog2(CFG.wq_depth)-1:0] unpin_entry,

    // DFI data
    output logic [DfiPhases-1:0] dfi_wrdata_en,
    output logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_wrdata,
    output logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask,
    output logic [DfiPhases-1:0] dfi_rddata_en,
    input logic [DfiPhases-1:0] dfi_rddata_valid,
    input logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_rddata,

    // return buffer
    output logic ret_fill_valid,
    output logic [$clog2(CFG.ret_depth)-1:0] ret_fill_slot,
    input logic ret_read_en,
    input logic [$clog2(CFG.ret_depth)-1:0] ret_read_slot,
    output logic [LineBits-1:0] ret_read_data,
    output logic [1:0] ret_read_error,
    output logic write_quiet,
    output logic quiet
);

  localparam int WqIndexWidth = $clog2(CFG.wq_depth);
  localparam int MergeSlotWidth = $clog2(eph_merge_slots(CFG));

  logic fetch_en;
  logic [WqIndexWidth-1:0] fetch_entry;
  logic copy_en;
  logic [WqIndexWidth-1:0] copy_entry;
  logic write_idle;
  logic read_idle;
  logic merge_read_en;
  logic [MergeSlotWidth-1:0] merge_read_slot;
  logic [LineBits-1:0] merge_read_data;
  logic [LineBeats-1:0] merge_read_uncorrectable;
  logic merge_fill_valid;
  eph_merge_fill_t merge_fill;

  eph_write_data_path #(
      .CFG(CFG),
      .wr_done_t(wr_done_t)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .tcwl(timing.tcwl),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .wq_capture(wq_capture),
      .wq_tag(wq_tag),
      .wq_merge(wq_merge),
      .wq_merge_slot(wq_merge_slot),
      .fetch_en(fetch_en),
      .fetch_entry(fetch_entry),
      .fetch_data(wdb_read_data),
      .fetch_mask(wdb_read_mask),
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
      .idle(write_idle)
  );

  eph_read_data_path #(
      .CFG(CFG)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .tcl(timing.tcl),
      .col_issue_valid(col_issue_valid),
      .col_issue(col_issue),
      .rq_slot(rq_slot),
      .rq_burst(rq_burst),
      .rq_covered(rq_covered),
      .check_enable(check_enable),
      .merge_filled(merge_filled),
      .merge_fill_valid(merge_fill_valid),
      .merge_fill(merge_fill),
      .scrub_result_valid(scrub_result_valid),
      .scrub_correctable(scrub_correctable),
      .scrub_uncorrectable(scrub_uncorrectable),
      .ecc_event(ecc_event),
      .fwd_valid(fwd_valid),
      .fwd_req(fwd_req),
      .fwd_ready(fwd_ready),
      .buffer_busy(fetch_en),
      .copy_en(copy_en),
      .copy_entry(copy_entry),
      .copy_data(wdb_read_data),
      .unpin_valid(unpin_valid),
      .unpin_entry(unpin_entry),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata(dfi_rddata),
      .ret_fill_valid(ret_fill_valid),
      .ret_fill_slot(ret_fill_slot),
      .ret_read_en(ret_read_en),
      .ret_read_slot(ret_read_slot),
      .ret_read_data(ret_read_data),
      .ret_read_error(ret_read_error),
      .idle(read_idle)
  );

  if (CFG.ecc != 0) begin : g_merge
    eph_merge_buffer #(
        .CFG(CFG)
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
  end else begin : g_no_merge
    assign merge_filled = '0;
    assign merge_read_data = '0;
    assign merge_read_uncorrectable = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_merge;
    assign unused_merge = ^{merge_release, merge_read_en, merge_read_slot, merge_fill_valid, merge_fill};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // one buffer read per cycle, DFI fetches first
  assign wdb_read_en = fetch_en || copy_en;
  assign wdb_read_dfi = fetch_en;
  assign wdb_read_entry = fetch_en ? fetch_entry : copy_entry;

  assign write_quiet = write_idle;
  assign quiet = write_idle && read_idle;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  eph_dp_one_buffer_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(fetch_en && copy_en));
`endif

endmodule

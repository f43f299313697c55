module eph_write_data_path
  import eph_pkg::*;
  import eph_ecc_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [7:0] tcwl,

    // WR issue
    input logic col_issue_valid,
    input eph_col_issue_t col_issue,
    input logic [CFG.wq_depth-1:0] wq_capture,
    input logic [CFG.wq_depth-1:0][CFG.tag_width-1:0] wq_tag,
    input logic [CFG.wq_depth-1:0] wq_merge,
    input logic [CFG.wq_depth-1:0][$clog2(eph_merge_slots(CFG))-1:0] wq_merge_slot,

    // line fetch from the write data buffer
    output logic fetch_en,
    output logic [$clog2(CFG.wq_depth)-1:0] fetch_entry,
    input logic [LineBits-1:0] fetch_data,
    input logic [LineBytes-1:0] fetch_mask,

    // merge slot read, in the cycle of the fetch
    output logic merge_read_en,
    output logic [$clog2(eph_merge_slots(CFG))-1:0] merge_read_slot,
    input logic [LineBits-1:0] merge_read_data,
    input logic [LineBeats-1:0] merge_read_uncorrectable,

    input eph_ecc_inject_t inject,
    output logic inject_claim,
    output logic inject_sent,

    output logic wr_done_valid,
    output wr_done_t wr_done,

    output logic [DfiPhases-1:0] dfi_wrdata_en,
    output logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_wrdata,
    output logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask,
    output logic idle
);

  localparam int IndexWidth = $clog2(CFG.wq_depth);
  localparam int DataWidth = eph_dfi_data_width(CFG);
  localparam int TagWidth = CFG.tag_width;
  localparam int TimeWidth = 8;
  localparam int PhaseWidth = 2;
  localparam int BeatWidth = 3;
  localparam int InFlight = 16;
  // the line is fetched three cycles before its first data cycle
  localparam int FetchLead = 3;
  localparam int MaxDelay = ((1 << TimeWidth) + DfiPhases) / DfiPhases;

  typedef struct packed {
    logic [TimeWidth-1:0] fetch_time;
    logic [PhaseWidth-1:0] phase;
    logic [IndexWidth-1:0] entry;
    logic capture;
    logic [TagWidth-1:0] tag;
  } burst_t;

  typedef struct packed {
    logic valid;
    logic line;
    logic [PhaseWidth-1:0] phase;
    logic [IndexWidth-1:0] entry;
    logic capture;
    logic [TagWidth-1:0] tag;
    logic inject;
  } stage_t;

  logic [TimeWidth-1:0] now;
  logic [DfiPhases-1:0][TimeWidth-1:0] slot_delay;
  logic [DfiPhases-1:0][PhaseWidth-1:0] slot_phase;
  logic [DfiPhases-1:0] slot_too_close;

  logic write_issue;
  logic [PhaseWidth-1:0] issue_slot;
  logic [IndexWidth-1:0] issue_entry;
  burst_t issue_burst;
  burst_t head;
  logic queue_full;
  logic queue_empty;
  logic launch;
  logic next_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is only needed through full and empty
  logic [$clog2(InFlight+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  stage_t fetch_stage;
  stage_t first_stage;
  stage_t second_stage;
  stage_t third_stage;

  logic [DfiPhases-1:0] phase_en;
  logic [DfiPhases-1:0] phase_line;
  logic [DfiPhases-1:0][BeatWidth-1:0] phase_beat;
  logic [DfiPhases-1:0][1:0] phase_claims;
  logic [DfiPhases-1:0][DataWidth-1:0] phase_data;
  logic [DfiPhases-1:0][DfiMaskWidth-1:0] phase_mask;
  logic done_now;
  /* verilator lint_off UNUSEDSIGNAL */
  // line select and phase are not reported
  stage_t done_stage;
  /* verilator lint_on UNUSEDSIGNAL */

  // per-slot delay in controller cycles to the fetch, and the first data phase;
  // timing is static while writes are in flight, so a registered copy is used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_delay <= '0;
      slot_phase <= '0;
      slot_too_close <= '0;
    end else begin
      for (int slot = 0; slot < DfiPhases; slot++) begin
        logic [TimeWidth:0] clocks;
        clocks = {1'b0, tcwl} + (TimeWidth + 1)'(slot);
        slot_delay[slot] <= TimeWidth'(clocks[TimeWidth:2]) - TimeWidth'(FetchLead);
        slot_phase[slot] <= clocks[1:0];
        slot_too_close[slot] <= clocks[TimeWidth:2] <= (TimeWidth - 1)'(FetchLead);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // bursts waiting for their fetch, in issue order
  assign write_issue = col_issue_valid && col_issue.write;
  assign issue_slot  = col_issue.phase;
  assign issue_entry = col_issue.entry[IndexWidth-1:0];

  always_comb begin
    issue_burst.fetch_time = now + slot_delay[issue_slot];
    issue_burst.phase = slot_phase[issue_slot];
    issue_burst.entry = issue_entry;
    issue_burst.capture = wq_capture[issue_entry];
    issue_burst.tag = wq_tag[issue_entry];
  end

  eph_fifo #(
      .data_t(burst_t),
      .Depth (InFlight)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(write_issue),
      .push_data(issue_burst),
      .full(queue_full),
      .pop(launch),
      .pop_data(head),
      .empty(queue_empty),
      .count(queue_count)
  );

  assign launch = !queue_empty && (head.fetch_time == now);
  assign fetch_en = launch;
  assign fetch_entry = head.entry;

  // fetch, then three cycles of phase selection; bursts alternate lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_line <= 1'b0;
      fetch_stage <= '0;
      first_stage <= '0;
      second_stage <= '0;
      third_stage <= '0;
    end else begin
      if (launch) begin
        next_line <= !next_line;
      end
      fetch_stage.valid <= launch;
      fetch_stage.line <= next_line;
      fetch_stage.phase <= head.phase;
      fetch_stage.entry <= head.entry;
      fetch_stage.capture <= head.capture;
      fetch_stage.tag <= head.tag;
      fetch_stage.inject <= inject_claim;
      first_stage <= fetch_stage;
      second_stage <= first_stage;
      third_stage <= second_stage;
    end
  end

  if (CFG.ecc != 0) begin : g_ecc
    logic fetch_merge;
    logic [3:0] inject_beat;
    eph_ecc_word_t inject_flip;
    logic inject_done;
    logic [LineBits-1:0] merged;
    logic [LineBeats-1:0] poison;
    eph_ecc_word_t [LineBeats-1:0] encoded;
    eph_ecc_word_t [LineBeats-1:0] injected;
    eph_ecc_word_t [1:0][LineBeats-1:0] line_word;

    assign merge_read_en = launch && wq_merge[head.entry];
    assign merge_read_slot = wq_merge_slot[head.entry];

    // The first write fetched while an arm is open takes it, and the registers close the arm at
    // that edge. The pattern is applied in the next cycle, before a second fetch can claim again.
    assign inject_claim = launch && inject.armed;
    assign inject_done = done_now && done_stage.inject;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_merge <= 1'b0;
        inject_beat <= '0;
        inject_flip <= '0;
        inject_sent <= 1'b0;
      end else begin
        fetch_merge <= merge_read_en;
        if (inject_claim) begin
          inject_beat <= inject.beat;
          inject_flip <= '{check: inject.check, data: inject.data};
        end
        inject_sent <= inject_done;
      end
    end

    // merge under the mask, then poison what the read found bad and the write does not replace
    always_comb begin
      for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
        merged[8*byte_index+:8] = (fetch_merge && !fetch_mask[byte_index]) ?
            merge_read_data[8*byte_index+:8] : fetch_data[8*byte_index+:8];
      end
      for (int beat = 0; beat < LineBeats; beat++) begin
        poison[beat] = fetch_merge && merge_read_uncorrectable[beat] && !(&fetch_mask[4*beat+:4]);
      end
    end

    eph_ecc_encode #(
        .Beats(LineBeats),
        .Registered(1'b0)
    ) u_encode (
        .clk(clk),
        .rst_n(rst_n),
        .data(merged),
        .poison(poison),
        .word(encoded)
    );

    always_comb begin
      injected = encoded;
      if (fetch_stage.inject) begin
        injected[inject_beat] = encoded[inject_beat] ^ inject_flip;
      end
    end

    // line registers hold data only
    always_ff @(posedge clk) begin
      if (fetch_stage.valid) begin
        line_word[fetch_stage.line] <= injected;
      end
    end

    // two codewords a phase, and every write is a full line
    always_comb begin
      for (int q = 0; q < DfiPhases; q++) begin
        phase_data[q] = phase_en[q] ? line_word[phase_line[q]][2*phase_beat[q]+:2] : '0;
        phase_mask[q] = '0;
      end
    end

  end else begin : g_plain
    logic [1:0][ LineBits-1:0] line_data;
    logic [1:0][LineBytes-1:0] line_mask;

    assign merge_read_en = 1'b0;
    assign merge_read_slot = '0;
    assign inject_claim = 1'b0;
    assign inject_sent = 1'b0;

    // line registers hold data only
    always_ff @(posedge clk) begin
      if (fetch_stage.valid) begin
        line_data[fetch_stage.line] <= fetch_data;
        line_mask[fetch_stage.line] <= fetch_mask;
      end
    end

    always_comb begin
      for (int q = 0; q < DfiPhases; q++) begin
        phase_data[q] = phase_en[q] ?
            line_data[phase_line[q]][DfiDataWidth*phase_beat[q]+:DfiDataWidth] : '0;
        phase_mask[q] = phase_en[q] ?
            ~line_mask[phase_line[q]][DfiMaskWidth*phase_beat[q]+:DfiMaskWidth] : '0;
      end
    end

    // the merge and injection ports are unused without ECC
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ecc;
    assign unused_ecc = ^{wq_merge, wq_merge_slot, merge_read_data, merge_read_uncorrectable, inject};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // phase q of the next cycle carries beat 4r + q - p of the burst in its r-th cycle
  always_comb begin
    for (int q = 0; q < DfiPhases; q++) begin
      logic [BeatWidth-1:0] offset;
      offset = BeatWidth'(q) - BeatWidth'(first_stage.phase);
      phase_en[q] = 1'b0;
      phase_line[q] = 1'b0;
      phase_beat[q] = '0;
      phase_claims[q] = '0;
      if (first_stage.valid && (PhaseWidth'(q) >= first_stage.phase)) begin
        phase_en[q] = 1'b1;
        phase_line[q] = first_stage.line;
        phase_beat[q] = offset;
        phase_claims[q] = phase_claims[q] + 1'b1;
      end
      offset = BeatWidth'(q) - BeatWidth'(second_stage.phase) + BeatWidth'(DfiPhases);
      if (second_stage.valid) begin
        phase_en[q] = 1'b1;
        phase_line[q] = second_stage.line;
        phase_beat[q] = offset;
        phase_claims[q] = phase_claims[q] + 1'b1;
      end
      offset = BeatWidth'(q) - BeatWidth'(third_stage.phase);
      if (third_stage.valid && (PhaseWidth'(q) < third_stage.phase)) begin
        phase_en[q] = 1'b1;
        phase_line[q] = third_stage.line;
        phase_beat[q] = offset;
        phase_claims[q] = phase_claims[q] + 1'b1;
      end
    end
  end

  // the last beat is in the second data cycle when the burst starts on phase 0
  always_comb begin
    done_now   = 1'b0;
    done_stage = third_stage;
    if (second_stage.valid && (second_stage.phase == '0)) begin
      done_now   = 1'b1;
      done_stage = second_stage;
    end else if (third_stage.valid && (third_stage.phase != '0)) begin
      done_now = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_wrdata_en <= '0;
      dfi_wrdata <= '0;
      dfi_wrdata_mask <= '0;
      wr_done_valid <= 1'b0;
      wr_done <= '0;
    end else begin
      for (int q = 0; q < DfiPhases; q++) begin
        dfi_wrdata_en[q] <= phase_en[q];
        dfi_wrdata[q] <= phase_data[q];
        dfi_wrdata_mask[q] <= phase_mask[q];
      end
      wr_done_valid <= done_now;
      if (done_now) begin
        wr_done.entry <= $bits(wr_done.entry)'(done_stage.entry);
        wr_done.capture <= done_stage.capture;
        wr_done.tag <= $bits(wr_done.tag)'(done_stage.tag);
      end
    end
  end

  assign idle = queue_empty && !fetch_stage.valid && !first_stage.valid && !second_stage.valid &&
      !third_stage.valid && !(|dfi_wrdata_en);

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  eph_wdp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_issue |-> !queue_full);
  eph_wdp_fetch_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_issue |-> !slot_too_close[issue_slot]);
  // a missed fetch shows as a head time that has wrapped far ahead
  eph_wdp_fetch_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !queue_empty |-> (TimeWidth'(head.fetch_time - now) < TimeWidth'(MaxDelay)));
  eph_wdp_phases_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (phase_claims[0] <= 2'd1) && (phase_claims[1] <= 2'd1) &&
      (phase_claims[2] <= 2'd1) && (phase_claims[3] <= 2'd1));
  eph_wdp_one_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(second_stage.valid && (second_stage.phase == '0) &&
        third_stage.valid && (third_stage.phase != '0)));
  eph_wdp_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch |=> !launch);
  for (genvar q = 0; q < DfiPhases; q++) begin : g_phase_check
    eph_wdp_data_in_write_phase :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !dfi_wrdata_en[q] |-> (dfi_wrdata[q] == '0) && (dfi_wrdata_mask[q] == '0));
  end

  if (CFG.ecc != 0) begin : g_ecc_check
    eph_wdp_no_mask :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dfi_wrdata_mask == '0);
    // writes other than merges are full lines on the ECC build
    eph_wdp_full_line :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (fetch_stage.valid && !g_ecc.fetch_merge) |-> (&fetch_mask));
    eph_wdp_inject_sent :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        inject_claim |-> ##[4:5] inject_sent);
    eph_wdp_inject_sent_with_write :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        inject_sent |-> wr_done_valid);

    // every claim is sent once, in claim order
    int claims_unsent;
    always @(posedge clk) begin
      if (!rst_n) claims_unsent <= 0;
      else claims_unsent <= claims_unsent + int'(inject_claim) - int'(inject_sent);
    end
    eph_wdp_inject_sent_claimed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        inject_sent |-> (claims_unsent > 0));
  end
`endif

endmodule

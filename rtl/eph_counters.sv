module eph_counters
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // events
    input logic [CFG.num_streams-1:0] loss_event,
    input logic [CFG.num_streams-1:0] order_error_event,
    input eph_sched_evt_t sched_evt,
    input logic latency_valid,
    input logic [15:0] latency_cycles,
    input logic pd_entry_event,
    input logic sr_entry_event,

    // ECC build events
    input logic [3:0] ecc_ce_count,
    input logic [3:0] ecc_ue_count,
    input logic scrub_pass,
    input logic rmw_issue,

    // counts
    output logic [CFG.num_streams-1:0][31:0] loss_stream,
    output logic [31:0] loss_total,
    output logic [31:0] order_errors,
    output logic [CFG.num_streams-1:0] order_streams,
    output logic [31:0] row_hits,
    output logic [31:0] row_misses,
    output logic [31:0] row_conflicts,
    output logic [31:0] host_reads,
    output logic [63:0] latency_sum,
    output logic [31:0] latency_max,
    output logic [31:0] pd_entries,
    output logic [31:0] sr_entries,
    output logic [31:0] ecc_corrected,
    output logic [3:0] ecc_corrected_add,
    output logic [31:0] ecc_uncorrectable,
    output logic [31:0] scrub_passes,
    output logic [31:0] rmw_count
);

  localparam int Streams = CFG.num_streams;
  localparam int TallyWidth = $clog2(Streams + 1);

  function automatic logic [31:0] saturating_add(input logic [31:0] count,
                                                 input logic [15:0] amount);
    logic [32:0] sum;
    sum = {1'b0, count} + {17'd0, amount};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  function automatic logic [TallyWidth-1:0] tally(input logic [Streams-1:0] bits);
    logic [TallyWidth-1:0] total;
    total = '0;
    for (int i = 0; i < Streams; i++) begin
      total = total + TallyWidth'(bits[i]);
    end
    return total;
  endfunction

  logic [Streams-1:0] loss_q;
  logic [Streams-1:0] order_q;
  eph_sched_evt_t sched_q;
  logic latency_valid_q;
  logic [15:0] latency_q;
  logic pd_entry_q;
  logic sr_entry_q;
  logic [TallyWidth-1:0] loss_tally;
  logic [TallyWidth-1:0] order_tally;
  logic [31:0] latency_sum_lo;
  logic [31:0] latency_sum_hi;
  logic latency_carry;
  logic [32:0] latency_sum_next;

  // event stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_q <= '0;
      order_q <= '0;
      sched_q <= '0;
      latency_valid_q <= 1'b0;
      latency_q <= '0;
      pd_entry_q <= 1'b0;
      sr_entry_q <= 1'b0;
      loss_tally <= '0;
      order_tally <= '0;
    end else if (clear) begin
      loss_q <= '0;
      order_q <= '0;
      sched_q <= '0;
      latency_valid_q <= 1'b0;
      latency_q <= '0;
      pd_entry_q <= 1'b0;
      sr_entry_q <= 1'b0;
      loss_tally <= '0;
      order_tally <= '0;
    end else begin
      loss_q <= loss_event;
      order_q <= order_error_event;
      sched_q <= sched_evt;
      latency_valid_q <= latency_valid;
      latency_q <= latency_cycles;
      pd_entry_q <= pd_entry_event;
      sr_entry_q <= sr_entry_event;
      loss_tally <= tally(loss_event);
      order_tally <= tally(order_error_event);
    end
  end

  // stream counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_stream <= '0;
      loss_total <= '0;
      order_errors <= '0;
      order_streams <= '0;
    end else if (clear) begin
      loss_stream <= '0;
      loss_total <= '0;
      order_errors <= '0;
      order_streams <= '0;
    end else begin
      for (int i = 0; i < Streams; i++) begin
        loss_stream[i] <= saturating_add(loss_stream[i], 16'(loss_q[i]));
      end
      loss_total <= saturating_add(loss_total, 16'(loss_tally));
      order_errors <= saturating_add(order_errors, 16'(order_tally));
      order_streams <= order_streams | order_q;
    end
  end

  // scheduler and host counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_hits <= '0;
      row_misses <= '0;
      row_conflicts <= '0;
      host_reads <= '0;
      latency_max <= '0;
      pd_entries <= '0;
      sr_entries <= '0;
    end else if (clear) begin
      row_hits <= '0;
      row_misses <= '0;
      row_conflicts <= '0;
      host_reads <= '0;
      latency_max <= '0;
      pd_entries <= '0;
      sr_entries <= '0;
    end else begin
      row_hits <= saturating_add(row_hits, 16'(sched_q.row_hit));
      row_misses <= saturating_add(row_misses, 16'(sched_q.row_miss));
      row_conflicts <= saturating_add(row_conflicts, 16'(sched_q.row_conflict));
      host_reads <= saturating_add(host_reads, 16'(latency_valid_q));
      pd_entries <= saturating_add(pd_entries, 16'(pd_entry_q));
      sr_entries <= saturating_add(sr_entries, 16'(sr_entry_q));
      if (latency_valid_q && (32'(latency_q) > latency_max)) begin
        latency_max <= 32'(latency_q);
      end
    end
  end

  // The 64-bit sum is kept as a low word plus a registered carry that the high
  // word takes one cycle later, so no stage holds more than a 32-bit add.
  assign latency_sum_next = {1'b0, latency_sum_lo} + {17'd0, latency_valid_q ? latency_q : 16'd0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_sum_lo <= '0;
      latency_sum_hi <= '0;
      latency_carry  <= 1'b0;
    end else if (clear) begin
      latency_sum_lo <= '0;
      latency_sum_hi <= '0;
      latency_carry  <= 1'b0;
    end else begin
      latency_sum_lo <= latency_sum_next[31:0];
      latency_carry  <= latency_sum_next[32];
      latency_sum_hi <= latency_sum_hi + 32'(latency_carry);
    end
  end

  assign latency_sum = {latency_sum_hi + 32'(latency_carry), latency_sum_lo};

  // ECC counts
  if (CFG.ecc != 0) begin : g_ecc
    logic [3:0] ce_q;
    logic [3:0] ue_q;
    logic pass_q;
    logic rmw_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ce_q   <= '0;
        ue_q   <= '0;
        pass_q <= 1'b0;
        rmw_q  <= 1'b0;
      end else if (clear) begin
        ce_q   <= '0;
        ue_q   <= '0;
        pass_q <= 1'b0;
        rmw_q  <= 1'b0;
      end else begin
        ce_q   <= ecc_ce_count;
        ue_q   <= ecc_ue_count;
        pass_q <= scrub_pass;
        rmw_q  <= rmw_issue;
      end
    end

    // the threshold interrupt looks ahead to the next edge's count
    assign ecc_corrected_add = ce_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ecc_corrected <= '0;
        ecc_uncorrectable <= '0;
        scrub_passes <= '0;
        rmw_count <= '0;
      end else if (clear) begin
        ecc_corrected <= '0;
        ecc_uncorrectable <= '0;
        scrub_passes <= '0;
        rmw_count <= '0;
      end else begin
        ecc_corrected <= saturating_add(ecc_corrected, 16'(ce_q));
        ecc_uncorrectable <= saturating_add(ecc_uncorrectable, 16'(ue_q));
        scrub_passes <= saturating_add(scrub_passes, 16'(pass_q));
        rmw_count <= saturating_add(rmw_count, 16'(rmw_q));
      end
    end
  end else begin : g_no_ecc
    logic unused_ecc;
    assign unused_ecc = ^{ecc_ce_count, ecc_ue_count, scrub_pass, rmw_issue};
    assign ecc_corrected = '0;
    assign ecc_corrected_add = '0;
    assign ecc_uncorrectable = '0;
    assign scrub_passes = '0;
    assign rmw_count = '0;
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  eph_counters_total_covers_streams :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (loss_total != '1) |-> (loss_total >= loss_stream[0]));
  eph_counters_max_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) latency_max <= 32'hffff);
  // an ECC count never wraps, so it stays at its maximum until a clear
  logic [3:0][31:0] ecc_counts;
  assign ecc_counts = {ecc_corrected, ecc_uncorrectable, scrub_passes, rmw_count};

  for (genvar i = 0; i < 4; i++) begin : g_ecc_count_check
    eph_counters_ecc_saturate :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !clear |=> ecc_counts[i] >= $past(
        ecc_counts[i]
    ));
  end

  eph_counters_ecc_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clear |=> ecc_counts == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// Formal harness of the read and write mode machine at small queue sizes (4 writes, 4 reads).
// The ready-stage summaries are free inputs, kept consistent with each other, and the rest of
// the scheduler is abstracted by one fairness assumption: after a switch, the new phase issues
// its first column command within Fair cycles (the target's ready hit survives the switch).
module eph_sched_mode_formal
  import eph_pkg::*;
  import eph_sched_pkg::*;
(
    input logic clk,
    input logic write_hit,
    input logic write_urgent_hit,
    input logic write_any,
    input logic [2:0] write_count,
    input logic read_hit,
    input logic read_urgent_hit,
    input logic read_aged_hit,
    input logic read_miss,
    input logic [2:0] read_hit_count,
    input logic read_any,
    input logic [2:0] read_count,
    input logic col_issue_valid,
    input logic col_issue_write,
    input logic [2:0] wm_low,
    input logic [2:0] wm_high,
    input logic [2:0] batch_count,
    input logic [3:0] batch_time
);

  localparam eph_cfg_t Small = '{
      num_streams: 3,
      fifo_depth: 4,
      ts_width: 8,
      record_width: 32,
      wq_depth: 4,
      rq_depth: 4,
      ret_depth: 4,
      row_bits: 4,
      axi_id_width: 1,
      axi_max_reads: 2,
      axi_max_writes: 2,
      init_depth: 4,
      tag_width: 2,
      age_width: 4
  };
  localparam int Fair = 4;

  logic rst_n;
  logic in_reset = 1'b1;
  always_ff @(posedge clk) in_reset <= 1'b0;
  assign rst_n = !in_reset;

  eph_policy_t policy;
  always_comb begin
    policy = '0;
    policy.wm_low = 7'(wm_low);
    policy.wm_high = 7'(wm_high);
    policy.batch_count = 6'(batch_count);
    policy.batch_time = 16'(batch_time);
  end

  logic mode_write;
  logic switch_ok;
  logic read_reserve;
  logic read_batch_armed;
  eph_mode_exit_e mode_exit;

  eph_sched_mode #(
      .CFG(Small)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .write_hit(write_hit),
      .write_urgent_hit(write_urgent_hit),
      .write_any(write_any),
      .write_count(write_count),
      .read_hit(read_hit),
      .read_urgent_hit(read_urgent_hit),
      .read_aged_hit(read_aged_hit),
      .read_miss(read_miss),
      .read_hit_count(read_hit_count),
      .read_any(read_any),
      .read_count(read_count),
      .col_issue_valid(col_issue_valid),
      .col_issue_write(col_issue_write),
      .mode_write(mode_write),
      .switch_ok(switch_ok),
      .read_reserve(read_reserve),
      .read_batch_armed(read_batch_armed),
      .mode_exit(mode_exit)
  );

  // the summaries are consistent, and the policy is a legal one held constant
  logic [2:0] wm_low_first;
  logic [2:0] wm_high_first;
  logic [2:0] batch_count_first;
  logic [3:0] batch_time_first;
  always_ff @(posedge clk) begin
    if (in_reset) begin
      wm_low_first <= wm_low;
      wm_high_first <= wm_high;
      batch_count_first <= batch_count;
      batch_time_first <= batch_time;
    end
  end

  always_comb begin
    assume (!write_urgent_hit || write_hit);
    assume (!write_hit || write_any);
    assume (write_any == (write_count != 0));
    assume (write_count <= 3'd4);
    assume (!read_urgent_hit || read_hit);
    assume (!read_aged_hit || read_hit);
    assume (!read_hit || read_any);
    assume (read_any == (read_count != 0));
    assume (read_count <= 3'd4 && read_hit_count <= read_count);
    assume (read_hit == (read_hit_count != 0));
    assume (read_miss == (read_count != read_hit_count));
    assume (wm_low < wm_high && wm_high <= 3'd4);
    if (!in_reset) begin
      assume (wm_low == wm_low_first && wm_high == wm_high_first);
      assume (batch_count == batch_count_first && batch_time == batch_time_first);
    end
  end

  // fairness: a phase that has not yet issued a column command issues one of its mode within
  // Fair cycles
  logic [3:0] unserved;
  always_ff @(posedge clk) begin
    if (in_reset || switch_ok || mode_exit != ExitNone) unserved <= '0;
    else if (unserved != 4'd15) unserved <= unserved + 1'b1;
  end
  always_comb begin
    if (!in_reset && unserved >= 4'(Fair)) assume (col_issue_valid && col_issue_write == mode_write);
  end

  // checks
  logic mode_prev;
  logic column_between;
  logic [4:0] urgent_read_wait;
  logic [4:0] urgent_write_wait;
  logic [5:0] read_idle_wait;
  always_ff @(posedge clk) begin
    if (in_reset) begin
      mode_prev <= 1'b0;
      column_between <= 1'b1;
      urgent_read_wait <= '0;
      urgent_write_wait <= '0;
      read_idle_wait <= '0;
    end else begin
      mode_prev <= mode_write;
      if (mode_write != mode_prev) column_between <= 1'b0;
      if (col_issue_valid && col_issue_write == mode_write) column_between <= 1'b1;
      // an urgent read hit waiting in Write
      urgent_read_wait <= (mode_write && read_urgent_hit && urgent_read_wait != '1) ?
          urgent_read_wait + 1'b1 : '0;
      // Read is held while an urgent read hit waits, so those cycles do not count
      if (!mode_write && write_urgent_hit) begin
        if (!read_urgent_hit && urgent_write_wait != '1) urgent_write_wait <= urgent_write_wait + 1'b1;
      end else begin
        urgent_write_wait <= '0;
      end
      // a read hit waiting in Write while no WR issues
      read_idle_wait <= (mode_write && read_hit && !(col_issue_valid && col_issue_write) &&
                         read_idle_wait != '1) ? read_idle_wait + 1'b1 : '0;
    end
  end

  // no two switches without a column command of the phase between them
  always_comb begin
    if (!in_reset && mode_write != mode_prev) assert (column_between);
  end

  // an urgent read hit waiting in Write takes exit W1 within Fair + 3 cycles of the switch into the other mode (and an urgent
  // write hit in Read exit R1)
  always_comb begin
    if (!in_reset) assert (urgent_read_wait <= 5'(Fair + 3));
    if (!in_reset) assert (urgent_write_wait <= 5'(Fair + 3));
  end

  // a read hit in Write never waits more than ModeIdleCycles + Fair + 3 cycles without a WR
  always_comb begin
    if (!in_reset) assert (read_idle_wait <= 6'(ModeIdleCycles + Fair + 3));
  end

endmodule

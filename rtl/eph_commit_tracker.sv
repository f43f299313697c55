module eph_commit_tracker
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    input logic rst_n,

    // new capture
    input logic clear,
    input logic [BurstAddrWidth:0] clear_pos,

    // burst handed to the write queue, with the record position after it
    input logic hand_valid,
    input logic [BurstAddrWidth:0] hand_end,
    output logic [CFG.tag_width-1:0] next_tag,
    output logic window_full,

    input logic wr_done_valid,
    // the write queue entry of a completion is of no use here
    // verilator lint_off UNUSEDSIGNAL
    input wr_done_t wr_done,
    // verilator lint_on UNUSEDSIGNAL

    output logic [BurstAddrWidth:0] commit_pos,
    output logic idle
);

  localparam int TagWidth = CFG.tag_width;
  localparam int Window = 1 << TagWidth;
  localparam int RunWidth = 2 * Window;

  typedef logic [TagWidth:0] seq_t;

  // sequence numbers carry one bit above the tag, so a full window differs from an empty one
  seq_t hand_seq;
  seq_t commit_seq;
  seq_t in_flight;
  logic [Window-1:0] done_bits;
  logic [BurstAddrWidth:0] end_pos[Window];

  logic done_set_valid;
  logic [TagWidth-1:0] done_set_tag;
  logic moved;

  logic [Window-1:0] below;
  logic [RunWidth-1:0] run_in;
  logic [RunWidth-1:0] run;
  logic [RunWidth-1:0] run_end;
  logic [TagWidth:0] stop_position;
  logic [Window-1:0] retire_bits;
  logic [Window-1:0] set_bits;
  seq_t commit_seq_next;
  logic advance;
  logic [TagWidth-1:0] last_tag;

  assign in_flight = hand_seq - commit_seq;
  assign window_full = in_flight[TagWidth];
  assign next_tag = hand_seq[TagWidth-1:0];
  assign idle = (in_flight == '0) && !done_set_valid && !moved;

  // run of completed tags from the commit pointer
  // The doubled vector holds the window from commit_seq upward without a rotator: positions
  // below the pointer read as done in the low copy and as open in the high copy.
  always_comb begin
    for (int k = 0; k < Window; k++) begin
      below[k] = (k < int'(commit_seq[TagWidth-1:0]));
    end
    run_in = {done_bits & below, done_bits | below};

    run = run_in;
    for (int span = 1; span < RunWidth; span = span * 2) begin
      run = run & ((run << span) | RunWidth'((RunWidth'(1) << span) - 1));
    end

    // the first open position ends the run
    run_end = ~run & {run[RunWidth-2:0], 1'b1};
    stop_position = '0;
    for (int position = 0; position < RunWidth; position++) begin
      if (run_end[position]) begin
        stop_position = stop_position | (TagWidth + 1)'(position);
      end
    end

    for (int k = 0; k < Window; k++) begin
      retire_bits[k] = (run[k] & ~below[k]) | run[k+Window];
    end

    advance = |retire_bits;
    commit_seq_next = {commit_seq[TagWidth] ^ stop_position[TagWidth], stop_position[TagWidth-1:0]};

    set_bits = '0;
    if (done_set_valid) begin
      set_bits[done_set_tag] = 1'b1;
    end
  end

  // completion bitmap and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_seq <= '0;
      commit_seq <= '0;
      done_bits <= '0;
      done_set_valid <= 1'b0;
      done_set_tag <= '0;
      moved <= 1'b0;
    end else if (clear) begin
      hand_seq <= '0;
      commit_seq <= '0;
      done_bits <= '0;
      done_set_valid <= 1'b0;
      done_set_tag <= '0;
      moved <= 1'b0;
    end else begin
      if (hand_valid) begin
        hand_seq <= hand_seq + 1'b1;
      end
      done_set_valid <= wr_done_valid && wr_done.capture;
      done_set_tag <= wr_done.tag;
      done_bits <= (done_bits & ~retire_bits) | set_bits;
      commit_seq <= commit_seq_next;
      moved <= advance;
    end
  end

  // record position after each burst, read back when the pointer passes it
  always_ff @(posedge clk) begin
    if (hand_valid) begin
      end_pos[hand_seq[TagWidth-1:0]] <= hand_end;
    end
  end

  assign last_tag = commit_seq[TagWidth-1:0] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pos <= '0;
    end else if (clear) begin
      commit_pos <= clear_pos;
    end else if (moved) begin
      commit_pos <= end_pos[last_tag];
    end
  end

`ifndef SYNTHESIS
  function automatic logic [Window-1:0] flight_mask(input seq_t first, input seq_t count);
    logic [Window-1:0] mask;
    mask = '0;
    for (int k = 0; k < Window; k++) begin
      if (seq_t'(k) < count) begin
        mask[(int'(first)+k)%Window] = 1'b1;
      end
    end
    return mask;
  endfunction

  eph_commit_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= seq_t'(Window));
  eph_commit_no_hand_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) hand_valid |-> !window_full);
  eph_commit_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_done_valid && wr_done.capture) |->
      flight_mask(
      commit_seq, in_flight
  ) [wr_done.tag]);
  eph_commit_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_done_valid && wr_done.capture) |->
      !(done_bits[wr_done.tag] || (done_set_valid && done_set_tag == wr_done.tag)));
  eph_commit_bits_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (done_bits & ~flight_mask(
      commit_seq, in_flight
  )) == '0);
  eph_commit_not_past_hand :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (seq_t'(commit_seq - $past(
      commit_seq
  )) <= $past(
      in_flight
  )));
  eph_commit_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> idle);
`endif

endmodule

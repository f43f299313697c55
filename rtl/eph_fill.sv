module eph_fill
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type wq_req_t = eph_wq_req_t,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_fill,
    input eph_ecc_cfg_t ecc_cfg,
    input eph_policy_t policy,

    // writes through capture's insert port
    output logic fill_valid,
    output wq_req_t fill_req,
    input logic fill_ready,

    // queue state, and the writes whose data has left the DFI
    input logic read_waiting,
    input logic [$clog2(CFG.wq_depth):0] wq_count,
    input logic wr_done_valid,
    input wr_done_t wr_done,

    output logic fill_busy,
    output logic fill_done
);

  if (CFG.ecc != 0) begin : g_fill
    localparam int CountWidth = $clog2(CFG.wq_depth) + 1;
    localparam int LimitWidth = $bits(policy.wm_read) + 1;
    localparam int TagWidth = $bits(fill_req.tag);
    // Other writes that are not capture's carry tag 0, so this tag picks the fill's own writes
    // out of wr_done.
    localparam logic [TagWidth-1:0] FillTag = TagWidth'(1);

    eph_burst_addr_t fill_pos;
    eph_burst_addr_t fill_left;
    logic inserting;
    logic under_limit;
    logic running;
    logic [CountWidth:0] unsent;
    logic [CountWidth:0] unsent_next;

    logic take;
    logic last_take;
    logic fill_sent;

    // only the range and the read watermark are used here
    /* verilator lint_off UNUSEDSIGNAL */
    eph_ecc_cfg_t cfg_unused;
    eph_policy_t policy_unused;
    wr_done_t done_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign cfg_unused = ecc_cfg;
    assign policy_unused = policy;
    assign done_unused = wr_done;

    assign take = fill_valid && fill_ready;
    assign last_take = take && (fill_left == '0);
    assign fill_sent = wr_done_valid && !wr_done.capture && (TagWidth'(wr_done.tag) == FillTag);

    // The offer is withdrawn while a read waits and the queue is at wm_read, so that no fill write
    // enters there. The compare is registered, and the count rises by one a cycle at most, so a
    // count under the limit minus one in the last cycle is under the limit in this one.
    assign fill_valid = inserting && (!read_waiting || under_limit);

    // line walk
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_pos    <= '0;
        fill_left   <= '0;
        inserting   <= 1'b0;
        under_limit <= 1'b0;
      end else begin
        under_limit <= (LimitWidth'(wq_count) + LimitWidth'(1)) < LimitWidth'(policy.wm_read);
        if (cmd_fill) begin
          fill_pos  <= ecc_cfg.scrub_base;
          fill_left <= ecc_cfg.scrub_size - 1'b1;
          inserting <= (ecc_cfg.scrub_size != '0);
        end else begin
          if (take) begin
            fill_pos  <= fill_pos + 1'b1;
            fill_left <= fill_left - 1'b1;
          end
          if (last_take) begin
            inserting <= 1'b0;
          end
        end
      end
    end

    // fill writes inserted and not yet sent; the fill ends when the last one has left the DFI
    assign unsent_next = unsent + (CountWidth + 1)'(take) - (CountWidth + 1)'(fill_sent);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running   <= 1'b0;
        unsent    <= '0;
        fill_done <= 1'b0;
      end else begin
        unsent    <= unsent_next;
        fill_done <= 1'b0;
        if (cmd_fill) begin
          running <= 1'b1;
        end else if (running && !inserting && (unsent_next == '0)) begin
          running   <= 1'b0;
          fill_done <= 1'b1;
        end
      end
    end

    // a fill runs from the accepted command, which arrives a cycle ahead of the walk
    assign fill_busy = running || cmd_fill;

    always_comb begin
      fill_req = '0;
      fill_req.addr = fill_pos;
      fill_req.mask = '1;
      fill_req.tag = FillTag;
    end

`ifndef SYNTHESIS
    // assertions wait for the first reset, because a random start can break them before it
    bit reset_seen;
    initial reset_seen = 1'b0;
    always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

    eph_fill_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fill_valid |-> (BurstAddrWidth'(fill_pos - ecc_cfg.scrub_base) < ecc_cfg.scrub_size));
    eph_fill_left_matches :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fill_valid |-> (fill_left == BurstAddrWidth'(ecc_cfg.scrub_size - 1'b1 -
                                                      (fill_pos - ecc_cfg.scrub_base))));
    eph_fill_req_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (!take && !cmd_fill) |=> $stable(fill_req));
    eph_fill_under_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        take |-> (!read_waiting || (LimitWidth'(wq_count) < LimitWidth'(policy.wm_read))));
    eph_fill_only_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_valid |-> running);
    eph_fill_full_zero_line :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fill_valid |-> (&fill_req.mask && fill_req.data == '0 && !fill_req.capture &&
                        !fill_req.writeback));
    eph_fill_not_restarted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cmd_fill |-> !running);
    eph_fill_sent_taken :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fill_sent |-> (unsent != '0));
    eph_fill_count_width :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wq_count <= CountWidth'(CFG.wq_depth));
`endif
  end else begin : g_off
    /* verilator lint_off UNUSEDSIGNAL */
    logic inputs_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign inputs_unused = ^{cmd_fill, ecc_cfg, policy, fill_ready, read_waiting, wq_count,
                             wr_done_valid, wr_done, clk, rst_n};

    assign fill_valid = 1'b0;
    assign fill_req = '0;
    assign fill_busy = 1'b0;
    assign fill_done = 1'b0;
  end

endmodule

module eph_rmw_track
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgEcc,
    parameter type rq_req_t = eph_rq_req_t
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // AXI chunk offered to the write queue
    input eph_burst_addr_t axi_addr,
    input logic [LineBytes-1:0] axi_mask,
    output logic axi_partial,
    output logic axi_hold,

    // inserts tied to a merge slot
    input logic rmw_insert,
    input logic writeback_insert,
    input logic [$clog2(CFG.wq_depth)-1:0] insert_index,
    input logic insert_blocked,
    input logic [$clog2(CFG.wq_depth)-1:0] insert_ahead,
    output logic [$clog2(eph_merge_slots(CFG))-1:0] alloc_slot,

    // read of the read-modify-write, to the read queue
    output logic rmw_valid,
    output rq_req_t rmw_req,
    input logic rmw_ready,

    // write issue and entry free
    input logic write_issue,
    input logic [$clog2(CFG.wq_depth)-1:0] issue_entry,
    input logic drain_valid,
    input logic [$clog2(CFG.wq_depth)-1:0] drain_entry,
    output logic [eph_merge_slots(CFG)-1:0] merge_release,
    output logic rmw_issue
);

  localparam int IndexWidth = $clog2(CFG.wq_depth);
  localparam int MergeSlots = eph_merge_slots(CFG);
  localparam int SlotWidth = $clog2(MergeSlots);
  localparam int RmwMax = CFG.rmw_max;
  localparam int ScrubSlot = RmwMax;
  localparam int CodewordBytes = LineBytes / LineBeats;

  // slot state; the scrub slot needs no address, since AXI chunks never wait on it
  logic [MergeSlots-1:0] busy;
  logic [MergeSlots-1:0][IndexWidth-1:0] slot_entry;
  logic [RmwMax-1:0] unissued;
  eph_burst_addr_t [RmwMax-1:0] slot_addr;

  logic [RmwMax-1:0] line_match;
  logic [MergeSlots-1:0] issue_match;
  logic [LineBeats-1:0] covered;

  // insert holds
  always_comb begin
    for (int k = 0; k < RmwMax; k++) begin
      line_match[k] = unissued[k] && (slot_addr[k] == axi_addr);
    end
  end

  assign axi_partial = !(&axi_mask);
  assign axi_hold = (|line_match) || (axi_partial && (rmw_valid || (&busy[RmwMax-1:0])));

  // lowest free read-modify-write slot
  always_comb begin
    alloc_slot = '0;
    for (int k = RmwMax - 1; k >= 0; k--) begin
      if (!busy[k]) begin
        alloc_slot = SlotWidth'(k);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LineBeats; k++) begin
      covered[k] = &axi_mask[CodewordBytes*k+:CodewordBytes];
    end
  end

  // Merge entries are never pinned, because their mask is never full and lookups skip the
  // write-back, so the entry is freed in exactly the cycle its drain is registered.
  always_comb begin
    for (int k = 0; k < MergeSlots; k++) begin
      merge_release[k] = busy[k] && drain_valid && (drain_entry == slot_entry[k]);
      issue_match[k]   = busy[k] && write_issue && (issue_entry == slot_entry[k]);
    end
  end

  // slot control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      slot_entry <= '0;
      unissued <= '0;
      slot_addr <= '0;
      rmw_issue <= 1'b0;
    end else begin
      rmw_issue <= |(issue_match[RmwMax-1:0] & unissued);

      for (int k = 0; k < MergeSlots; k++) begin
        if (merge_release[k]) begin
          busy[k] <= 1'b0;
        end
      end

      for (int k = 0; k < RmwMax; k++) begin
        if (issue_match[k]) begin
          unissued[k] <= 1'b0;
        end

        if (rmw_insert && (alloc_slot == SlotWidth'(k))) begin
          busy[k] <= 1'b1;
          slot_entry[k] <= insert_index;
          unissued[k] <= 1'b1;
          slot_addr[k] <= axi_addr;
        end
      end

      if (writeback_insert) begin
        busy[ScrubSlot] <= 1'b1;
        slot_entry[ScrubSlot] <= insert_index;
      end
    end
  end

  // read request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid <= 1'b0;
      rmw_req   <= '0;
    end else begin
      if (rmw_valid && rmw_ready) begin
        rmw_valid <= 1'b0;
      end

      if (rmw_valid && write_issue && (issue_entry == IndexWidth'(rmw_req.blocker))) begin
        rmw_req.blocked <= 1'b0;
      end

      if (rmw_insert) begin
        rmw_valid <= 1'b1;
        rmw_req <= '0;
        rmw_req.addr <= axi_addr;
        rmw_req.slot <= $bits(rmw_req.slot)'(alloc_slot);
        rmw_req.src <= ReadRmw;
        rmw_req.blocked <= insert_blocked;
        rmw_req.blocker <= $bits(rmw_req.blocker)'(insert_ahead);
        rmw_req.covered <= covered;
      end
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // the blocked bit alone may change while the request waits
  rq_req_t request_fixed;

  always_comb begin
    request_fixed = rmw_req;
    request_fixed.blocked = 1'b0;
  end

  eph_rmw_insert_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rmw_insert |-> (!axi_hold && !busy[alloc_slot] && (32'(alloc_slot) < RmwMax)));
  eph_rmw_writeback_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) writeback_insert |-> !busy[ScrubSlot]);
  eph_rmw_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(rmw_insert && writeback_insert));
  eph_rmw_unissued_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (unissued & ~busy[RmwMax-1:0]) == '0);
  eph_rmw_release_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(merge_release));
  eph_rmw_release_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (merge_release[RmwMax-1:0] & unissued) == '0);
  eph_rmw_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (rmw_valid && !rmw_ready) |=> (rmw_valid && $stable(request_fixed)));
  eph_rmw_request_unblock_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (rmw_valid && !rmw_ready) |=> !$rose(rmw_req.blocked));
  eph_rmw_request_blocker_older :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (rmw_valid && rmw_req.blocked) |->
      (IndexWidth'(rmw_req.blocker) != slot_entry[rmw_req.slot[SlotWidth-1:0]]));
`endif

endmodule

module eph_read_queue
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type rq_req_t = eph_rq_req_t
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input eph_hash_t hash,
    input eph_policy_t policy,

    // read chunks from the AXI port
    input  logic    rq_valid,
    input  rq_req_t rq_req,
    output logic    rq_ready,

    // read-modify-write reads from the write queue
    input  logic    rmw_valid,
    input  rq_req_t rmw_req,
    output logic    rmw_ready,

    // scrub lookup and read
    input logic scrub_valid,
    input eph_burst_addr_t scrub_addr,
    output logic scrub_ready,
    output logic scrub_lookup_valid,
    output logic scrub_skip,

    // forwarding lookup in the write queue
    output logic lookup_valid,
    output eph_burst_addr_t lookup_addr,
    input logic lookup_hit,
    input logic lookup_full,
    input logic [$clog2(CFG.wq_depth)-1:0] lookup_entry,
    output logic pin_valid,
    output logic [$clog2(CFG.wq_depth)-1:0] pin_entry,
    output logic fwd_valid,
    output eph_fwd_req_t fwd_req,
    input logic fwd_ready,

    // bank state
    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0][RowBits-1:0] bank_row,
    input logic bank_evt_valid,
    input eph_bank_evt_t bank_evt,

    // entries to the scheduler and data path
    output logic [eph_rq_entries(CFG)-1:0] ent_pending,
    output logic [eph_rq_entries(CFG)-1:0] ent_blocked,
    output eph_dram_addr_t [eph_rq_entries(CFG)-1:0] ent_addr,
    output logic [eph_rq_entries(CFG)-1:0] ent_row_hit,
    output logic [eph_rq_entries(CFG)-1:0][eph_rq_entries(CFG)-1:0] ent_older,
    output logic [eph_rq_entries(CFG)-1:0] ent_urgent,
    output logic [eph_rq_entries(CFG)-1:0] ent_due,
    output logic [eph_rq_entries(CFG)-1:0][CFG.age_width-1:0] ent_age,
    output logic [eph_rq_entries(CFG)-1:0][$clog2(CFG.ret_depth)-1:0] ent_slot,
    output eph_burst_addr_t [eph_rq_entries(CFG)-1:0] ent_burst,
    output logic [eph_rq_entries(CFG)-1:0][LineBeats-1:0] ent_covered,
    output logic [$clog2(CFG.rq_depth):0] count,
    input logic col_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the slot matters to the data path only
    input eph_col_issue_t col_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam bit Ecc = CFG.ecc != 0;
  localparam int Depth = eph_rq_entries(CFG);
  localparam int HostDepth = CFG.rq_depth;
  localparam int Reserved = Depth - HostDepth;
  localparam int ScrubIndex = Depth - 1;
  localparam int IndexWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(HostDepth) + 1;
  localparam int WqIndexWidth = $clog2(CFG.wq_depth);
  localparam int SlotWidth = $clog2(CFG.ret_depth);
  localparam int ForwardDepth = 4;

  // entry state
  logic [Depth-1:0] occupied;
  // reads carry no capture flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Depth-1:0] read_capture_old;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Depth-1:0][WqIndexWidth-1:0] blocker;
  logic [HostDepth-1:0][SlotWidth-1:0] host_slot;

  // registered insert stage, a host read or on the ECC build the scrub lookup
  logic stage_valid;
  logic stage_scrub;
  // the source, blocker and covered fields matter on the ECC build only
  /* verilator lint_off UNUSEDSIGNAL */
  rq_req_t stage_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage_go;
  logic host_go;
  logic rmw_go;
  logic scrub_go;
  logic scrub_insert;
  logic queue_full;
  logic forward_full;
  logic forward;
  logic insert_valid;
  logic insert_blocked;
  logic [IndexWidth-1:0] insert_index;
  logic [Depth-1:0] insert_select;
  eph_burst_addr_t request_addr;
  eph_dram_addr_t request_dram;
  eph_dram_addr_t insert_dram;

  // inserts from every source, one per cycle
  logic entry_insert_valid;
  logic [IndexWidth-1:0] entry_insert_index;
  logic [Depth-1:0] entry_insert;
  logic entry_blocked;
  logic [WqIndexWidth-1:0] entry_blocker;
  eph_dram_addr_t entry_dram;
  eph_dram_addr_t status_dram;
  logic counted_insert;
  logic counted_issue;
  logic [Depth-1:0] counted;

  // forwarding requests
  eph_fwd_req_t forward_push;
  logic forward_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is only needed through full and empty
  logic [$clog2(ForwardDepth+1)-1:0] forward_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // per-cycle events
  logic write_issue;
  logic read_issue;
  logic [IndexWidth-1:0] read_entry;
  logic [Depth-1:0] free_now;
  logic [Depth-1:0] unblock_now;
  logic [Depth-1:0] status_due;
  logic [Depth-1:0] status_urgent;

  // both resources are required, so ready never waits on the lookup
  assign host_go  = stage_valid && !stage_scrub && !queue_full && !forward_full;
  assign stage_go = host_go || scrub_go;
  assign rq_ready = !stage_valid || stage_go;

  // the hash is applied ahead of the stage register, to keep it off the insert path
  eph_addr_map u_addr_map (
      .addr(request_addr),
      .hash(hash),
      .dram_addr(request_dram)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_req   <= '0;
      insert_dram <= '0;
    end else if (rq_ready) begin
      stage_valid <= rq_valid || scrub_ready;
      if (rq_valid) begin
        stage_req   <= rq_req;
        insert_dram <= request_dram;
      end else if (scrub_ready) begin
        stage_req <= '0;
        stage_req.addr <= scrub_addr;
        stage_req.slot <= $bits(stage_req.slot)'(CFG.rmw_max);
        stage_req.src <= ReadScrub;
        insert_dram <= request_dram;
      end
    end
  end

  // lookup of the youngest unissued write to the chunk's line; it sees the
  // write queue before this cycle's insert, so a write to the same line
  // inserted in the lookup cycle is ordered after the read
  assign lookup_valid = stage_valid;
  assign lookup_addr = stage_req.addr;

  assign write_issue = col_issue_valid && col_issue.write;
  assign read_issue = col_issue_valid && !col_issue.write;
  assign read_entry = col_issue.entry[IndexWidth-1:0];

  // a full line is copied from the write data buffer; a partial write blocks
  // the read until its WR issues, which may be this very cycle
  assign forward = lookup_hit && lookup_full;
  assign insert_valid = host_go && !forward;
  assign insert_blocked = lookup_hit && !lookup_full &&
      !(write_issue && (col_issue.entry[WqIndexWidth-1:0] == lookup_entry));
  assign pin_valid = host_go && forward;
  assign pin_entry = lookup_entry;

  always_comb begin
    forward_push = '0;
    forward_push.entry = $bits(forward_push.entry)'(lookup_entry);
    forward_push.slot = $bits(forward_push.slot)'(stage_req.slot);
  end

  eph_fifo #(
      .data_t(eph_fwd_req_t),
      .Depth (ForwardDepth)
  ) u_forward_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(pin_valid),
      .push_data(forward_push),
      .full(forward_full),
      .pop(fwd_valid && fwd_ready),
      .pop_data(fwd_req),
      .empty(forward_empty),
      .count(forward_count)
  );

  assign fwd_valid = !forward_empty;

  // insert pick over the host entries, ages and row hits
  eph_queue_status #(
      .Depth(Depth),
      .AgeWidth(CFG.age_width),
      .Reserved(Reserved)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .occupied(occupied),
      .waiting(ent_pending),
      .capture('0),
      .addr(ent_addr),
      .insert_index(insert_index),
      .insert_select(insert_select),
      .full(queue_full),
      .insert_valid(insert_valid),
      .insert_addr(status_dram),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .row_hit(ent_row_hit),
      .urgent(status_urgent),
      .capture_old(read_capture_old),
      .due(status_due),
      .age(ent_age)
  );

  if (Ecc) begin : g_ecc
    localparam int MergeIndexWidth = $clog2(CFG.rmw_max);

    logic rmw_stage_valid;
    // the blocked flag is kept apart, and the source is known
    /* verilator lint_off UNUSEDSIGNAL */
    rq_req_t rmw_stage_req;
    /* verilator lint_on UNUSEDSIGNAL */
    eph_dram_addr_t rmw_request_dram;
    eph_dram_addr_t rmw_stage_dram;
    logic rmw_stage_blocked;
    logic rmw_unblock;
    logic rmw_take_unblock;
    logic [CFG.rmw_max-1:0][LineBeats-1:0] rmw_covered;
    eph_burst_addr_t [Depth-1:0] burst;

    // a waiting scrub lookup never holds back a host read behind it
    assign scrub_ready  = rq_ready && !rq_valid && scrub_valid;
    assign request_addr = rq_valid ? rq_req.addr : scrub_addr;

    // Read-modify-write reads have their own stage, so a host read held by a
    // full queue never holds one back. Host reads may be blocked on the very
    // write that waits for this read.
    eph_addr_map u_rmw_addr_map (
        .addr(rmw_req.addr),
        .hash(hash),
        .dram_addr(rmw_request_dram)
    );

    assign rmw_go = rmw_stage_valid && !host_go;
    assign rmw_ready = !rmw_stage_valid || rmw_go;
    assign rmw_unblock = write_issue &&
        (col_issue.entry[WqIndexWidth-1:0] == WqIndexWidth'(rmw_stage_req.blocker));
    assign rmw_take_unblock = write_issue &&
        (col_issue.entry[WqIndexWidth-1:0] == WqIndexWidth'(rmw_req.blocker));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rmw_stage_valid <= 1'b0;
        rmw_stage_req <= '0;
        rmw_stage_dram <= '0;
        rmw_stage_blocked <= 1'b0;
      end else if (rmw_ready) begin
        rmw_stage_valid <= rmw_valid;
        if (rmw_valid) begin
          rmw_stage_req <= rmw_req;
          rmw_stage_dram <= rmw_request_dram;
          rmw_stage_blocked <= rmw_req.blocked && !rmw_take_unblock;
        end
      end else if (rmw_unblock) begin
        rmw_stage_blocked <= 1'b0;
      end
    end

    // the scrub lookup goes in a cycle no host read or read-modify-write takes
    assign scrub_go = stage_valid && stage_scrub && !rmw_stage_valid;
    assign scrub_insert = scrub_go && !lookup_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_scrub <= 1'b0;
        scrub_lookup_valid <= 1'b0;
        scrub_skip <= 1'b0;
      end else begin
        if (rq_ready) begin
          stage_scrub <= !rq_valid && scrub_valid;
        end
        scrub_lookup_valid <= scrub_go;
        scrub_skip <= scrub_go && lookup_hit;
      end
    end

    // insert port, in the order host read, read-modify-write, scrub
    always_comb begin
      entry_insert = '0;
      entry_insert_index = insert_index;
      entry_blocked = insert_blocked;
      entry_blocker = lookup_entry;
      entry_dram = insert_dram;
      if (insert_valid) begin
        entry_insert = insert_select;
      end else if (rmw_go) begin
        entry_insert_index = IndexWidth'(HostDepth) + IndexWidth'(rmw_stage_req.slot);
        entry_insert = Depth'(1) << entry_insert_index;
        entry_blocked = rmw_stage_blocked && !rmw_unblock;
        entry_blocker = WqIndexWidth'(rmw_stage_req.blocker);
        entry_dram = rmw_stage_dram;
      end else if (scrub_insert) begin
        entry_insert_index = IndexWidth'(ScrubIndex);
        entry_insert = Depth'(1) << ScrubIndex;
        entry_blocked = 1'b0;
      end
    end

    assign entry_insert_valid = insert_valid || rmw_go || scrub_insert;
    assign status_dram = rmw_go ? rmw_stage_dram : insert_dram;

    // burst addresses for the logs, and covered codewords of the read-modify-writes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst <= '0;
        rmw_covered <= '0;
      end else begin
        for (int i = 0; i < Depth; i++) begin
          if (entry_insert[i]) begin
            burst[i] <= rmw_go ? rmw_stage_req.addr : stage_req.addr;
          end
        end
        if (rmw_go) begin
          rmw_covered[MergeIndexWidth'(rmw_stage_req.slot)] <= rmw_stage_req.covered;
        end
      end
    end

    assign ent_burst   = burst;
    assign ent_covered = {{LineBeats{1'b0}}, rmw_covered, {HostDepth{{LineBeats{1'b0}}}}};

    // reserved entries return their merge slot
    always_comb begin
      ent_slot[HostDepth-1:0] = host_slot;
      for (int k = 0; k < Reserved; k++) begin
        ent_slot[HostDepth+k] = SlotWidth'(k);
      end
    end

    // the scrub read is neither due by batch_time nor urgent, and is not counted
    assign ent_due = status_due & ~(Depth'(1) << ScrubIndex);
    assign ent_urgent = status_urgent & ~(Depth'(1) << ScrubIndex);
    assign counted = ~(Depth'(1) << ScrubIndex);
    assign counted_insert = insert_valid || rmw_go;
    assign counted_issue = read_issue && (read_entry != IndexWidth'(ScrubIndex));

  end else begin : g_plain
    assign scrub_ready = 1'b0;
    assign scrub_go = 1'b0;
    assign scrub_insert = 1'b0;
    assign rmw_go = 1'b0;
    assign stage_scrub = 1'b0;
    assign scrub_lookup_valid = 1'b0;
    assign scrub_skip = 1'b0;
    assign rmw_ready = 1'b0;
    assign request_addr = rq_req.addr;

    assign entry_insert = insert_valid ? insert_select : '0;
    assign entry_insert_index = insert_index;
    assign entry_insert_valid = insert_valid;
    assign entry_blocked = insert_blocked;
    assign entry_blocker = lookup_entry;
    assign entry_dram = insert_dram;
    assign status_dram = insert_dram;

    assign ent_burst = '0;
    assign ent_covered = '0;
    assign ent_slot = host_slot;
    assign ent_due = status_due;
    assign ent_urgent = status_urgent;
    assign counted = '1;
    assign counted_insert = insert_valid;
    assign counted_issue = read_issue;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ecc_inputs;
    assign unused_ecc_inputs = ^{rmw_valid, rmw_req, scrub_valid, scrub_addr};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      free_now[i] = read_issue && (read_entry == i[IndexWidth-1:0]);
      unblock_now[i] = write_issue && (col_issue.entry[WqIndexWidth-1:0] == blocker[i]);
    end
  end

  // entry control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
      ent_blocked <= '0;
      blocker <= '0;
      ent_addr <= '0;
      host_slot <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (unblock_now[i]) begin
          ent_blocked[i] <= 1'b0;
        end

        if (free_now[i]) begin
          occupied[i] <= 1'b0;
        end

        if (entry_insert[i]) begin
          occupied[i] <= 1'b1;
          ent_blocked[i] <= entry_blocked;
          blocker[i] <= entry_blocker;
          ent_addr[i] <= entry_dram;
        end
      end

      for (int i = 0; i < HostDepth; i++) begin
        if (entry_insert[i]) begin
          host_slot[i] <= SlotWidth'(stage_req.slot);
        end
      end
    end
  end

  // a blocked read is neither due nor urgent
  assign ent_pending = occupied & ~ent_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + CountWidth'(counted_insert) - CountWidth'(counted_issue);
    end
  end

  eph_age_matrix #(
      .Depth(Depth)
  ) u_age_matrix (
      .clk(clk),
      .rst_n(rst_n),
      .insert_valid(entry_insert_valid),
      .insert_index(entry_insert_index),
      .occupied(occupied),
      .free(free_now),
      .older(ent_older)
  );

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  eph_rq_no_insert_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) insert_valid |-> !queue_full);
  eph_rq_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {insert_valid, pin_valid, rmw_go, scrub_insert}
  ));
  eph_rq_insert_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) insert_valid |-> !occupied[insert_index]);
  eph_rq_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_issue |-> (occupied[read_entry] && !ent_blocked[read_entry]));
  eph_rq_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (rq_valid && !rq_ready) |=> (rq_valid && $stable(
      rq_req
  )));
  eph_rq_forward_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (fwd_valid && !fwd_ready) |=> (fwd_valid && $stable(
      fwd_req
  )));
  eph_rq_blocked_occupied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (ent_blocked & ~occupied) == '0);
  eph_rq_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= CountWidth'(Depth));
  eph_rq_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(count) == $countones(
      occupied & counted
  ));

  if (Ecc) begin : g_ecc_check
    eph_rq_rmw_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rmw_valid |-> (32'(rmw_req.slot) < CFG.rmw_max));
    eph_rq_rmw_source :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rmw_valid |-> (rmw_req.src == ReadRmw));
    eph_rq_rmw_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rmw_go |-> !occupied[entry_insert_index]);
    eph_rq_scrub_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        scrub_insert |-> !occupied[ScrubIndex]);
    eph_rq_rmw_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (rmw_valid && !rmw_ready) |=> (rmw_valid && $stable(
        rmw_req.addr
    ) && $stable(
        rmw_req.slot
    ) && $stable(
        rmw_req.covered
    )));
    eph_rq_scrub_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (scrub_valid && !scrub_ready) |=> (scrub_valid && $stable(
        scrub_addr
    )));
    eph_rq_host_in_host_entry :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        insert_valid |-> (32'(entry_insert_index) < HostDepth));
    eph_rq_rmw_in_rmw_entry :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rmw_go |-> ((32'(entry_insert_index) >= HostDepth) &&
                    (32'(entry_insert_index) < ScrubIndex)));
    eph_rq_scrub_never_blocked :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ent_blocked[ScrubIndex]);
  end
`endif

endmodule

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
    output logic [CFG.rq_depth-1:0] ent_pending,
    output logic [CFG.rq_depth-1:0] ent_blocked,
    output eph_dram_addr_t [CFG.rq_depth-1:0] ent_addr,
    output logic [CFG.rq_depth-1:0] ent_row_hit,
    output logic [CFG.rq_depth-1:0][CFG.rq_depth-1:0] ent_older,
    output logic [CFG.rq_depth-1:0] ent_urgent,
    output logic [CFG.rq_depth-1:0] ent_due,
    output logic [CFG.rq_depth-1:0][CFG.age_width-1:0] ent_age,
    output logic [CFG.rq_depth-1:0][$clog2(CFG.ret_depth)-1:0] ent_slot,
    output logic [$clog2(CFG.rq_depth):0] count,
    input logic col_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the slot matters to the data path only
    input eph_col_issue_t col_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int Depth = CFG.rq_depth;
  localparam int IndexWidth = $clog2(Depth);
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

  // registered insert stage
  logic stage_valid;
  // the source, blocker and covered fields matter on the ECC build only
  /* verilator lint_off UNUSEDSIGNAL */
  rq_req_t stage_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage_go;
  logic queue_full;
  logic forward_full;
  logic forward;
  logic insert_valid;
  logic insert_blocked;
  logic [IndexWidth-1:0] insert_index;
  logic [Depth-1:0] insert_select;
  eph_dram_addr_t request_dram;
  eph_dram_addr_t insert_dram;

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

  // both resources are required, so ready never waits on the lookup
  assign stage_go   = stage_valid && !queue_full && !forward_full;
  assign rq_ready   = !stage_valid || stage_go;

  // the hash is applied ahead of the stage register, to keep it off the insert path
  eph_addr_map u_addr_map (
      .addr(rq_req.addr),
      .hash(hash),
      .dram_addr(request_dram)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_req   <= '0;
      insert_dram <= '0;
    end else if (rq_ready) begin
      stage_valid <= rq_valid;
      if (rq_valid) begin
        stage_req   <= rq_req;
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
  assign insert_valid = stage_go && !forward;
  assign insert_blocked = lookup_hit && !lookup_full &&
      !(write_issue && (col_issue.entry[WqIndexWidth-1:0] == lookup_entry));
  assign pin_valid = stage_go && forward;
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

  // insert pick, ages and row hits
  eph_queue_status #(
      .Depth(Depth),
      .AgeWidth(CFG.age_width)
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
      .insert_addr(insert_dram),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .row_hit(ent_row_hit),
      .urgent(ent_urgent),
      .capture_old(read_capture_old),
      .due(ent_due),
      .age(ent_age)
  );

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
      ent_slot <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (unblock_now[i]) begin
          ent_blocked[i] <= 1'b0;
        end

        if (free_now[i]) begin
          occupied[i] <= 1'b0;
        end

        if (insert_valid && insert_select[i]) begin
          occupied[i] <= 1'b1;
          ent_blocked[i] <= insert_blocked;
          blocker[i] <= lookup_entry;
          ent_addr[i] <= insert_dram;
          ent_slot[i] <= SlotWidth'(stage_req.slot);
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
      count <= count + (IndexWidth + 1)'(insert_valid) - (IndexWidth + 1)'(read_issue);
    end
  end

  eph_age_matrix #(
      .Depth(Depth)
  ) u_age_matrix (
      .clk(clk),
      .rst_n(rst_n),
      .insert_valid(insert_valid),
      .insert_index(insert_index),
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(insert_valid && pin_valid));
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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= (IndexWidth + 1)'(Depth));
`endif

endmodule

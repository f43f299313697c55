module eph_write_queue
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type wq_req_t = eph_wq_req_t,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input eph_hash_t hash,
    input eph_policy_t policy,

    // inserts
    input  logic    cap_valid,
    input  wq_req_t cap_req,
    output logic    cap_ready,
    input  logic    axi_valid,
    input  wq_req_t axi_req,
    output logic    axi_ready,

    // bank state
    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0][RowBits-1:0] bank_row,
    input logic bank_evt_valid,
    input eph_bank_evt_t bank_evt,

    // entries to the scheduler and data path
    output logic [CFG.wq_depth-1:0] ent_pending,
    output eph_dram_addr_t [CFG.wq_depth-1:0] ent_addr,
    output logic [CFG.wq_depth-1:0] ent_row_hit,
    output logic [CFG.wq_depth-1:0][CFG.wq_depth-1:0] ent_older,
    output logic [CFG.wq_depth-1:0] ent_urgent,
    output logic [CFG.wq_depth-1:0] ent_capture_old,
    output logic [CFG.wq_depth-1:0][CFG.age_width-1:0] ent_age,
    output logic [CFG.wq_depth-1:0] ent_capture,
    output logic [CFG.wq_depth-1:0][CFG.tag_width-1:0] ent_tag,
    output logic [$clog2(CFG.wq_depth):0] count,
    output logic [BanksPerGroup-1:0] capture_index_busy,
    input logic col_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the slot matters to the data path only
    input eph_col_issue_t col_issue,
    /* verilator lint_on UNUSEDSIGNAL */

    // forwarding lookup from the read queue
    input logic lookup_valid,
    input eph_burst_addr_t lookup_addr,
    output logic lookup_hit,
    output logic lookup_full,
    output logic [$clog2(CFG.wq_depth)-1:0] lookup_entry,
    input logic pin_valid,
    input logic [$clog2(CFG.wq_depth)-1:0] pin_entry,
    input logic unpin_valid,
    input logic [$clog2(CFG.wq_depth)-1:0] unpin_entry,

    // write data buffer read port
    input logic wdb_read_en,
    input logic wdb_read_dfi,
    input logic [$clog2(CFG.wq_depth)-1:0] wdb_read_entry,
    output logic [LineBits-1:0] wdb_read_data,
    output logic [LineBytes-1:0] wdb_read_mask,

    // entries are freed at the DFI read, so the completion is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic wr_done_valid,
    input wr_done_t wr_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int Depth = CFG.wq_depth;
  localparam int IndexWidth = $clog2(Depth);
  localparam int TagWidth = CFG.tag_width;
  localparam int PinWidth = $clog2(CFG.ret_depth + 1);
  localparam int BufferWidth = LineBytes + LineBits;

  // entry state
  logic [Depth-1:0] occupied;
  logic [Depth-1:0] issued;
  logic [Depth-1:0] behind;
  logic [Depth-1:0] tail;
  logic [Depth-1:0] drained;
  logic [Depth-1:0] full_mask;
  logic [Depth-1:0][IndexWidth-1:0] ahead_entry;
  eph_burst_addr_t [Depth-1:0] burst_addr;
  logic [Depth-1:0][PinWidth-1:0] pins;

  // insert arbitration
  logic prefer_axi;
  logic queue_full;
  logic take_cap;
  logic take_axi;
  logic insert_valid;
  // the write-back flag matters on the ECC build only
  /* verilator lint_off UNUSEDSIGNAL */
  wq_req_t insert_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexWidth-1:0] insert_index;
  logic [Depth-1:0] insert_select;
  eph_dram_addr_t insert_dram;
  logic [Depth-1:0] insert_match;
  logic [IndexWidth-1:0] insert_ahead;

  // per-cycle events
  logic write_issue;
  logic [IndexWidth-1:0] issue_entry;
  logic [Depth-1:0] issue_now;
  logic [Depth-1:0] pin_now;
  logic [Depth-1:0] unpin_now;
  logic drain_valid;
  logic [IndexWidth-1:0] drain_entry;
  logic [Depth-1:0] drain_now;
  logic [Depth-1:0] free_now;
  logic [Depth-1:0][PinWidth-1:0] pins_next;
  logic [Depth-1:0] lookup_match;
  logic [Depth-1:0] capture_queued;
  logic [BanksPerGroup-1:0][Depth-1:0] index_match;
  // reads alone fall due
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Depth-1:0] write_due;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cap_ready = !queue_full && !(axi_valid && prefer_axi);
  assign axi_ready = !queue_full && !(cap_valid && !prefer_axi);
  assign take_cap = cap_valid && cap_ready;
  assign take_axi = axi_valid && axi_ready;
  assign insert_valid = take_cap || take_axi;
  assign insert_req = take_axi ? axi_req : cap_req;

  eph_addr_map u_addr_map (
      .addr(insert_req.addr),
      .hash(hash),
      .dram_addr(insert_dram)
  );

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
      .capture(ent_capture),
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
      .capture_old(ent_capture_old),
      .due(write_due),
      .age(ent_age)
  );

  // The DFI read of an entry frees it one cycle later. The read address comes straight from the
  // data path's burst FIFO, and registering it keeps that FIFO's read out of the free logic and
  // the age matrix, which fans out to every entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain_entry <= '0;
    end else begin
      drain_valid <= wdb_read_en && wdb_read_dfi;
      drain_entry <= wdb_read_entry;
    end
  end

  // per-entry decodes
  assign write_issue = col_issue_valid && col_issue.write;
  assign issue_entry = col_issue.entry[IndexWidth-1:0];

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      issue_now[i] = write_issue && (issue_entry == i[IndexWidth-1:0]);
      pin_now[i]   = pin_valid && (pin_entry == i[IndexWidth-1:0]);
      unpin_now[i] = unpin_valid && (unpin_entry == i[IndexWidth-1:0]);
      drain_now[i] = drain_valid && (drain_entry == i[IndexWidth-1:0]);
      pins_next[i] = pins[i] + PinWidth'(pin_now[i]) - PinWidth'(unpin_now[i]);
      free_now[i]  = occupied[i] && (drained[i] || drain_now[i]) && (pins_next[i] == '0);
    end
  end

  // same-address match against the youngest unissued write of each address;
  // one issuing in this cycle no longer holds the new write back
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      insert_match[i] = occupied[i] && !issued[i] && tail[i] && !issue_now[i] &&
          (burst_addr[i] == insert_req.addr);
      lookup_match[i] = occupied[i] && !issued[i] && tail[i] && (burst_addr[i] == lookup_addr);
    end
  end

  always_comb begin
    insert_ahead = '0;
    lookup_entry = '0;
    for (int i = 0; i < Depth; i++) begin
      insert_ahead |= insert_match[i] ? i[IndexWidth-1:0] : '0;
      lookup_entry |= lookup_match[i] ? i[IndexWidth-1:0] : '0;
    end
  end

  assign lookup_hit  = lookup_valid && (|lookup_match);
  assign lookup_full = lookup_valid && (|(lookup_match & full_mask));

  // entry control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
      issued <= '0;
      behind <= '0;
      tail <= '0;
      drained <= '0;
      full_mask <= '0;
      ahead_entry <= '0;
      burst_addr <= '0;
      ent_addr <= '0;
      ent_capture <= '0;
      ent_tag <= '0;
      pins <= '0;
      prefer_axi <= 1'b0;
    end else begin
      if (insert_valid) begin
        prefer_axi <= take_cap;
      end

      for (int i = 0; i < Depth; i++) begin
        pins[i] <= pins_next[i];

        if (issue_now[i]) begin
          issued[i] <= 1'b1;
        end

        if (behind[i] && write_issue && (issue_entry == ahead_entry[i])) begin
          behind[i] <= 1'b0;
        end

        if (insert_match[i] && insert_valid) begin
          tail[i] <= 1'b0;
        end

        if (drain_now[i]) begin
          drained[i] <= 1'b1;
        end

        if (free_now[i]) begin
          occupied[i] <= 1'b0;
        end

        if (insert_valid && insert_select[i]) begin
          occupied[i] <= 1'b1;
          issued[i] <= 1'b0;
          behind[i] <= |insert_match;
          tail[i] <= 1'b1;
          drained[i] <= 1'b0;
          full_mask[i] <= &insert_req.mask;
          ahead_entry[i] <= insert_ahead;
          burst_addr[i] <= insert_req.addr;
          ent_addr[i] <= insert_dram;
          ent_capture[i] <= insert_req.capture;
          ent_tag[i] <= TagWidth'(insert_req.tag);
        end
      end
    end
  end

  // a write held behind another is neither urgent nor old
  assign ent_pending = occupied & ~issued & ~behind;

  // bank indices with a capture write still to issue
  assign capture_queued = occupied & ~issued & ent_capture;

  always_comb begin
    for (int index = 0; index < BanksPerGroup; index++) begin
      for (int i = 0; i < Depth; i++) begin
        index_match[index][i] = (ent_addr[i].bank == BankIndexBits'(index));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_index_busy <= '0;
    end else begin
      for (int index = 0; index < BanksPerGroup; index++) begin
        capture_index_busy[index] <= |(capture_queued & index_match[index]);
      end
    end
  end

  // unissued writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + ($clog2(Depth) + 1)'(insert_valid) - ($clog2(Depth) + 1)'(write_issue);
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

  // write data buffer, line and byte enables side by side
  logic [BufferWidth-1:0] buffer_read_line;

  eph_ram_1r1w #(
      .Depth(Depth),
      .Width(BufferWidth)
  ) u_write_buffer (
      .clk(clk),
      .write_en(insert_valid),
      .write_addr(insert_index),
      .write_data({insert_req.mask, insert_req.data}),
      .read_en(wdb_read_en),
      .read_addr(wdb_read_entry),
      .read_data(buffer_read_line)
  );

  assign wdb_read_data = buffer_read_line[LineBits-1:0];
  assign wdb_read_mask = buffer_read_line[LineBits+:LineBytes];

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [Depth-1:0] issue_same_older;
  logic [Depth-1:0] behind_stale;

  logic [Depth-1:0] capture_tag_taken;

  // an unissued capture write's tag is unique, because the tag window is wider than the queue
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      capture_tag_taken[i] = capture_queued[i] && (ent_tag[i] == TagWidth'(cap_req.tag));
    end
  end

  // a held write must wait on a live, unissued write
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      behind_stale[i] = occupied[i] && behind[i] &&
          (!occupied[ahead_entry[i]] || issued[ahead_entry[i]]);
    end
  end

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      issue_same_older[j] = occupied[j] && !issued[j] && ent_older[issue_entry][j] &&
          (burst_addr[j] == burst_addr[issue_entry]);
    end
  end

  eph_wq_no_insert_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) insert_valid |-> !queue_full);
  eph_wq_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(take_cap && take_axi));
  eph_wq_insert_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) insert_valid |-> !occupied[insert_index]);
  eph_wq_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_issue |-> (occupied[issue_entry] && !issued[issue_entry] && !behind[issue_entry]));
  eph_wq_same_address_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_issue |-> (issue_same_older == '0));
  eph_wq_behind_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) behind_stale == '0);
  eph_wq_pin_unissued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pin_valid |-> (occupied[pin_entry] && !drained[pin_entry]));
  eph_wq_pin_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pin_valid && !unpin_now[pin_entry]) |-> (pins[pin_entry] != '1));
  eph_wq_unpin_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      unpin_valid |-> (occupied[unpin_entry] && (pins[unpin_entry] != '0)));
  eph_wq_drain_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (wdb_read_en && wdb_read_dfi) |-> (occupied[wdb_read_entry] && issued[wdb_read_entry] &&
                                         !drained[wdb_read_entry] &&
                                         !(drain_valid && drain_entry == wdb_read_entry)));
  eph_wq_read_occupied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wdb_read_en |-> occupied[wdb_read_entry]);
  eph_wq_lookup_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(lookup_match));
  eph_wq_insert_match_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(insert_match));
  eph_wq_cap_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (cap_valid && !cap_ready) |=> (cap_valid && $stable(cap_req)));
  eph_wq_axi_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (axi_valid && !axi_ready) |=> (axi_valid && $stable(axi_req)));
  eph_wq_capture_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_cap |-> (capture_tag_taken == '0));
  eph_wq_capture_busy_index :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (capture_queued != '0) |=> capture_index_busy != '0);
  eph_wq_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= ($clog2(Depth) + 1)'(Depth));
`endif

endmodule

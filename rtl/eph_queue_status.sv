module eph_queue_status
  import eph_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned AgeWidth = 12,
    // the top entries are filled by their owner through occupied, never by the insert pick
    parameter int unsigned Reserved = 0
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // only the age limits are used here
    input eph_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */

    // entries, as the owning queue keeps them
    input logic [Depth-1:0] occupied,
    input logic [Depth-1:0] waiting,
    input logic [Depth-1:0] capture,
    /* verilator lint_off UNUSEDSIGNAL */
    // the column does not decide a row hit
    input eph_dram_addr_t [Depth-1:0] addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // insert
    output logic [$clog2(Depth)-1:0] insert_index,
    output logic [Depth-1:0] insert_select,
    output logic full,
    input logic insert_valid,
    input eph_dram_addr_t insert_addr,

    // bank state
    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0][RowBits-1:0] bank_row,
    input logic bank_evt_valid,
    input eph_bank_evt_t bank_evt,

    output logic [Depth-1:0] row_hit,
    output logic [Depth-1:0] urgent,
    output logic [Depth-1:0] capture_old,
    output logic [Depth-1:0] due,
    output logic [Depth-1:0][AgeWidth-1:0] age
);

  localparam int IndexWidth = $clog2(Depth);
  localparam int PickDepth = Depth - Reserved;

  logic [PickDepth-1:0] pick_occupied;
  logic [PickDepth-1:0] pick_select;
  logic [Depth-1:0] insert_here;
  logic [Depth-1:0] evt_match;
  logic [Depth-1:0] evt_row_hit;
  logic insert_row_hit;

  assign pick_occupied = occupied[PickDepth-1:0];
  assign full = &pick_occupied;

  // lowest free entry, one-hot for the entry enables and encoded for the RAM and age matrix
  assign pick_select = ~pick_occupied & (pick_occupied + 1'b1);
  assign insert_select = Depth'(pick_select);

  always_comb begin
    insert_index = '0;
    for (int i = PickDepth - 1; i >= 0; i--) begin
      if (!pick_occupied[i]) begin
        insert_index = i[IndexWidth-1:0];
      end
    end
  end

  assign insert_here = insert_valid ? insert_select : '0;

  // row hits: this cycle's ACT or PRE updates every entry of its bank, and an insert sees it too
  eph_insert_row_hit u_insert_row_hit (
      .dram_addr(insert_addr),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .bank_evt_valid(bank_evt_valid),
      .bank_evt(bank_evt),
      .row_hit(insert_row_hit)
  );

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      evt_match[i] = bank_evt_valid &&
          (bank_evt.all || (bank_evt.bank == eph_bank_id(addr[i].bg, addr[i].bank)));
      evt_row_hit[i] = bank_evt.act && (bank_evt.row == addr[i].row);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_hit <= '0;
      age <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (insert_here[i] || (i >= PickDepth && !occupied[i])) begin
          // a free reserved entry tracks the insert port, so it is ready in the cycle its owner fills it
          row_hit[i] <= insert_row_hit;
          age[i] <= '0;
        end else begin
          if (evt_match[i]) begin
            row_hit[i] <= evt_row_hit[i];
          end
          if (occupied[i] && (age[i] != '1)) begin
            age[i] <= age[i] + 1'b1;
          end
        end
      end
    end
  end

  // Flags are one cycle behind the counters, and only a waiting entry carries them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent <= '0;
      capture_old <= '0;
      due <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        urgent[i] <= waiting[i] && (32'(age[i]) >= 32'(policy.age_cap));
        capture_old[i] <= waiting[i] && capture[i] && (32'(age[i]) >= 32'(policy.capture_age_cap));
        due[i] <= waiting[i] && (32'(age[i]) >= 32'(policy.batch_time));
      end
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [Depth-1:0] capture_due;
  logic [Depth-1:0] age_zero;
  logic [Depth-1:0] entry_start;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      capture_due[i] = waiting[i] && capture[i] && (32'(age[i]) >= 32'(policy.capture_age_cap));
      age_zero[i] = age[i] == '0;
      entry_start[i] = insert_here[i] || (i >= PickDepth && !occupied[i]);
    end
  end

  // the scheduler's order across the queues takes an occupied entry with a zero age as new
  eph_status_age_zero_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ##1 (occupied & age_zero & ~$past(
      entry_start
  )) == '0);

  eph_status_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) insert_valid |-> !full);
  eph_status_insert_lowest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !full |-> (!occupied[insert_index] &&
                 ((occupied & ((Depth'(1) << insert_index) - 1'b1)) ==
                  ((Depth'(1) << insert_index) - 1'b1))));
  eph_status_select_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !full |-> (insert_select == (Depth'(1) << insert_index)));
  eph_status_capture_old :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ##1 (capture_old & $past(
      capture_due
  )) == $past(
      capture_due
  ));
  eph_status_waiting_occupied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (waiting & ~occupied) == '0);
  eph_status_flags_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ((urgent | capture_old | due) & ~$past(
      waiting
  )) == '0);
  eph_status_insert_age :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) insert_valid |=> (age[$past(
      insert_index
  )] == '0));
  eph_status_insert_row_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      insert_valid |=> (row_hit[$past(
      insert_index
  )] == $past(
      insert_row_hit
  )));
`endif

endmodule

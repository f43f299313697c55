module eph_slot_place
  import eph_pkg::*;
(
    input logic block_first,

    input logic col_valid,
    input logic [DfiPhases-1:0] col_legal,

    input logic row_valid,
    input logic row_two_clock,
    input logic row_meets_col,
    input logic [DfiPhases-1:0] row_legal,

    output logic col_ok,
    output logic [1:0] col_slot,
    output logic row_ok,
    output logic [1:0] row_slot,
    output logic block_next
);

  logic [DfiPhases-1:0] col_free;
  logic [DfiPhases-1:0] col_taken;
  logic [DfiPhases-1:0] row_free;

  // column first, earliest legal slot
  always_comb begin
    col_free = col_legal;
    if (block_first) col_free[0] = 1'b0;
    col_ok   = col_valid && (col_free != '0);
    col_slot = '0;
    for (int slot = DfiPhases - 1; slot >= 0; slot--) begin
      if (col_free[slot]) col_slot = 2'(slot);
    end
  end

  // slots held by the column command and its second clock
  always_comb begin
    col_taken = '0;
    if (col_ok) begin
      col_taken[col_slot] = 1'b1;
      if (col_slot != 2'd3) col_taken[col_slot+2'd1] = 1'b1;
    end
  end

  // row command in the earliest slot that stays clear of the column command
  always_comb begin
    row_free = row_legal & ~col_taken;
    if (block_first) row_free[0] = 1'b0;
    if (row_two_clock) begin
      for (int slot = 0; slot < DfiPhases - 1; slot++) begin
        if (col_taken[slot+1]) row_free[slot] = 1'b0;
      end
    end
    row_ok   = row_valid && !row_meets_col && (row_free != '0);
    row_slot = '0;
    for (int slot = DfiPhases - 1; slot >= 0; slot--) begin
      if (row_free[slot]) row_slot = 2'(slot);
    end
  end

  // a two-clock command in slot 3 takes slot 0 of the next cycle
  assign block_next = (col_ok && col_slot == 2'd3) || (row_ok && row_two_clock && row_slot == 2'd3);

endmodule

module eph_slot_place
  import eph_pkg::*;
(
    input logic block_first,

    input logic col_valid,
    input logic [DfiPhases-1:0] col_legal,

    input logic row_valid,
    input logic row_first,
    input logic row_two_clock,
    input logic row_meets_col,
    input logic [DfiPhases-1:0] row_legal,

    output logic col_ok,
    output logic [1:0] col_slot,
    output logic row_ok,
    output logic [1:0] row_slot,
    output logic block_next
);

  typedef logic [DfiPhases-1:0] slots_t;

  function automatic logic [1:0] earliest(input slots_t free);
    earliest = '0;
    for (int slot = DfiPhases - 1; slot >= 0; slot--) begin
      if (free[slot]) earliest = 2'(slot);
    end
  endfunction

  // slots held by a placed command and, for a two-clock one, its second clock
  function automatic slots_t taken(input logic placed, input logic [1:0] slot,
                                   input logic two_clock);
    taken = '0;
    if (placed) begin
      taken[slot] = 1'b1;
      if (two_clock && slot != 2'd3) taken[slot+2'd1] = 1'b1;
    end
  endfunction

  // slots of a two-clock command that stay clear of the other command
  function automatic slots_t clear_of(input slots_t legal, input logic first_blocked,
                                      input slots_t held, input logic two_clock);
    clear_of = legal & ~held;
    if (first_blocked) clear_of[0] = 1'b0;
    if (two_clock) begin
      for (int slot = 0; slot < DfiPhases - 1; slot++) begin
        if (held[slot+1]) clear_of[slot] = 1'b0;
      end
    end
  endfunction

  // Both orders are placed side by side and row_first picks one, so the placement path grows by
  // one 2:1 mux only.

  // column first
  slots_t col_free;
  slots_t row_free;
  logic col_first_ok;
  logic [1:0] col_first_slot;
  logic row_after_ok;
  logic [1:0] row_after_slot;

  assign col_free = clear_of(col_legal, block_first, '0, 1'b1);
  assign col_first_ok = col_valid && (col_free != '0);
  assign col_first_slot = earliest(col_free);

  assign row_free = clear_of(row_legal, block_first, taken(col_first_ok, col_first_slot, 1'b1),
                       row_two_clock);
  assign row_after_ok = row_valid && !row_meets_col && (row_free != '0);
  assign row_after_slot = earliest(row_free);

  // Row first. A column command that meets the placed row command is dropped, and with no row
  // command placed the column command takes the same slot as in the other order.
  slots_t row_own_free;
  slots_t col_after_free;
  logic row_first_ok;
  logic [1:0] row_first_slot;
  logic col_after_ok;
  logic [1:0] col_after_slot;

  assign row_own_free = clear_of(row_legal, block_first, '0, row_two_clock);
  assign row_first_ok = row_valid && (row_own_free != '0);
  assign row_first_slot = earliest(row_own_free);

  assign col_after_free = clear_of(col_legal, block_first,
                                   taken(row_first_ok, row_first_slot, row_two_clock), 1'b1);
  assign col_after_ok = col_valid && !(row_first_ok && row_meets_col) && (col_after_free != '0);
  assign col_after_slot = earliest(col_after_free);

  // order select
  assign col_ok = row_first ? col_after_ok : col_first_ok;
  assign col_slot = row_first ? col_after_slot : col_first_slot;
  assign row_ok = row_first ? row_first_ok : row_after_ok;
  assign row_slot = row_first ? row_first_slot : row_after_slot;

  // a two-clock command in slot 3 takes slot 0 of the next cycle
  assign block_next = (col_ok && col_slot == 2'd3) || (row_ok && row_two_clock && row_slot == 2'd3);

endmodule

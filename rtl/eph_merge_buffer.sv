module eph_merge_buffer
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgEcc
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // decoded line from the read data path
    input logic fill_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the correctable flags go to the scrub, not into a slot
    input eph_merge_fill_t fill,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [eph_merge_slots(CFG)-1:0] filled,
    input logic [eph_merge_slots(CFG)-1:0] release_slot,

    // registered read for the write data path
    input logic read_en,
    input logic [$clog2(eph_merge_slots(CFG))-1:0] read_slot,
    output logic [LineBits-1:0] read_data,
    output logic [LineBeats-1:0] read_uncorrectable
);

  localparam int Slots = eph_merge_slots(CFG);
  localparam int SlotWidth = $clog2(Slots);

  logic [Slots-1:0][LineBits-1:0] slot_data;
  logic [Slots-1:0][LineBeats-1:0] slot_uncorrectable;
  logic [SlotWidth-1:0] fill_slot;

  assign fill_slot = fill.slot[SlotWidth-1:0];

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
      slot_uncorrectable <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (release_slot[slot]) begin
          filled[slot] <= 1'b0;
        end
        if (fill_valid && (fill_slot == SlotWidth'(slot))) begin
          filled[slot] <= 1'b1;
          slot_uncorrectable[slot] <= fill.uncorrectable;
        end
      end
    end
  end

  // slot data holds data only
  always_ff @(posedge clk) begin
    if (fill_valid) begin
      slot_data[fill_slot] <= fill.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_uncorrectable <= '0;
    end else if (read_en) begin
      read_uncorrectable <= slot_uncorrectable[read_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data <= slot_data[read_slot];
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  eph_merge_fill_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid |-> (int'(fill.slot) < Slots) && !filled[fill_slot]);
  eph_merge_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_en |-> (int'(read_slot) < Slots) && filled[read_slot]);
  eph_merge_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (release_slot & ~filled) == '0);
`endif

endmodule

module eph_sched_select
  import eph_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter bit UseGroupMask = 1'b0
) (
    input logic [Depth-1:0] cand,
    input logic [Depth-1:0][1:0] cand_class,
    input logic [Depth-1:0][Depth-1:0] older,
    input eph_dram_addr_t [Depth-1:0] addr,
    input logic [Depth-1:0] entry_busy,
    input logic [NumBanks-1:0] bank_busy,
    input logic [BankGroups-1:0] group_busy,
    input logic [NumBanks-1:0] bank_open,
    input logic all_busy,
    input logic act_busy,

    output logic pick_valid,
    output logic [Depth-1:0] pick,
    output logic [1:0] pick_class
);

  logic [Depth-1:0] open_cand;
  logic [Depth-1:0] top_cand;
  logic [3:1] class_present;

  // in-flight masks
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      logic [BankBits-1:0] bank;
      bank = eph_bank_id(addr[entry].bg, addr[entry].bank);
      open_cand[entry] = cand[entry] && !all_busy && !entry_busy[entry] && !bank_busy[bank] &&
          !(UseGroupMask && group_busy[addr[entry].bg]) && !(act_busy && !bank_open[bank]);
    end
  end

  // highest class present
  always_comb begin
    class_present = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (open_cand[entry] && cand_class[entry] != 2'd0) class_present[cand_class[entry]] = 1'b1;
    end
    pick_class = class_present[3] ? 2'd3 : class_present[2] ? 2'd2 : class_present[1] ? 2'd1 : 2'd0;
    for (int entry = 0; entry < Depth; entry++) begin
      top_cand[entry] = open_cand[entry] && cand_class[entry] == pick_class;
    end
  end

  // age matrix: an entry wins when no older candidate remains
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      pick[entry] = top_cand[entry] && ((top_cand & older[entry]) == '0);
    end
    pick_valid = |top_cand;
  end

endmodule

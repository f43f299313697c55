module eph_sched_oldest
  import eph_pkg::*;
#(
    parameter int unsigned Depth = 64,
    localparam int unsigned IndexWidth = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic [Depth-1:0] pending,
    input logic [Depth-1:0] urgent,
    input logic [Depth-1:0][Depth-1:0] older,
    // the column does not decide the owner
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_dram_addr_t [Depth-1:0] addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // the oldest urgent entry of the previous cycle, if it is still urgent
    output logic valid,
    output logic [Depth-1:0] select,
    output logic [IndexWidth-1:0] entry,
    output logic [BankBits-1:0] entry_bank,
    output logic [RowBits-1:0] entry_row
);

  logic [Depth-1:0] waiting;
  logic [Depth-1:0] oldest;
  logic [Depth-1:0] live;

  // Search only urgent entries that are still pending. The urgent flag drops a cycle after
  // pending does, so a request that has just issued would otherwise be found once more, and
  // the search would come up empty for a cycle and hand its owner to the other queue.
  assign waiting = urgent & pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest <= '0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        oldest[index] <= waiting[index] && (older[index] & waiting) == '0;
      end
    end
  end

  // a freed entry loses its urgent flag, and a new one in its place is not urgent yet
  always_comb begin
    live = oldest & urgent;
    valid = live != '0;
    select = live;
    entry = '0;
    entry_bank = '0;
    entry_row = '0;
    for (int index = 0; index < Depth; index++) begin
      if (live[index]) begin
        entry |= IndexWidth'(index);
        entry_bank |= eph_bank_id(addr[index].bg, addr[index].bank);
        entry_row |= addr[index].row;
      end
    end
  end

endmodule

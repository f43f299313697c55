module eph_insert_row_hit
  import eph_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // the column does not decide a row hit
    input  eph_dram_addr_t                             dram_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [NumBanks-1:0]              bank_open,
    input  logic           [NumBanks-1:0][RowBits-1:0] bank_row,
    input  logic                                       bank_evt_valid,
    input  eph_bank_evt_t                              bank_evt,
    output logic                                       row_hit
);

  logic [NumBanks-1:0] open_match;
  logic [BankBits-1:0] bank_id;
  logic evt_here;

  // compare the row against every bank in parallel with the hash, then select
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      open_match[bank] = bank_open[bank] && (bank_row[bank] == dram_addr.row);
    end
  end

  assign bank_id = eph_bank_id(dram_addr.bg, dram_addr.bank);
  assign evt_here = bank_evt_valid && (bank_evt.all || (bank_evt.bank == bank_id));

  // this cycle's ACT or PRE wins over the table, which shows the state before it
  assign row_hit = evt_here ? (bank_evt.act && (bank_evt.row == dram_addr.row)) : open_match[bank_id];

endmodule

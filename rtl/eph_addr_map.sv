module eph_addr_map
  import eph_pkg::*;
(
    input  eph_burst_addr_t addr,
    input  eph_hash_t       hash,
    output eph_dram_addr_t  dram_addr
);

  localparam int ColLsb = BankGroupBits;
  localparam int BankLsb = ColLsb + ColBits;
  localparam int RowLsb = BankLsb + BankIndexBits;

  logic [RowBits-1:0] row;
  logic [BankGroupBits-1:0] bg_flip;
  logic [BankIndexBits-1:0] bank_flip;

  assign row = addr[RowLsb+:RowBits];

  // row parity per hashed bit
  assign bg_flip[0] = ^(row & hash.bg0);
  assign bg_flip[1] = ^(row & hash.bg1);
  assign bg_flip[2] = ^(row & hash.bg2);
  assign bank_flip[0] = ^(row & hash.ba0);
  assign bank_flip[1] = ^(row & hash.ba1);

  always_comb begin
    dram_addr.row  = row;
    dram_addr.bank = addr[BankLsb+:BankIndexBits] ^ bank_flip;
    dram_addr.col  = addr[ColLsb+:ColBits];
    dram_addr.bg   = addr[0+:BankGroupBits] ^ bg_flip;
  end

endmodule

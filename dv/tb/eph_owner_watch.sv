module eph_owner_watch
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int WqDepth = CFG.wq_depth,
    localparam int RqDepth = eph_rq_entries(CFG)
) (
    input logic clk,
    input logic rst_n,
    input logic owner_valid,
    input logic owner_read,
    input logic [EntryBits-1:0] owner_entry,
    input eph_dram_addr_t [WqDepth-1:0] wq_addr,
    input eph_dram_addr_t [RqDepth-1:0] rq_addr,
    // only the command, queue and bank of the row pick are read
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_row_pick_t s3_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic engine_row_valid,
    input logic retiming,
    input logic [DfiPhases-1:0] row_legal,
    input logic block_first,
    input logic row_ok
);

  longint cycle;
  /* verilator lint_off UNUSEDSIGNAL */
  eph_dram_addr_t owner_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BankBits-1:0] owner_bank;
  logic owner_row;
  logic [DfiPhases-1:0] free_slots;

  always_comb begin
    owner_addr = owner_read ? rq_addr[owner_entry[$clog2(RqDepth)-1:0]] :
        wq_addr[owner_entry[$clog2(WqDepth)-1:0]];
    owner_bank = eph_bank_id(owner_addr.bg, owner_addr.bank);
    owner_row = owner_valid && s3_row.valid && s3_row.src == SrcQueue &&
        s3_row.cmd inside {CmdAct, CmdPre} && s3_row.write == !owner_read &&
        s3_row.bank == owner_bank;
    free_slots = row_legal;
    if (block_first) free_slots[0] = 1'b0;
  end

  // The urgent owner's PRE or ACT goes ahead of the column command of its cycle, so once the
  // engine takes the offer and has a slot for it that the last cycle's second clock leaves free,
  // it is placed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (owner_row && engine_row_valid && !retiming && free_slots != '0 && !row_ok)
        $error("cycle %0d: urgent owner's %s to bank %0d (group %0d, bank %0d) not placed, %s %b",
               cycle, s3_row.cmd.name(), s3_row.bank, s3_row.bank[BankGroupBits-1:0],
               s3_row.bank[BankBits-1:BankGroupBits], "legal slots", free_slots);
    end
  end

endmodule

bind eph_scheduler eph_owner_watch #(
    .CFG(CFG)
) u_owner_watch (
    .clk(clk),
    .rst_n(rst_n),
    .owner_valid(owner_valid),
    .owner_read(owner_read),
    .owner_entry(owner_entry),
    .wq_addr(wq_addr),
    .rq_addr(rq_addr),
    .s3_row(s3_row),
    .engine_row_valid(engine_row_valid),
    .retiming(engine_retiming),
    .row_legal(u_timing_engine.row_legal),
    .block_first(u_timing_engine.block_first),
    .row_ok(row_ok)
);

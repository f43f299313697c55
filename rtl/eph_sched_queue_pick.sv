module eph_sched_queue_pick
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter bit Write = 1'b1,
    localparam int unsigned IndexWidth = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    // ready stage registers
    input logic [Depth-1:0] col,
    input logic [Depth-1:0][1:0] col_class,
    input logic [Depth-1:0] row,
    input logic [Depth-1:0][1:0] row_class,

    // queue state
    input eph_dram_addr_t [Depth-1:0] addr,
    input logic [Depth-1:0][Depth-1:0] older,
    input logic [NumBanks-1:0] bank_open,

    // commands in flight, from select 2's choice, select 3 and the DFI outputs
    // the masks need only the commands' entries and banks
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_col_pick_t col_choice,
    input eph_row_pick_t row_choice,
    input eph_col_pick_t s3_col,
    input eph_row_pick_t s3_row,
    input eph_col_pick_t dfi_col,
    input eph_row_pick_t dfi_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic group_long,
    // the urgent owner's entry, if it is in this queue
    input logic [Depth-1:0] owner,

    // select 2
    output eph_col_pick_t col_next,
    output eph_row_pick_t row_next,
    output logic row_owner
);

  logic [Depth-1:0] col_mask;
  logic [Depth-1:0] row_mask;
  logic col_valid;
  logic [Depth-1:0] col_pick;
  logic [1:0] col_pick_class;
  logic row_valid;
  logic [Depth-1:0] row_pick;
  logic [1:0] row_pick_class;
  logic [Depth-1:0] act;

  // select 1
  eph_sched_select #(
      .Depth(Depth),
      .ClassBits(2)
  ) u_col (
      .clk(clk),
      .rst_n(rst_n),
      .cand(col),
      .cand_class(col_class),
      .mask(col_mask),
      .older(older),
      .pick_valid(col_valid),
      .pick(col_pick),
      .pick_class(col_pick_class)
  );

  eph_sched_select #(
      .Depth(Depth),
      .ClassBits(2)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .cand(row),
      .cand_class(row_class),
      .mask(row_mask),
      .older(older),
      .pick_valid(row_valid),
      .pick(row_pick),
      .pick_class(row_pick_class)
  );

  // the row commands of select 2 act on the bank state their candidates saw
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act <= '0;
    end else begin
      for (int entry = 0; entry < Depth; entry++) begin
        act[entry] <= !bank_open[eph_bank_id(addr[entry].bg, addr[entry].bank)];
      end
    end
  end

  // select 2: fields of the picks
  always_comb begin
    eph_dram_addr_t col_addr;
    eph_dram_addr_t row_addr;
    logic [EntryBits-1:0] col_entry;
    logic row_act;
    col_addr  = '0;
    row_addr  = '0;
    col_entry = '0;
    row_act   = 1'b0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (col_pick[entry]) begin
        col_addr |= addr[entry];
        col_entry |= EntryBits'(entry);
      end
      if (row_pick[entry]) begin
        row_addr |= addr[entry];
        row_act |= act[entry];
      end
    end
    col_next = '{
        valid: col_valid,
        write: Write,
        urgent: col_pick_class == ClassUrgent,
        entry: col_entry,
        bank: eph_bank_id(col_addr.bg, col_addr.bank),
        row: col_addr.row,
        col: col_addr.col
    };
    row_owner = (row_pick & owner) != '0;
    row_next = '{
        valid: row_valid,
        src: SrcQueue,
        cls: row_pick_class,
        write: Write,
        cmd: row_act ? CmdAct : CmdPre,
        bank: eph_bank_id(row_addr.bg, row_addr.bank),
        row: row_addr.row
    };
  end

  // in-flight masks for the next select 1
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic owns(input eph_col_pick_t pick, input logic [IndexWidth-1:0] entry);
    return pick.valid && pick.write == Write && pick.entry[IndexWidth-1:0] == entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_mask <= '0;
      row_mask <= '0;
    end else begin
      for (int entry = 0; entry < Depth; entry++) begin
        logic [BankBits-1:0] bank;
        logic own;
        logic row_meet;
        logic col_meet;
        logic group_meet;
        bank = eph_bank_id(addr[entry].bg, addr[entry].bank);
        own = owns(col_choice, IndexWidth'(entry)) || owns(s3_col, IndexWidth'(entry)) ||
            owns(dfi_col, IndexWidth'(entry));
        row_meet = eph_cmd_meets(bank, row_choice.valid, row_choice.cmd, row_choice.bank) ||
            eph_cmd_meets(bank, s3_row.valid, s3_row.cmd, s3_row.bank) ||
            eph_cmd_meets(bank, dfi_row.valid, dfi_row.cmd, dfi_row.bank);
        col_meet = (col_choice.valid && col_choice.bank == bank) ||
            (s3_col.valid && s3_col.bank == bank) || (dfi_col.valid && dfi_col.bank == bank);
        group_meet = (col_choice.valid && col_choice.bank[BankGroupBits-1:0] == addr[entry].bg) ||
            (s3_col.valid && group_long && s3_col.bank[BankGroupBits-1:0] == addr[entry].bg);
        col_mask[entry] <= own || row_meet || group_meet;
        row_mask[entry] <= own || row_meet || col_meet;
      end
    end
  end

endmodule

module eph_sched_issue
  import eph_pkg::*;
  import eph_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic pwr_hold,

    input eph_col_pick_t s3_col,
    input eph_row_pick_t s3_row,

    input logic ref_valid,
    input eph_ref_req_t ref_req,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_urgent_index,
    input logic pwr_valid,
    input eph_cmd_e pwr_cmd,

    // bank changes played from the init table
    input logic init_evt_valid,
    input eph_bank_evt_t init_evt,

    // timing engine
    output logic engine_col_valid,
    output logic engine_col_write,
    output logic [BankBits-1:0] engine_col_bank,
    output logic engine_row_valid,
    output eph_cmd_e engine_row_cmd,
    output logic [BankBits-1:0] engine_row_bank,
    input logic col_ok,
    input logic [1:0] col_slot,
    input logic row_ok,
    input logic [1:0] row_slot,

    output logic [NumBanks-1:0] bank_open,
    output logic [NumBanks-1:0][RowBits-1:0] bank_row,
    output logic bank_evt_valid,
    output eph_bank_evt_t bank_evt,
    output logic col_issue_valid,
    output eph_col_issue_t col_issue,
    output logic ref_done_valid,
    output eph_ref_req_t ref_done,
    output logic pwr_done,
    output logic quiet,
    output eph_dfi_cmd_t [DfiPhases-1:0] dfi_cmd,
    output eph_sched_evt_t evt,

    // the commands on the DFI outputs, for the in-flight masks
    output eph_col_pick_t dfi_col,
    output eph_row_pick_t dfi_row
);

  logic [NumBanks-1:0] live_open;
  logic [NumBanks-1:0][RowBits-1:0] live_row;
  eph_sched_evt_t col_class;
  logic row_state_ok;
  logic col_state_ok;
  logic issue_evt_valid;
  eph_bank_evt_t issue_evt;

  // the bank state including the command now on the DFI
  always_comb begin
    logic [BankIndexBits-1:0] row_index;
    row_index = s3_row.bank[BankBits-1:BankGroupBits];
    unique case (s3_row.cmd)
      CmdAct: row_state_ok = !live_open[s3_row.bank] && !ref_pending_index[row_index];
      CmdPre: begin
        row_state_ok = live_open[s3_row.bank] &&
            (s3_row.src != SrcQueue || live_row[s3_row.bank] != s3_row.row);
      end
      CmdPreab: row_state_ok = live_open != '0;
      CmdRefab: row_state_ok = live_open == '0 && ref_valid && ref_req.all;
      CmdRefsb: begin
        row_state_ok = live_open[row_index*BankGroups+:BankGroups] == '0 && ref_valid &&
            !ref_req.all && ref_req.index == row_index;
      end
      CmdPde, CmdSre: row_state_ok = live_open == '0 && pwr_valid && pwr_cmd == s3_row.cmd;
      CmdPdx, CmdSrx: row_state_ok = pwr_valid && pwr_cmd == s3_row.cmd;
      default: row_state_ok = 1'b0;
    endcase
    // only the power request passes a power hold
    if (pwr_hold && s3_row.src != SrcPower) row_state_ok = 1'b0;
    col_state_ok = live_open[s3_col.bank] && live_row[s3_col.bank] == s3_col.row &&
        !ref_urgent_index[s3_col.bank[BankBits-1:BankGroupBits]] && !pwr_hold;
  end

  // Select 3 offers what it holds under a hold too, because select 2 passed it in a cycle
  // without one. A single free cycle between two holds then still issues its pick.
  assign engine_col_valid = s3_col.valid && col_state_ok;
  assign engine_col_write = s3_col.write;
  assign engine_col_bank  = s3_col.bank;
  assign engine_row_valid = s3_row.valid && row_state_ok;
  assign engine_row_cmd   = s3_row.cmd;
  assign engine_row_bank  = s3_row.bank;

  // the bank table takes the scheduler's own events and the init table's alike
  assign bank_evt_valid   = issue_evt_valid || init_evt_valid;
  assign bank_evt         = init_evt_valid ? init_evt : issue_evt;

  eph_bank_table u_bank_table (
      .clk(clk),
      .rst_n(rst_n),
      .evt_valid(bank_evt_valid),
      .evt(bank_evt),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .live_open(live_open),
      .live_row(live_row),
      .act_place(row_ok && s3_row.cmd == CmdAct),
      .pre_place(row_ok && s3_row.cmd == CmdPre),
      .pre_for_request(s3_row.src == SrcQueue),
      .all_place(row_ok && s3_row.cmd inside {CmdPreab, CmdRefab}),
      .row_bank(s3_row.bank),
      .col_place(col_ok),
      .col_bank(s3_col.bank),
      .col_class(col_class)
  );

  // The refresh unit may raise the urgent bit on the edge that places the refresh, so the echo
  // takes that bit from the request it answers instead of from a flop.
  logic ref_done_all;
  logic [BankIndexBits-1:0] ref_done_index;

  assign ref_done = '{all: ref_done_all, index: ref_done_index, urgent: ref_req.urgent};

  // the DFI command comes straight from these flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_cmd <= '0;
      col_issue_valid <= 1'b0;
      col_issue <= '0;
      issue_evt_valid <= 1'b0;
      issue_evt <= '0;
      ref_done_valid <= 1'b0;
      ref_done_all <= 1'b0;
      ref_done_index <= '0;
      pwr_done <= 1'b0;
      evt <= '0;
      dfi_col <= '0;
      dfi_row <= '0;
    end else begin
      for (int phase = 0; phase < DfiPhases; phase++) begin
        dfi_cmd[phase] <= '{cmd: CmdNop, default: '0};
      end
      if (col_ok) begin
        dfi_cmd[col_slot].cmd  <= s3_col.write ? CmdWr : CmdRd;
        dfi_cmd[col_slot].bg   <= s3_col.bank[BankGroupBits-1:0];
        dfi_cmd[col_slot].bank <= s3_col.bank[BankBits-1:BankGroupBits];
        dfi_cmd[col_slot].addr <= DfiAddrWidth'({s3_col.col, 4'b0});
      end
      if (row_ok) begin
        dfi_cmd[row_slot].cmd <= s3_row.cmd;
        unique case (s3_row.cmd)
          CmdAct: begin
            dfi_cmd[row_slot].bg   <= s3_row.bank[BankGroupBits-1:0];
            dfi_cmd[row_slot].bank <= s3_row.bank[BankBits-1:BankGroupBits];
            dfi_cmd[row_slot].addr <= DfiAddrWidth'(s3_row.row);
          end
          CmdPre: begin
            dfi_cmd[row_slot].bg   <= s3_row.bank[BankGroupBits-1:0];
            dfi_cmd[row_slot].bank <= s3_row.bank[BankBits-1:BankGroupBits];
          end
          CmdRefsb: dfi_cmd[row_slot].bank <= s3_row.bank[BankBits-1:BankGroupBits];
          default:  ;
        endcase
      end

      col_issue_valid <= col_ok;
      col_issue.write <= s3_col.write;
      col_issue.phase <= col_slot;
      col_issue.entry <= s3_col.entry;
      evt <= col_class;

      issue_evt_valid <= row_ok && s3_row.cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefab};
      issue_evt.act <= s3_row.cmd == CmdAct;
      issue_evt.all <= s3_row.cmd inside {CmdPreab, CmdRefab};
      issue_evt.bank <= s3_row.bank;
      issue_evt.row <= s3_row.row;

      ref_done_valid <= row_ok && s3_row.cmd inside {CmdRefsb, CmdRefab};
      if (row_ok && s3_row.cmd inside {CmdRefsb, CmdRefab}) begin
        ref_done_all   <= ref_req.all;
        ref_done_index <= ref_req.index;
      end
      pwr_done <= row_ok && eph_is_power(s3_row.cmd);

      dfi_col <= s3_col;
      dfi_col.valid <= col_ok;
      dfi_row <= s3_row;
      dfi_row.valid <= row_ok;
    end
  end

  assign quiet = hold && !s3_col.valid && !s3_row.valid && !dfi_col.valid && !dfi_row.valid;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [BankIndexBits-1:0] dfi_row_index;
  assign dfi_row_index = dfi_row.bank[BankBits-1:BankGroupBits];

  eph_sched_col_on_open_row :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dfi_col.valid |-> bank_open[dfi_col.bank] && bank_row[dfi_col.bank] == dfi_col.row);

  eph_sched_row_apart_from_col :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dfi_col.valid && dfi_row.valid |->
      !(dfi_row.cmd inside {CmdPreab, CmdRefab, CmdPde, CmdPdx, CmdSre, CmdSrx}) &&
      !(dfi_row.cmd inside {CmdAct, CmdPre} && dfi_row.bank == dfi_col.bank) &&
      !(dfi_row.cmd == CmdRefsb &&
        dfi_row_index == dfi_col.bank[BankBits-1:BankGroupBits]));

  // from the second cycle of a hold nothing is placed
  eph_sched_hold_stops_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold && $past(hold) |-> !col_ok && !row_ok);

  // what select 2 passed is offered to the engine unless the bank state makes it a bubble
  eph_sched_offer_col :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s3_col.valid && col_state_ok |-> engine_col_valid);
  eph_sched_offer_row :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s3_row.valid && row_state_ok |-> engine_row_valid);

  // once quiet, the scheduler stays quiet until the hold ends
  eph_sched_quiet_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) quiet |=> quiet || !hold);

  eph_sched_power_hold_only_power :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_hold |=> !dfi_col.valid && !(dfi_row.valid && dfi_row.src != SrcPower));

  eph_sched_ref_done_echo :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ref_done_valid |-> ref_valid && ref_done == ref_req);

  eph_sched_refresh_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dfi_row.valid && dfi_row.cmd == CmdRefsb |->
      bank_open[dfi_row_index*BankGroups+:BankGroups] == '0);

  eph_sched_power_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dfi_row.valid && dfi_row.cmd inside {CmdPde, CmdSre} |-> bank_open == '0);

  eph_sched_init_apart_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(init_evt_valid && issue_evt_valid));

  eph_sched_events_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (evt.row_hit || evt.row_miss || evt.row_conflict) == col_issue_valid &&
      $onehot0(
      {evt.row_hit, evt.row_miss, evt.row_conflict}
  ));
`endif

endmodule

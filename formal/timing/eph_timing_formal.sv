module eph_timing_formal
  import eph_pkg::*;
(
    input logic clk,
    input logic col_valid,
    input logic col_write,
    input logic [BankBits-1:0] col_bank,
    input logic row_valid,
    input logic [3:0] row_code,
    input logic [BankBits-1:0] row_bank
);

  // clocks from a command to slot 0 of the next cycle, saturating
  localparam int DistanceWidth = 6;
  typedef logic [DistanceWidth-1:0] distance_t;
  localparam distance_t Far = distance_t'(40);

  // small timing set, consistent with the LOAD_TIMING checks
  localparam eph_timing_t Small = '{
      tcl: 8'd5,
      tcwl: 8'd3,
      trcd: 8'd5,
      trp: 8'd3,
      tras: 8'd7,
      trc: 8'd10,
      trrd_s: 8'd2,
      trrd_l: 8'd3,
      tccd_s: 8'd4,
      tccd_l: 8'd6,
      tccd_l_wr: 8'd8,
      tfaw: 8'd10,
      twr: 8'd4,
      twtr_s: 8'd1,
      twtr_l: 8'd2,
      trtp: 8'd2,
      trfc: 10'd20,
      trfcsb: 10'd12,
      trefi: 16'd200,
      trefsbrd: 8'd3,
      txp: 8'd2,
      txs: 10'd24,
      tpd: 8'd2,
      tcsr: 8'd3,
      tcpded: 8'd2,
      fgr_mode: 1'b1
  };

  localparam distance_t Trcd = distance_t'(Small.trcd);
  localparam distance_t Trp = distance_t'(Small.trp);
  localparam distance_t Tras = distance_t'(Small.tras);
  localparam distance_t Trc = distance_t'(Small.trc);
  localparam distance_t Trtp = distance_t'(Small.trtp);
  localparam distance_t WriteToPre = distance_t'(Small.tcwl + BurstPhases + Small.twr);
  localparam distance_t Horizon = distance_t'(4 * DfiPhases - 1 - DfiPhases);

  logic rst_n;
  logic in_reset = 1'b1;
  always_ff @(posedge clk) in_reset <= 1'b0;
  assign rst_n = !in_reset;

  eph_cmd_e row_cmd;
  assign row_cmd = eph_cmd_e'(row_code);

  logic [NumBanks-1:0] act_look;
  logic [NumBanks-1:0] pre_look;
  logic [NumBanks-1:0] rd_look;
  logic [NumBanks-1:0] wr_look;
  logic [NumBanks-1:0] trcd_look;
  logic [BanksPerGroup-1:0] refsb_look;
  logic refab_look;
  logic preab_look;
  logic col_ok;
  logic [1:0] col_slot;
  logic row_ok;
  logic [1:0] row_slot;

  eph_timing_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing(Small),
      .act_look(act_look),
      .pre_look(pre_look),
      .rd_look(rd_look),
      .wr_look(wr_look),
      .trcd_look(trcd_look),
      .refsb_look(refsb_look),
      .refab_look(refab_look),
      .preab_look(preab_look),
      .col_valid(col_valid),
      .col_write(col_write),
      .col_bank(col_bank),
      .row_valid(row_valid),
      .row_cmd(row_cmd),
      .row_bank(row_bank),
      .col_ok(col_ok),
      .col_slot(col_slot),
      .row_ok(row_ok),
      .row_slot(row_slot)
  );

  always_comb assume (row_cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefsb, CmdRefab});

  // reference distances of each bank's last commands
  distance_t [NumBanks-1:0] since_act;
  distance_t [NumBanks-1:0] since_pre;
  distance_t [NumBanks-1:0] since_rd;
  distance_t [NumBanks-1:0] since_wr;
  distance_t col_offset;
  distance_t row_offset;
  logic act_fire;
  logic pre_fire;
  logic preab_fire;

  assign col_offset = distance_t'(col_slot);
  assign row_offset = distance_t'(row_slot);
  assign act_fire   = row_ok && row_cmd == CmdAct;
  assign pre_fire   = row_ok && row_cmd == CmdPre;
  assign preab_fire = row_ok && row_cmd == CmdPreab;

  function automatic distance_t age(input distance_t distance);
    return (distance > Far - distance_t'(DfiPhases)) ? Far : distance + distance_t'(DfiPhases);
  endfunction

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!rst_n) begin
        since_act[bank] <= Far;
        since_pre[bank] <= Far;
        since_rd[bank]  <= Far;
        since_wr[bank]  <= Far;
      end else begin
        since_act[bank] <= (act_fire && row_bank == BankBits'(bank)) ?
            distance_t'(DfiPhases) - row_offset : age(
            since_act[bank]
        );
        since_pre[bank] <= (preab_fire || (pre_fire && row_bank == BankBits'(bank))) ?
            distance_t'(DfiPhases) - row_offset : age(
            since_pre[bank]
        );
        since_rd[bank] <= (col_ok && !col_write && col_bank == BankBits'(bank)) ?
            distance_t'(DfiPhases) - col_offset : age(
            since_rd[bank]
        );
        since_wr[bank] <= (col_ok && col_write && col_bank == BankBits'(bank)) ?
            distance_t'(DfiPhases) - col_offset : age(
            since_wr[bank]
        );
      end
    end
  end

  // placed commands
  tRCD_placed :
  assert property (@(posedge clk) !rst_n || !col_ok || since_act[col_bank] + col_offset >= Trcd);
  tRP_placed :
  assert property (@(posedge clk) !rst_n || !act_fire || since_pre[row_bank] + row_offset >= Trp);
  tRC_placed :
  assert property (@(posedge clk) !rst_n || !act_fire || since_act[row_bank] + row_offset >= Trc);
  tRAS_placed :
  assert property (@(posedge clk) !rst_n || !pre_fire || since_act[row_bank] + row_offset >= Tras);
  tRTP_placed :
  assert property (@(posedge clk) !rst_n || !pre_fire || since_rd[row_bank] + row_offset >= Trtp);
  write_to_pre_placed :
  assert property (@(posedge clk)
      !rst_n || !pre_fire || since_wr[row_bank] + row_offset >= WriteToPre);

  // every bank under PREab, and readiness reported for the end of the look-ahead window
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    tRAS_preab :
    assert property (@(posedge clk) !rst_n || !preab_fire || since_act[bank] + row_offset >= Tras);
    tRTP_preab :
    assert property (@(posedge clk) !rst_n || !preab_fire || since_rd[bank] + row_offset >= Trtp);
    write_to_pre_preab :
    assert property (@(posedge clk)
        !rst_n || !preab_fire || since_wr[bank] + row_offset >= WriteToPre);
    tRCD_report :
    assert property (@(posedge clk)
        !rst_n || !(rd_look[bank] || wr_look[bank] || trcd_look[bank]) ||
        since_act[bank] + Horizon >= Trcd);
    tRP_report :
    assert property (@(posedge clk) !rst_n || !act_look[bank] || since_pre[bank] + Horizon >= Trp);
    tRC_report :
    assert property (@(posedge clk) !rst_n || !act_look[bank] || since_act[bank] + Horizon >= Trc);
    tRAS_report :
    assert property (@(posedge clk) !rst_n || !pre_look[bank] || since_act[bank] + Horizon >= Tras);
    tRTP_report :
    assert property (@(posedge clk) !rst_n || !pre_look[bank] || since_rd[bank] + Horizon >= Trtp);
    write_to_pre_report :
    assert property (@(posedge clk)
        !rst_n || !pre_look[bank] || since_wr[bank] + Horizon >= WriteToPre);
  end

endmodule

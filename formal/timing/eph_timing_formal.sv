module eph_timing_formal
  import eph_pkg::*;
#(
    parameter int unsigned LookCycles = 3
) (
    input logic clk,
    input logic flush,
    input logic long_set,
    input logic timing_new,
    input logic col_valid,
    input logic col_write,
    input logic [BankBits-1:0] col_bank,
    input logic row_valid,
    input logic row_first,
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
      fgr_mode: 1'b1,
      rank_rd_rd: 8'd9,
      rank_wr_wr: 8'd10,
      rank_rd_wr: 8'd11,
      rank_wr_rd: 8'd7,
      two_ranks: 1'b1
  };

  // A second set, longer in most fields; the working set may switch between the two at any cycle.
  // Every spacing that a flush loads stays at 21 or below in both sets, because the induction
  // starts from any state, and only those spacings outlive a flush of stale values in its second
  // cycle.
  localparam eph_timing_t Long = '{
      tcl: 8'd6,
      tcwl: 8'd4,
      trcd: 8'd7,
      trp: 8'd5,
      tras: 8'd9,
      trc: 8'd14,
      trrd_s: 8'd3,
      trrd_l: 8'd4,
      tccd_s: 8'd5,
      tccd_l: 8'd7,
      tccd_l_wr: 8'd9,
      tfaw: 8'd12,
      twr: 8'd6,
      twtr_s: 8'd2,
      twtr_l: 8'd3,
      trtp: 8'd3,
      trfc: 10'd21,
      trfcsb: 10'd14,
      trefi: 16'd200,
      trefsbrd: 8'd4,
      txp: 8'd3,
      txs: 10'd24,
      tpd: 8'd3,
      tcsr: 8'd4,
      tcpded: 8'd3,
      fgr_mode: 1'b1,
      rank_rd_rd: 8'd10,
      rank_wr_wr: 8'd11,
      rank_rd_wr: 8'd12,
      rank_wr_rd: 8'd8,
      two_ranks: 1'b1
  };

  eph_timing_t timing;
  assign timing = long_set ? Long : Small;

  // The pulse of a newly applied set is high in the first cycle of every change of the set, and
  // may also come with an unchanged set, as a LOAD_TIMING of the same values gives it.
  logic long_set_q;
  always_ff @(posedge clk) long_set_q <= long_set;
  always_comb assume (timing_new || long_set == long_set_q);

  // spacings of the working set
  distance_t trcd;
  distance_t trp;
  distance_t tras;
  distance_t trc;
  distance_t trtp;
  distance_t write_to_pre;
  distance_t trfc;
  distance_t trfcsb;
  distance_t txp;
  distance_t txs;
  distance_t tcpded;
  distance_t power_down_exit;
  distance_t self_refresh_exit;
  distance_t rank_rd_rd;
  distance_t rank_wr_wr;
  distance_t rank_rd_wr;
  distance_t rank_wr_rd;

  assign trcd = distance_t'(timing.trcd);
  assign trp = distance_t'(timing.trp);
  assign tras = distance_t'(timing.tras);
  assign trc = distance_t'(timing.trc);
  assign trtp = distance_t'(timing.trtp);
  assign write_to_pre = distance_t'(timing.tcwl + BurstPhases + timing.twr);
  assign trfc = distance_t'(timing.trfc);
  assign trfcsb = distance_t'(timing.trfcsb);
  assign txp = distance_t'(timing.txp);
  assign txs = distance_t'(timing.txs);
  assign tcpded = distance_t'(timing.tcpded);
  assign power_down_exit = distance_t'((timing.tpd > timing.tcpded) ? timing.tpd : timing.tcpded);
  assign self_refresh_exit = distance_t'((timing.tcsr > timing.tcpded) ? timing.tcsr :
                                         timing.tcpded);
  assign rank_rd_rd = distance_t'(timing.rank_rd_rd);
  assign rank_wr_wr = distance_t'(timing.rank_wr_wr);
  assign rank_rd_wr = distance_t'(timing.rank_rd_wr);
  assign rank_wr_rd = distance_t'(timing.rank_wr_rd);

  // tPPD
  localparam distance_t PreToPre = distance_t'(2);
  // from the end of the current cycle to slot 3 of the last cycle the looks cover
  localparam distance_t Horizon = distance_t'(LookCycles * DfiPhases - 1);
  // a flush stands for commands in slot 3 of the next cycle
  localparam distance_t Flushed = distance_t'(1);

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
  logic [RankIndexes-1:0] refsb_look;
  logic [MaxRanks-1:0] refab_look;
  logic [MaxRanks-1:0] preab_look;
  logic [MaxRanks-1:0] pde_look;
  logic [MaxRanks-1:0] sre_look;
  logic [MaxRanks-1:0] pdx_look;
  logic [MaxRanks-1:0] srx_look;
  logic col_ok;
  logic [1:0] col_slot;
  logic row_ok;
  logic [1:0] row_slot;

  eph_timing_engine #(
      .LookCycles(LookCycles)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .timing_new(timing_new),
      .flush(flush),
      .pde_look(pde_look),
      .sre_look(sre_look),
      .pdx_look(pdx_look),
      .srx_look(srx_look),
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
      .row_first(row_first),
      .retiming(),
      .col_ok(col_ok),
      .col_slot(col_slot),
      .row_ok(row_ok),
      .row_slot(row_slot)
  );

  always_comb
    assume (row_cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefsb, CmdRefab, CmdPde, CmdPdx, CmdSre,
                            CmdSrx});

  // reference distances of each bank's last commands
  distance_t [NumBanks-1:0] since_act;
  distance_t [NumBanks-1:0] since_pre;
  distance_t [NumBanks-1:0] since_rd;
  distance_t [NumBanks-1:0] since_wr;
  distance_t [RankIndexes-1:0] since_refsb;
  distance_t [MaxRanks-1:0] since_refab;
  distance_t [MaxRanks-1:0] since_pde;
  distance_t [MaxRanks-1:0] since_pdx;
  distance_t [MaxRanks-1:0] since_sre;
  distance_t [MaxRanks-1:0] since_srx;
  distance_t [MaxRanks-1:0] since_rank_rd;
  distance_t [MaxRanks-1:0] since_rank_wr;
  distance_t [MaxRanks-1:0] since_rank_pre;
  distance_t col_offset;
  distance_t row_offset;
  logic [RankIndexBits-1:0] row_index;
  int col_rank;
  int row_rank;
  logic act_fire;
  logic pre_fire;
  logic preab_fire;
  logic entry_fire;

  assign col_offset = distance_t'(col_slot);
  assign row_offset = distance_t'(row_slot);
  assign act_fire   = row_ok && row_cmd == CmdAct;
  assign pre_fire   = row_ok && row_cmd == CmdPre;
  assign preab_fire = row_ok && row_cmd == CmdPreab;
  assign entry_fire = row_ok && (row_cmd == CmdPde || row_cmd == CmdSre);
  assign row_index  = row_bank[BankBits-1:BankGroupBits];
  assign col_rank   = eph_rank_of(col_bank);
  assign row_rank   = eph_rank_of(row_bank);

  function automatic distance_t age(input distance_t distance);
    return (distance > Far - distance_t'(DfiPhases)) ? Far : distance + distance_t'(DfiPhases);
  endfunction

  function automatic distance_t restart(input logic fire, input distance_t offset,
                                        input distance_t distance);
    return fire ? distance_t'(DfiPhases) - offset : age(distance);
  endfunction

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!rst_n) begin
        since_act[bank] <= Far;
        since_pre[bank] <= Far;
        since_rd[bank]  <= Far;
        since_wr[bank]  <= Far;
      end else if (flush) begin
        since_act[bank] <= Flushed;
        since_pre[bank] <= Flushed;
        since_rd[bank]  <= Flushed;
        since_wr[bank]  <= Flushed;
      end else begin
        since_act[bank] <= (act_fire && row_bank == BankBits'(bank)) ?
            distance_t'(DfiPhases) - row_offset : age(
            since_act[bank]
        );
        since_pre[bank] <= ((preab_fire && row_rank == bank / RankBanks) ||
                            (pre_fire && row_bank == BankBits'(bank))) ?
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_refsb <= {RankIndexes{Far}};
      since_refab <= {MaxRanks{Far}};
      since_pde <= {MaxRanks{Far}};
      since_pdx <= {MaxRanks{Far}};
      since_sre <= {MaxRanks{Far}};
      since_srx <= {MaxRanks{Far}};
      since_rank_rd <= {MaxRanks{Far}};
      since_rank_wr <= {MaxRanks{Far}};
      since_rank_pre <= {MaxRanks{Far}};
    end else begin
      for (int index = 0; index < RankIndexes; index++) begin
        since_refsb[index] <= flush ? Flushed : restart(
            row_ok && row_cmd == CmdRefsb && row_index == RankIndexBits'(index),
            row_offset,
            since_refsb[index]
        );
      end
      for (int rank = 0; rank < MaxRanks; rank++) begin
        logic own_row;
        logic own_col;
        own_row = row_ok && row_rank == rank;
        own_col = col_ok && col_rank == rank;
        since_refab[rank] <= flush ? Flushed : restart(
            own_row && row_cmd == CmdRefab, row_offset, since_refab[rank]
        );
        since_pde[rank] <= restart(own_row && row_cmd == CmdPde, row_offset, since_pde[rank]);
        since_pdx[rank] <= restart(own_row && row_cmd == CmdPdx, row_offset, since_pdx[rank]);
        since_sre[rank] <= restart(own_row && row_cmd == CmdSre, row_offset, since_sre[rank]);
        since_srx[rank] <= restart(own_row && row_cmd == CmdSrx, row_offset, since_srx[rank]);
        since_rank_rd[rank] <= flush ? Flushed : restart(
            own_col && !col_write, col_offset, since_rank_rd[rank]
        );
        since_rank_wr[rank] <= flush ? Flushed : restart(
            own_col && col_write, col_offset, since_rank_wr[rank]
        );
        since_rank_pre[rank] <= flush ? Flushed : restart(
            own_row && (row_cmd == CmdPre || row_cmd == CmdPreab), row_offset, since_rank_pre[rank]
        );
      end
    end
  end

  // every command keeps tCPDED after PDE and SRE, tXP after PDX and tXS after SRX of its rank
  function automatic logic power_settled(input int rank, input distance_t offset);
    return since_pde[rank] + offset >= tcpded && since_sre[rank] + offset >= tcpded &&
        since_pdx[rank] + offset >= txp && since_srx[rank] + offset >= txs;
  endfunction

  // placed commands
  eph_timing_trcd :
  assert property (@(posedge clk) !rst_n || !col_ok || since_act[col_bank] + col_offset >= trcd);
  eph_timing_trp :
  assert property (@(posedge clk) !rst_n || !act_fire || since_pre[row_bank] + row_offset >= trp);
  eph_timing_trc :
  assert property (@(posedge clk) !rst_n || !act_fire || since_act[row_bank] + row_offset >= trc);
  eph_timing_tras :
  assert property (@(posedge clk) !rst_n || !pre_fire || since_act[row_bank] + row_offset >= tras);
  eph_timing_trtp :
  assert property (@(posedge clk) !rst_n || !pre_fire || since_rd[row_bank] + row_offset >= trtp);
  eph_timing_write_to_pre :
  assert property (@(posedge clk)
      !rst_n || !pre_fire || since_wr[row_bank] + row_offset >= write_to_pre);
  eph_timing_trfc :
  assert property (@(posedge clk)
      !rst_n || !act_fire || since_refab[row_rank] + row_offset >= trfc);
  eph_timing_trfcsb :
  assert property (@(posedge clk)
      !rst_n || !act_fire || since_refsb[row_index] + row_offset >= trfcsb);
  eph_timing_power_down_exit :
  assert property (@(posedge clk)
      !rst_n || !(row_ok && row_cmd == CmdPdx) ||
      since_pde[row_rank] + row_offset >= power_down_exit);
  eph_timing_self_refresh_exit :
  assert property (@(posedge clk)
      !rst_n || !(row_ok && row_cmd == CmdSrx) ||
      since_sre[row_rank] + row_offset >= self_refresh_exit);
  eph_timing_col_power_settled :
  assert property (@(posedge clk) !rst_n || !col_ok || power_settled(col_rank, col_offset));
  eph_timing_row_power_settled :
  assert property (@(posedge clk) !rst_n || !row_ok || power_settled(row_rank, row_offset));
  eph_timing_tppd :
  assert property (@(posedge clk)
      !rst_n || !(pre_fire || preab_fire) || since_rank_pre[row_rank] + row_offset >= PreToPre);
  eph_timing_entry_after_refab :
  assert property (@(posedge clk)
      !rst_n || !entry_fire || since_refab[row_rank] + row_offset >= trfc);

  // nothing placed or ready in the cycle of a new set's pulse and the two after it
  logic [1:0] pulse_history;
  always_ff @(posedge clk) begin
    if (!rst_n) pulse_history <= '0;
    else pulse_history <= {pulse_history[0], timing_new};
  end

  eph_timing_retime_quiet :
  assert property (@(posedge clk)
      !rst_n || !(timing_new || (|pulse_history)) ||
      !(col_ok || row_ok || (|{act_look, pre_look, rd_look, wr_look, trcd_look, refsb_look,
                               refab_look, preab_look, pde_look, sre_look, pdx_look, srx_look})));

  // per rank: power states, refresh before power entry, and readiness at the end of the window
  for (genvar rank = 0; rank < MaxRanks; rank++) begin : g_rank
    localparam int First = rank * RankBanks;
    eph_timing_look_power_settled :
    assert property (@(posedge clk)
        !rst_n || !(|{act_look[First+:RankBanks], pre_look[First+:RankBanks],
                      rd_look[First+:RankBanks], wr_look[First+:RankBanks],
                      trcd_look[First+:RankBanks], refsb_look[rank*BanksPerGroup+:BanksPerGroup],
                      refab_look[rank], preab_look[rank], pde_look[rank], sre_look[rank],
                      pdx_look[rank], srx_look[rank]}) ||
        power_settled(
        rank, Horizon
    ));
    eph_timing_look_tppd :
    assert property (@(posedge clk)
        !rst_n || !(preab_look[rank] || (|pre_look[First+:RankBanks])) ||
        since_rank_pre[rank] + Horizon >= PreToPre);
    eph_timing_look_power_down_exit :
    assert property (@(posedge clk)
        !rst_n || !pdx_look[rank] || since_pde[rank] + Horizon >= power_down_exit);
    eph_timing_look_self_refresh_exit :
    assert property (@(posedge clk)
        !rst_n || !srx_look[rank] || since_sre[rank] + Horizon >= self_refresh_exit);
    eph_timing_look_entry_after_refab :
    assert property (@(posedge clk)
        !rst_n || !(pde_look[rank] || sre_look[rank]) || since_refab[rank] + Horizon >= trfc);
  end

  for (genvar index = 0; index < RankIndexes; index++) begin : g_index
    localparam int Rank = index / BanksPerGroup;
    eph_timing_entry_after_refsb :
    assert property (@(posedge clk)
        !rst_n || !(entry_fire && row_rank == Rank) ||
        since_refsb[index] + row_offset >= trfcsb);
    eph_timing_look_entry_after_refsb :
    assert property (@(posedge clk)
        !rst_n || !(pde_look[Rank] || sre_look[Rank]) || since_refsb[index] + Horizon >= trfcsb);
  end

  // a column command after the other rank's last RD and WR
  if (MaxRanks > 1) begin : g_switch
    int other;
    assign other = 1 - col_rank;
    eph_timing_rank_rd_rd :
    assert property (@(posedge clk)
        !rst_n || !(col_ok && !col_write) || since_rank_rd[other] + col_offset >= rank_rd_rd);
    eph_timing_rank_wr_rd :
    assert property (@(posedge clk)
        !rst_n || !(col_ok && !col_write) || since_rank_wr[other] + col_offset >= rank_wr_rd);
    eph_timing_rank_wr_wr :
    assert property (@(posedge clk)
        !rst_n || !(col_ok && col_write) || since_rank_wr[other] + col_offset >= rank_wr_wr);
    eph_timing_rank_rd_wr :
    assert property (@(posedge clk)
        !rst_n || !(col_ok && col_write) || since_rank_rd[other] + col_offset >= rank_rd_wr);
  end

  // every bank under PREab, and readiness reported for the end of the look-ahead window
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam int Rank = bank / RankBanks;
    logic own_preab;
    logic own_entry;
    assign own_preab = preab_fire && row_rank == Rank;
    assign own_entry = entry_fire && row_rank == Rank;
    eph_timing_tras_preab :
    assert property (@(posedge clk) !rst_n || !own_preab || since_act[bank] + row_offset >= tras);
    eph_timing_trtp_preab :
    assert property (@(posedge clk) !rst_n || !own_preab || since_rd[bank] + row_offset >= trtp);
    eph_timing_write_to_pre_preab :
    assert property (@(posedge clk)
        !rst_n || !own_preab || since_wr[bank] + row_offset >= write_to_pre);
    eph_timing_look_trcd :
    assert property (@(posedge clk)
        !rst_n || !(rd_look[bank] || wr_look[bank] || trcd_look[bank]) ||
        since_act[bank] + Horizon >= trcd);
    eph_timing_look_trp :
    assert property (@(posedge clk) !rst_n || !act_look[bank] || since_pre[bank] + Horizon >= trp);
    eph_timing_look_trc :
    assert property (@(posedge clk) !rst_n || !act_look[bank] || since_act[bank] + Horizon >= trc);
    eph_timing_look_tras :
    assert property (@(posedge clk) !rst_n || !pre_look[bank] || since_act[bank] + Horizon >= tras);
    eph_timing_look_trtp :
    assert property (@(posedge clk) !rst_n || !pre_look[bank] || since_rd[bank] + Horizon >= trtp);
    eph_timing_look_write_to_pre :
    assert property (@(posedge clk)
        !rst_n || !pre_look[bank] || since_wr[bank] + Horizon >= write_to_pre);
    eph_timing_entry_after_pre :
    assert property (@(posedge clk) !rst_n || !own_entry || since_pre[bank] + row_offset >= trp);
    eph_timing_entry_after_write :
    assert property (@(posedge clk)
        !rst_n || !own_entry || since_wr[bank] + row_offset >= write_to_pre);
    eph_timing_look_entry_after_pre :
    assert property (@(posedge clk)
        !rst_n || !(pde_look[Rank] || sre_look[Rank]) || since_pre[bank] + Horizon >= trp);
    eph_timing_look_entry_after_write :
    assert property (@(posedge clk)
        !rst_n || !(pde_look[Rank] || sre_look[Rank]) || since_wr[bank] + Horizon >= write_to_pre);
  end

endmodule

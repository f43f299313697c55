module eph_sched_ready
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter int unsigned Depth = 64
) (
    input logic [Depth-1:0] pending,
    input eph_dram_addr_t [Depth-1:0] addr,
    input logic [Depth-1:0] row_hit,
    input logic [Depth-1:0] urgent,
    input logic [Depth-1:0] aged,

    input logic current,
    input logic switch_ok,
    input logic reserve_aged,
    input logic reserve_all,
    input logic block,
    // banks whose urgent reservation goes to the other queue
    input logic [NumBanks-1:0] yield_bank,

    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0] col_look,
    input logic [NumBanks-1:0] act_look,
    input logic [NumBanks-1:0] pre_look,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_urgent_index,

    // this queue's bank summaries
    output logic [NumBanks-1:0] used_bank,
    output logic [NumBanks-1:0] hit_bank,
    output logic [NumBanks-1:0] miss1_bank,
    output logic [NumBanks-1:0] miss2_bank,
    output logic [NumBanks-1:0] miss3_bank,
    output logic [NumBanks-1:0] hold1_bank,
    output logic [NumBanks-1:0] hold2_bank,
    output logic [NumBanks-1:0] hold3_bank,
    output logic [NumBanks-1:0] senior_hit_bank,

    // summaries of both queues and of the current mode
    input logic [NumBanks-1:0] cur_used_bank,
    input logic [NumBanks-1:0] cur_hit_bank,
    input logic [NumBanks-1:0] all_miss1_bank,
    input logic [NumBanks-1:0] all_miss2_bank,
    input logic [NumBanks-1:0] all_miss3_bank,
    input logic [NumBanks-1:0] all_hold1_bank,
    input logic [NumBanks-1:0] all_hold2_bank,
    input logic [NumBanks-1:0] all_hold3_bank,
    input logic [NumBanks-1:0] all_senior_hit_bank,

    output logic [Depth-1:0] col_cand,
    output logic [Depth-1:0] row_cand,
    output logic [Depth-1:0][1:0] row_class,
    output logic [Depth-1:0] ready_hit,
    output logic [Depth-1:0] timed_hit
);

  // Reservation levels: 3 for an urgent request, 2 for an aged request of the other mode, 1 for a
  // read of a ready batch in Write (reserve_all). Requests of the other mode reserve only once the
  // current phase has issued a column command (switch_ok), so a switch's target hit keeps its
  // row until then. A bank reserved for another row takes column commands only from a hit that
  // outranks the reservation: an urgent reserving hit always, a level-2 reserving hit unless an
  // urgent reservation waits, and an aged or reserving hit against a batch reservation. A
  // reservation's PRE waits for reserving hits of at least its level, and a batch reservation's
  // PRE also for aged hits of either mode, so a ready batch cannot close the row of an old write.

  logic [Depth-1:0][BankBits-1:0] bank;
  logic [Depth-1:0][BankIndexBits-1:0] index;
  logic [Depth-1:0] level3;
  logic [Depth-1:0] level2;
  logic [Depth-1:0] reserving;
  logic [Depth-1:0] senior;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      bank[entry] = eph_bank_id(addr[entry].bg, addr[entry].bank);
      index[entry] = addr[entry].bank;
      level3[entry] = pending[entry] && urgent[entry] && (current || switch_ok) &&
          !yield_bank[bank[entry]];
      level2[entry] = pending[entry] && !current && aged[entry] && reserve_aged;
      reserving[entry] = level3[entry] || level2[entry] || (pending[entry] && !current && reserve_all);
      senior[entry] = pending[entry] && (aged[entry] || urgent[entry]);
    end
  end

  always_comb begin
    used_bank  = '0;
    hit_bank   = '0;
    miss1_bank = '0;
    miss2_bank = '0;
    miss3_bank = '0;
    hold1_bank = '0;
    hold2_bank = '0;
    hold3_bank = '0;
    senior_hit_bank = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (pending[entry]) used_bank[bank[entry]] = 1'b1;
      if (pending[entry] && row_hit[entry]) hit_bank[bank[entry]] = 1'b1;
      if (senior[entry] && row_hit[entry]) senior_hit_bank[bank[entry]] = 1'b1;
      if (reserving[entry] && !row_hit[entry]) begin
        miss1_bank[bank[entry]] = 1'b1;
        if (level2[entry] || level3[entry]) miss2_bank[bank[entry]] = 1'b1;
        if (level3[entry]) miss3_bank[bank[entry]] = 1'b1;
      end
      if (reserving[entry] && row_hit[entry]) begin
        hold1_bank[bank[entry]] = 1'b1;
        if (level2[entry] || level3[entry]) hold2_bank[bank[entry]] = 1'b1;
        if (level3[entry]) hold3_bank[bank[entry]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      logic [BankBits-1:0] b;
      logic open;
      logic act_ok;
      logic pre_ok;
      logic col_free;
      b = bank[entry];
      open = bank_open[b];
      act_ok = !open && act_look[b] && !ref_pending_index[index[entry]];
      pre_ok = open && !row_hit[entry] && pre_look[b];

      // a bank reserved for another row takes column commands only from a hit that outranks
      // the reservation
      col_free = !all_miss1_bank[b] || level3[entry] ||
          (!all_miss3_bank[b] && level2[entry]) ||
          (!all_miss3_bank[b] && !all_miss2_bank[b] && (senior[entry] || reserving[entry]));
      ready_hit[entry] = pending[entry] && row_hit[entry] && open && col_free &&
          !ref_urgent_index[index[entry]];
      timed_hit[entry] = ready_hit[entry] && col_look[b];
      col_cand[entry] = !block && current && timed_hit[entry];

      row_class[entry] = ClassOther;
      row_cand[entry]  = 1'b0;
      if (level3[entry]) begin
        row_class[entry] = ClassUrgent;
        row_cand[entry]  = act_ok || (pre_ok && !all_hold3_bank[b]);
      end else if (level2[entry]) begin
        row_class[entry] = ClassReserved;
        row_cand[entry] = (act_ok && !all_miss3_bank[b]) || (pre_ok && !all_hold2_bank[b]);
      end else if (reserving[entry]) begin
        row_class[entry] = ClassReserved;
        row_cand[entry] = (act_ok && !all_miss2_bank[b]) ||
            (pre_ok && !all_hold1_bank[b] && !all_senior_hit_bank[b]);
      end else if (current) begin
        row_class[entry] = ClassCurrent;
        row_cand[entry] = pending[entry] && !all_miss1_bank[b] &&
            (act_ok || (pre_ok && !cur_hit_bank[b] && !all_hold1_bank[b]));
      end else begin
        // other-mode requests go only to banks the current mode does not use, and hits of
        // their own queue hold their row, or two of them would close each other's rows
        row_cand[entry] = pending[entry] && !cur_used_bank[b] && !all_miss1_bank[b] &&
            (act_ok || (pre_ok && !all_hold1_bank[b] && !hit_bank[b]));
      end
      if (block) row_cand[entry] = 1'b0;
    end
  end

endmodule

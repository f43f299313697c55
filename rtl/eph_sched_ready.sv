module eph_sched_ready
  import eph_pkg::*;
#(
    parameter int unsigned Depth = 64
) (
    input logic [Depth-1:0] pending,
    input eph_dram_addr_t [Depth-1:0] addr,
    input logic [Depth-1:0] row_hit,
    input logic [Depth-1:0] urgent,
    input logic [Depth-1:0] aged,

    input logic current,
    input logic reserve_all,
    input logic reserve_aged,

    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0] col_look,
    input logic [NumBanks-1:0] act_look,
    input logic [NumBanks-1:0] pre_look,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_urgent_index,

    output logic [NumBanks-1:0] hit_bank,
    output logic [NumBanks-1:0] used_bank,
    output logic [NumBanks-1:0] reserve_bank,
    output logic [NumBanks-1:0] reserve_hit_bank,
    output logic [NumBanks-1:0] senior_bank,

    input logic [NumBanks-1:0] hold_bank,
    input logic [NumBanks-1:0] current_bank,
    input logic [NumBanks-1:0] reserved_bank,
    input logic [NumBanks-1:0] reserved_hit_bank,
    input logic [NumBanks-1:0] senior_reserved_bank,

    output logic [Depth-1:0] col_cand,
    output logic [Depth-1:0] row_cand,
    output logic [Depth-1:0][1:0] row_class
);

  localparam logic [1:0] ClassOther = 2'd0;
  localparam logic [1:0] ClassCurrent = 2'd1;
  localparam logic [1:0] ClassReserved = 2'd2;
  localparam logic [1:0] ClassUrgent = 2'd3;

  logic [Depth-1:0][BankBits-1:0] bank;
  logic [Depth-1:0][BankIndexBits-1:0] index;
  logic [Depth-1:0] reserving;
  logic [Depth-1:0] senior;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      bank[entry] = eph_bank_id(addr[entry].bg, addr[entry].bank);
      index[entry] = addr[entry].bank;
      reserving[entry] = pending[entry] &&
          (urgent[entry] || reserve_all || (reserve_aged && aged[entry]));
      senior[entry] = pending[entry] && (urgent[entry] || aged[entry]);
    end
  end

  // bank summaries for the other queue and the bank rules
  always_comb begin
    hit_bank = '0;
    used_bank = '0;
    reserve_bank = '0;
    reserve_hit_bank = '0;
    senior_bank = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (pending[entry]) used_bank[bank[entry]] = 1'b1;
      if (pending[entry] && row_hit[entry]) hit_bank[bank[entry]] = 1'b1;
      if (reserving[entry] && !row_hit[entry]) reserve_bank[bank[entry]] = 1'b1;
      if (reserving[entry] && row_hit[entry]) reserve_hit_bank[bank[entry]] = 1'b1;
      if (reserving[entry] && senior[entry] && !row_hit[entry]) senior_bank[bank[entry]] = 1'b1;
    end
  end

  // per-entry candidates
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      logic open;
      logic act_ok;
      logic pre_ok;
      logic held;
      open = bank_open[bank[entry]];
      act_ok = !open && act_look[bank[entry]] && !ref_pending_index[index[entry]];
      pre_ok = open && !row_hit[entry] && pre_look[bank[entry]];
      held = hold_bank[bank[entry]] || reserved_hit_bank[bank[entry]];

      // An aged hit yields its row only to an aged or urgent reservation. Armed reads would
      // otherwise close the row of an old capture write, and the trace buffer stalls on its tag
      // window behind that one write.
      col_cand[entry] = current && pending[entry] && row_hit[entry] && open &&
          col_look[bank[entry]] && !ref_urgent_index[index[entry]] &&
          (!reserved_bank[bank[entry]] || reserving[entry] ||
           (senior[entry] && !senior_reserved_bank[bank[entry]]));

      row_class[entry] = ClassOther;
      row_cand[entry] = 1'b0;
      if (reserving[entry]) begin
        row_class[entry] = urgent[entry] ? ClassUrgent : ClassReserved;
        row_cand[entry]  = act_ok || (pre_ok && !reserved_hit_bank[bank[entry]]);
      end else if (current) begin
        row_class[entry] = ClassCurrent;
        row_cand[entry] = pending[entry] && !reserved_bank[bank[entry]] &&
            (act_ok || (pre_ok && !held));
      end else begin
        // other-mode hits of this queue hold their row too, or two of its requests to one bank
        // would close each other's rows until the mode changes
        row_cand[entry] = pending[entry] && !current_bank[bank[entry]] &&
            !reserved_bank[bank[entry]] && (act_ok || (pre_ok && !held && !hit_bank[bank[entry]]));
      end
    end
  end

endmodule

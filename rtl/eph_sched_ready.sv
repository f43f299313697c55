module eph_sched_ready
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter int unsigned Depth = 64,
    localparam int unsigned IndexWidth = $clog2(Depth)
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // entries
    input logic [Depth-1:0] pending,
    input eph_dram_addr_t [Depth-1:0] addr,
    input logic [Depth-1:0] row_hit,
    input logic [Depth-1:0] urgent,
    input logic [Depth-1:0] first,
    input logic [Depth-1:0] batch,
    // entries that come after every other batch entry
    input logic [Depth-1:0] last,

    input logic current,
    input logic block,

    // bank owners
    input logic owner_here,
    input logic [IndexWidth-1:0] owner_entry,
    input logic [NumBanks-1:0] urgent_bank,
    input logic owner_open,
    input logic [NumBanks-1:0] batch_bank,
    input logic [NumBanks-1:0] batch_hit_bank,

    // bank state and readiness
    input logic [NumBanks-1:0] bank_open,
    input logic [NumBanks-1:0] col_look,
    input logic [NumBanks-1:0] act_look,
    input logic [NumBanks-1:0] pre_look,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_urgent_index,

    // banks this queue uses, and those of the current mode
    output logic [NumBanks-1:0] used_bank,
    output logic [NumBanks-1:0] hit_bank,
    input  logic [NumBanks-1:0] cur_used_bank,
    input  logic [NumBanks-1:0] cur_hit_bank,

    // registered for select 1
    output logic [Depth-1:0] col,
    output logic [Depth-1:0][1:0] col_class,
    output logic [Depth-1:0] row,
    output logic [Depth-1:0][1:0] row_class,

    // registered for the mode state machine
    output logic [Depth-1:0] hit,
    output logic owner_hit,

    // this cycle's ready hits whose timers are met, for the assertions
    output logic [Depth-1:0] timed_hit,

    // each entry's bank, decoded once here
    output logic [Depth-1:0][BankBits-1:0] bank
);

  logic [Depth-1:0][BankIndexBits-1:0] index;
  logic [Depth-1:0] owner;
  logic [Depth-1:0] urgent_owned;
  logic [Depth-1:0] batch_owned;
  logic [Depth-1:0] ready_hit;
  logic [Depth-1:0] row_open;
  logic batch_hit_waits;
  logic batch_row_waits;
  logic [Depth-1:0] col_cand;
  logic [Depth-1:0][1:0] col_cand_class;
  logic [Depth-1:0] row_cand;
  logic [Depth-1:0][1:0] row_cand_class;

  always_comb begin
    used_bank = '0;
    hit_bank  = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      bank[entry]  = eph_bank_id(addr[entry].bg, addr[entry].bank);
      index[entry] = addr[entry].bank;
      if (pending[entry]) used_bank[bank[entry]] = 1'b1;
      if (pending[entry] && row_hit[entry]) hit_bank[bank[entry]] = 1'b1;
    end
  end

  // bank owners: the urgent owner before the batch
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      owner[entry] = owner_here && owner_entry == IndexWidth'(entry) && pending[entry] &&
          urgent[entry];
      urgent_owned[entry] = urgent_bank[bank[entry]];
      batch_owned[entry] = batch_bank[bank[entry]] && !urgent_owned[entry];
    end
  end

  // column candidates
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      logic [BankBits-1:0] b;
      logic allowed;
      b = bank[entry];
      allowed = urgent_owned[entry] ? owner_open : (!batch_owned[entry] || batch_hit_bank[b]);
      ready_hit[entry] = pending[entry] && row_hit[entry] && bank_open[b] && allowed &&
          !ref_urgent_index[index[entry]];
    end
  end

  // a last entry takes its column command only while no other batch entry is a ready hit
  assign batch_hit_waits = (ready_hit & batch & ~last) != '0;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      timed_hit[entry] = ready_hit[entry] && col_look[bank[entry]] &&
          !(last[entry] && batch_hit_waits);
      col_cand[entry] = !block && current && timed_hit[entry];
      if (urgent[entry]) col_cand_class[entry] = ClassUrgent;
      else if (first[entry]) col_cand_class[entry] = ClassReserved;
      else col_cand_class[entry] = ClassOther;
    end
  end

  // Row candidates. An owned bank takes PRE and ACT from its owner alone, and the urgent
  // owner's PRE does not wait for hits.
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      logic [BankBits-1:0] b;
      logic act_ok;
      logic pre_ok;
      b = bank[entry];
      act_ok = !bank_open[b] && act_look[b] && !ref_pending_index[index[entry]];
      pre_ok = bank_open[b] && !row_hit[entry] && pre_look[b];
      if (urgent_owned[entry]) begin
        row_open[entry] = owner[entry] && (act_ok || pre_ok);
      end else if (batch_owned[entry]) begin
        row_open[entry] = pending[entry] && batch[entry] &&
            (act_ok || (pre_ok && !batch_hit_bank[b]));
      end else if (current) begin
        row_open[entry] = pending[entry] && (act_ok || (pre_ok && !cur_hit_bank[b]));
      end else begin
        // hits of this queue hold their row too, or two such requests close each other's rows
        row_open[entry] = pending[entry] && !cur_used_bank[b] &&
            (act_ok || (pre_ok && !hit_bank[b]));
      end
      if (block) row_open[entry] = 1'b0;

      if (urgent[entry]) row_cand_class[entry] = ClassUrgent;
      else if (batch_owned[entry] || first[entry]) row_cand_class[entry] = ClassReserved;
      else if (current) row_cand_class[entry] = ClassCurrent;
      else row_cand_class[entry] = ClassOther;
    end
  end

  // a last entry's PRE and ACT wait for a cycle without a row command of another batch entry
  assign batch_row_waits = (row_open & batch & ~last) != '0;
  assign row_cand = row_open & ~(last &{Depth{batch_row_waits}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col <= '0;
      col_class <= '0;
      row <= '0;
      row_class <= '0;
      hit <= '0;
      owner_hit <= 1'b0;
    end else begin
      col <= col_cand;
      col_class <= col_cand_class;
      row <= row_cand;
      row_class <= row_cand_class;
      hit <= ready_hit;
      owner_hit <= |(owner & ready_hit);
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [Depth-1:0] wrong_row;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      wrong_row[entry] = col_cand[entry] && (urgent_owned[entry] ? !owner_open :
                                             batch_owned[entry] && !batch_hit_bank[bank[entry]]);
    end
  end

  // an owned bank takes no column command for a row its owner does not hit
  eph_ready_owned_row :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wrong_row == '0);

  // PRE and ACT of an owned bank go to its owner alone
  eph_ready_owned_row_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (row_cand & urgent_owned & ~owner) == '0 && (row_cand & batch_owned & ~batch) == '0);

  // at most one owner per bank
  eph_ready_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (urgent_owned & batch_owned) == '0);

  // a last entry's RD never while another batch entry is a ready hit, and its PRE or ACT never
  // beside another batch entry's row command
  eph_ready_last_column :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (col_cand & last) != '0 |-> (ready_hit & batch & ~last) == '0);

  eph_ready_last_row :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (row_cand & last) != '0 |-> (row_cand & batch & ~last) == '0);
`endif

endmodule

module eph_sched_batch
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    localparam int Entries = eph_rq_entries(CFG),
    localparam int IndexWidth = $clog2(Entries),
    localparam int CountWidth = $clog2(CFG.rq_depth) + 1,
    localparam int AgeWidth = CFG.age_width
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [Entries-1:0] rq_pending,
    input eph_dram_addr_t [Entries-1:0] rq_addr,
    input logic [Entries-1:0] rq_row_hit,
    input logic [Entries-1:0][Entries-1:0] rq_older,
    input logic [Entries-1:0] rq_due,
    input logic [Entries-1:0][AgeWidth-1:0] rq_age,
    input logic [Entries-1:0][BankBits-1:0] rq_bank,

    // mode and batch
    input eph_mode_e mode,
    input logic batch_form,
    input logic join_form,
    input logic batch_drop,
    input logic [CountWidth-1:0] batch_size,
    input logic col_issue_valid,
    // a read leaves the batch by its entry
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_col_issue_t col_issue,
    input eph_ref_req_t ref_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ref_valid,
    input logic [BanksPerGroup-1:0] ref_pending_index,
    input logic [BanksPerGroup-1:0] ref_soft_index,
    input logic [NumBanks-1:0] wq_hit_bank,

    // scrub read, on the ECC build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic scrub_phase,
    input logic scrub_due,
    input logic [BanksPerGroup-1:0] capture_index_busy,
    input logic capturing,
    input logic [BankIndexBits-1:0] capture_next_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic scrub_wanted,

    // batch bits, and the banks the batch owns and hits
    output logic [Entries-1:0] batch,
    output logic [NumBanks-1:0] batch_bank,
    output logic [NumBanks-1:0] batch_hit_bank,
    output logic batch_any,
    output logic batch_all_hit,
    output logic [BanksPerGroup-1:0] batch_index,

    // read phase admission, from registered bits
    output logic read_cut,
    output logic read_late,
    output logic read_near_late,
    output logic batch_late,
    output logic [CountWidth-1:0] eligible_count,
    output logic [BanksPerGroup-1:0] due_index,
    output logic [BanksPerGroup-1:0] read_index,
    output logic ref_due_hold,
    output logic [5:0] floor_cost
);

  // the scrub read is the last entry on the ECC build
  localparam logic [Entries-1:0] Scrub = (CFG.ecc != 0) ? {1'b1, (Entries - 1)'(0)} : '0;
  localparam logic [Entries-1:0] Host = ~Scrub;

  logic batch_active;
  logic [Entries-1:0] counted;
  logic [Entries-1:0] read_issued;
  logic [NumBanks-1:0] count_bank;
  logic [NumBanks-1:0] count_hit_bank;
  logic batch_rows_open;

  assign batch_active = mode != ModeWrite;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      read_issued[entry] = col_issue_valid && !col_issue.write &&
          col_issue.entry[IndexWidth-1:0] == IndexWidth'(entry);
    end
  end

  // Eligibility. Ranks and chain positions are popcounts of each entry's age-matrix row, over
  // all pending reads and over those to other rows of its bank, registered. An entry is taken
  // only from its second cycle, once its own values are valid. The scrub read is in neither.
  // The chain count runs one past the limit, so that the join tells three older links from more.
  logic [Entries-1:0][CountWidth-1:0] rank;
  logic [Entries-1:0][1:0] chain;
  logic [Entries-1:0] chain_over;
  logic [Entries-1:0] chain_join;
  logic [Entries-1:0] settled;
  logic [Entries-1:0] soft_ref;
  logic [Entries-1:0] eligible;
  logic [Entries-1:0] taken;
  logic [Entries-1:0] joined;
  logic [Entries-1:0] trimmed;
  logic [Entries-1:0] cut;
  logic [2:0] capture_depth;
  logic [2:0] other_depth;
  logic [Entries-1:0] late;

  logic [Entries-1:0][Entries-1:0] older_read;
  logic [Entries-1:0][Entries-1:0] bank_match;
  logic [Entries-1:0][Entries-1:0] row_conflict;
  logic [Entries-1:0][Entries-1:0] chain_link;
  logic [Entries-1:0][CountWidth-1:0] rank_next;
  logic [Entries-1:0][2:0] chain_count;

  // Sums are formed in pairwise trees, because a count stepped through the entries one after
  // another misses the clock on the ECC build's 37 entries.
  function automatic logic [CountWidth-1:0] ones(input logic [Entries-1:0] bits);
    logic [Entries-1:0][CountWidth-1:0] sum;
    for (int index = 0; index < Entries; index++) sum[index] = CountWidth'(bits[index]);
    for (int span = 1; span < Entries; span *= 2) begin
      for (int index = 0; index + span < Entries; index += 2 * span) begin
        sum[index] = sum[index] + sum[index+span];
      end
    end
    return sum[0];
  endfunction

  function automatic logic [2:0] ones_limited(input logic [Entries-1:0] bits);
    logic [Entries-1:0][2:0] sum;
    logic [3:0] total;
    for (int index = 0; index < Entries; index++) sum[index] = 3'(bits[index]);
    for (int span = 1; span < Entries; span *= 2) begin
      for (int index = 0; index + span < Entries; index += 2 * span) begin
        total = 4'(sum[index]) + 4'(sum[index+span]);
        sum[index] = (total > 4'(ChainLimit + 1)) ? 3'(ChainLimit + 1) : total[2:0];
      end
    end
    return sum[0];
  endfunction

  // pair relations, each bank and row compare made once per pair
  always_comb begin
    bank_match   = '0;
    row_conflict = '0;
    for (int entry = 1; entry < Entries; entry++) begin
      for (int other = 0; other < entry; other++) begin
        bank_match[entry][other] = rq_bank[other] == rq_bank[entry];
        bank_match[other][entry] = bank_match[entry][other];
        row_conflict[entry][other] = bank_match[entry][other] &&
            rq_addr[other].row != rq_addr[entry].row;
        row_conflict[other][entry] = row_conflict[entry][other];
      end
    end

    for (int entry = 0; entry < Entries; entry++) begin
      older_read[entry] = rq_older[entry] & rq_pending & Host;
      chain_link[entry] = older_read[entry] & row_conflict[entry];
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_count
    assign rank_next[entry]   = ones(older_read[entry]);
    assign chain_count[entry] = ones_limited(chain_link[entry]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank <= '0;
      chain <= '0;
      chain_over <= '0;
      chain_join <= '0;
    end else begin
      rank <= rank_next;
      for (int entry = 0; entry < Entries; entry++) begin
        chain[entry] <= (chain_count[entry] > 3'(ChainLimit)) ? 2'(ChainLimit) :
            chain_count[entry][1:0];
        chain_over[entry] <= chain_count[entry] > 3'(ChainLimit);
        // chain == ChainLimit - 1 in a flop of its own, off chain's fan-out
        chain_join[entry] <= chain_count[entry] == 3'(ChainLimit - 1);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      settled[entry]  = rq_age[entry] != '0;
      soft_ref[entry] = ref_soft_index[rq_addr[entry].bank];
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      eligible[entry] = rq_pending[entry] && settled[entry] && !soft_ref[entry] &&
          !read_issued[entry] && (chain[entry] != 2'(ChainLimit) || Scrub[entry]);
      taken[entry] = eligible[entry] && Host[entry] && rank[entry] < batch_size;
    end
  end

  // The scrub read joins a batch only where no host batch read addresses its bank. Its bank
  // compare is a cycle old, which is enough because a new entry is not eligible yet.
  if (CFG.ecc != 0) begin : g_scrub
    localparam int ScrubEntry = Entries - 1;

    logic [Entries-1:0] scrub_bank_match;
    logic capture_near;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_bank_match <= '0;
      end else begin
        for (int entry = 0; entry < Entries; entry++) begin
          scrub_bank_match[entry] <= rq_bank[entry] == rq_bank[ScrubEntry];
        end
      end
    end

    always_comb begin
      joined = taken;
      joined[ScrubEntry] = eligible[ScrubEntry] && (taken & scrub_bank_match) == '0;
    end

    // A scrub read that has waited makes a phase due only while no host read waits, and away
    // from capture's queued and next bank indices, where its PRE would wait for write recovery.
    assign capture_near = capture_index_busy[rq_addr[ScrubEntry].bank] ||
        (capturing && capture_next_index == rq_addr[ScrubEntry].bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_wanted <= 1'b0;
      end else begin
        scrub_wanted <= scrub_due && eligible[ScrubEntry] && (rq_pending & Host) == '0 &&
            !capture_near;
      end
    end

    // a phase that the scrub read alone made due counts it as a host batch read
    assign counted = scrub_phase ? '1 : Host;
  end else begin : g_no_scrub
    assign joined = taken;
    assign scrub_wanted = 1'b0;
    assign counted = '1;
  end

  // A read leaves the batch when its RD reaches the DFI, and a read issued in the cycle of the
  // batch's forming is not taken in, because its entry is freed at that edge. A batch read whose
  // index gets a REFsb below the limit leaves the batch at once.
  assign trimmed = batch & soft_ref & ~read_issued;

  // Chain join. A host read held out of a W5 batch only by the chain limit, with exactly three
  // older reads to other rows of its bank and every one of them taken, is marked at the forming
  // when join_form allows it. It joins from its registered chain position once the first of
  // those reads has left, and only the oldest marked read of a bank joins, once a batch.
  logic [Entries-1:0] chain_held;
  logic [Entries-1:0] marked;
  logic [Entries-1:0] join_ready;
  logic [Entries-1:0] join_now;
  logic [NumBanks-1:0] join_bank;
  logic [NumBanks-1:0] join_bank_next;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      chain_held[entry] = Host[entry] && rq_pending[entry] && settled[entry] && !soft_ref[entry] &&
          !read_issued[entry] && chain[entry] == 2'(ChainLimit) && !chain_over[entry] &&
          (chain_link[entry] & ~taken) == '0;
      join_ready[entry] = marked[entry] && chain_join[entry];
    end

    join_bank_next = join_bank;
    for (int entry = 0; entry < Entries; entry++) begin
      join_now[entry] = join_ready[entry] && (rq_older[entry] & join_ready & bank_match[entry]) == '0 &&
          !join_bank[rq_bank[entry]] && rq_pending[entry] && !soft_ref[entry] &&
          !read_issued[entry] && batch_active && !batch_form && !batch_drop;
      if (join_now[entry]) join_bank_next[rq_bank[entry]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked <= '0;
      join_bank <= '0;
    end else if (batch_form) begin
      marked <= join_form ? chain_held : '0;
      join_bank <= '0;
    end else if (batch_drop) begin
      marked <= '0;
      join_bank <= '0;
    end else begin
      marked <= marked & ~join_now & rq_pending & ~read_issued & ~soft_ref;
      join_bank <= join_bank_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) batch <= '0;
    else if (batch_form) batch <= joined;
    else if (batch_drop) batch <= '0;
    else batch <= (batch & ~read_issued & ~trimmed) | join_now;
  end

  // Cut reads: left in a dropped batch, which every return to Write is, or trimmed. They stay
  // cut until their RD or until a batch takes them again. A dropped scrub read only loses its
  // batch bit, so it neither makes a phase due nor heads the next batch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut <= '0;
    else if (batch_form) cut <= cut & ~taken & rq_pending & ~read_issued;
    else
      cut <= (cut | trimmed | (batch_drop ? batch : '0)) & rq_pending &
          ~read_issued & Host;
  end

  // In Prep the batch leaves alone the banks whose open row a write hits, so capture's writes go
  // on until Read, where those rows are closed for the batch. The write hits are a cycle old.
  logic [NumBanks-1:0] write_held_bank;
  logic [NumBanks-1:0] batch_free_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_held_bank <= '0;
    else write_held_bank <= wq_hit_bank;
  end

  assign batch_free_bank = (mode == ModeRead) ? '1 : ~write_held_bank;

  // banks the batch owns, and those of the reads that P2 and R2 wait for
  always_comb begin
    batch_bank = '0;
    batch_hit_bank = '0;
    count_bank = '0;
    count_hit_bank = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (batch_active && batch[entry] && rq_pending[entry] && batch_free_bank[rq_bank[entry]]) begin
        batch_bank[rq_bank[entry]] = 1'b1;
        if (rq_row_hit[entry]) batch_hit_bank[rq_bank[entry]] = 1'b1;
        if (counted[entry]) begin
          count_bank[rq_bank[entry]] = 1'b1;
          if (rq_row_hit[entry]) count_hit_bank[rq_bank[entry]] = 1'b1;
        end
      end
    end
  end

  // summaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_index <= '0;
      batch_rows_open <= 1'b0;
      read_cut <= 1'b0;
      eligible_count <= '0;
      due_index <= '0;
      read_index <= '0;
      ref_due_hold <= 1'b0;
      capture_depth <= '0;
      other_depth <= '0;
      read_late <= 1'b0;
      read_near_late <= 1'b0;
      late <= '0;
    end else begin
      logic [CountWidth-1:0] count;
      logic [BanksPerGroup-1:0] batched;
      logic [BanksPerGroup-1:0] due;
      logic [BanksPerGroup-1:0] waiting;
      logic [2:0] held_depth;
      logic [2:0] free_depth;
      logic late_any;
      logic near_any;
      count = '0;
      batched = '0;
      due = '0;
      waiting = '0;
      held_depth = '0;
      free_depth = '0;
      late_any = 1'b0;
      near_any = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        late[entry] <= Host[entry] && rq_pending[entry] && 32'(rq_age[entry]) >= 32'(LateAge);
        if (Host[entry]) begin
          count += CountWidth'(eligible[entry]);
          if (eligible[entry] && 32'(rq_age[entry]) >= 32'(LateAge)) late_any = 1'b1;
          if (eligible[entry] && 32'(rq_age[entry]) >= 32'(LateAge - LateLead)) near_any = 1'b1;
          if (batch[entry]) batched[rq_addr[entry].bank] = 1'b1;
          if (rq_pending[entry]) begin
            waiting[rq_addr[entry].bank] = 1'b1;
            if (rq_due[entry] || cut[entry]) due[rq_addr[entry].bank] = 1'b1;
          end
          if (eligible[entry]) begin
            if (write_held_bank[rq_bank[entry]]) held_depth[chain[entry]] = 1'b1;
            else free_depth[chain[entry]] = 1'b1;
          end
        end
      end
      batch_index <= batch_active ? batched : '0;
      read_cut <= |cut;
      eligible_count <= count;
      due_index <= due;
      read_index <= waiting;
      ref_due_hold <= ref_valid && !ref_req.all && (due & ref_pending_index) != '0;
      capture_depth <= held_depth;
      other_depth <= free_depth;
      read_late <= late_any;
      read_near_late <= near_any;

      // a chain of batch reads in one bank is ready once its first link hits
      batch_rows_open <= !batch_form && (count_bank & ~count_hit_bank) == '0;
    end
  end

  // ORs of registered bits, off the ready stage's path
  assign batch_any = (batch & counted) != '0;
  assign batch_all_hit = batch_any && batch_rows_open;
  assign batch_late = (batch & late) != '0;
  assign floor_cost = eph_floor_cost(capture_depth, other_depth);

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // a batch read is pending and unblocked
  eph_sched_batch_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (batch & ~rq_pending) == '0);

  // every return to Write drops the batch, so no batch bit is set in Write
  eph_sched_batch_none_in_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mode == ModeWrite |-> batch == '0);

  // a read late enough for W5 is near late too
  eph_sched_batch_near_before_late :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_late |-> read_near_late);

  // Chain join: a read joins only a W5 batch that formed low enough, only if it was marked at
  // that forming, and at most one read joins in each bank of a batch.
  logic join_batch;
  logic [Entries-1:0] batch_last;
  logic [Entries-1:0] marked_last;
  logic form_last;
  logic [NumBanks-1:0][1:0] bank_joins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_batch <= 1'b0;
      batch_last <= '0;
      marked_last <= '0;
      form_last <= 1'b0;
      bank_joins <= '0;
    end else begin
      if (batch_form) join_batch <= join_form;
      else if (batch_drop) join_batch <= 1'b0;
      batch_last <= batch;
      marked_last <= marked;
      form_last <= batch_form;
      for (int bank = 0; bank < NumBanks; bank++) begin
        logic [1:0] count;
        count = (batch_form || batch_drop) ? 2'd0 : bank_joins[bank];
        for (int entry = 0; entry < Entries; entry++) begin
          if (join_now[entry] && rq_bank[entry] == BankBits'(bank) && count != 2'd3) count += 2'd1;
        end
        bank_joins[bank] <= count;
      end
    end
  end

  eph_sched_join_w5_low :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      join_now != '0 |-> join_batch && mode == ModeRead);

  eph_sched_join_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !form_last |-> (batch & ~batch_last & ~marked_last) == '0);

  eph_sched_join_marked_w5 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      marked != '0 |-> join_batch);

  logic [Entries-1:0] chain_join_check;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      chain_join_check[entry] = chain_join[entry] == (chain[entry] == 2'(ChainLimit - 1));
    end
  end

  eph_sched_join_chain_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &chain_join_check);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_join_checks
    eph_sched_join_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bank_joins[bank] <= 2'd1);
  end

  // the scrub read is never cut, and never shares its bank with a host batch read it joined
  if (CFG.ecc != 0) begin : g_scrub_checks
    logic [Entries-1:0] joined_host;
    logic [Entries-1:0] joined_match;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        joined_host  <= '0;
        joined_match <= '0;
      end else begin
        joined_host  <= batch_form ? taken : '0;
        joined_match <= g_scrub.scrub_bank_match;
      end
    end

    eph_sched_scrub_not_cut :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (cut & Scrub) == '0);

    // a dropped scrub read has no batch bit in Write
    eph_sched_scrub_dropped :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        batch_drop |=> (batch & Scrub) == '0 && (cut & Scrub) == '0);

    eph_sched_scrub_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (batch & Scrub) != '0 && joined_host != '0 |-> (joined_host & joined_match) == '0);
  end
`endif

endmodule

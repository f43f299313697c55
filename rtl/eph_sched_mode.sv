module eph_sched_mode
  import eph_pkg::*;
  import eph_sched_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    // the mode proof runs with a shorter gap
    parameter int GapCycles = LateGap,
    localparam int WqCountWidth = $clog2(CFG.wq_depth) + 1,
    localparam int RqCountWidth = $clog2(CFG.rq_depth) + 1
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // only the batching and watermark fields of the policy are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic hold,

    input logic write_hit,
    input logic write_any,
    input logic [WqCountWidth-1:0] write_count,
    input logic read_hit,
    input logic read_any,
    input logic host_hit,
    input logic host_any,
    input logic read_due,
    input logic [RqCountWidth-1:0] read_count,
    input logic batch_any,
    input logic batch_all_hit,
    input logic owner_valid,
    input logic owner_read,
    input logic owner_hit,
    input logic capture_pressure,
    input logic update_prepare,

    // admission
    input logic read_cut,
    input logic read_late,
    input logic batch_late,
    input logic [RqCountWidth-1:0] eligible_count,
    input logic [RqCountWidth-1:0] read_fit,
    input logic [RqCountWidth-1:0] update_fit,
    input logic headroom_low,
    input logic ref_due_hold,
    input logic update_force,
    input logic own_busy,
    input logic scrub_wanted,

    // column commands on the DFI
    input logic col_issue_valid,
    input logic col_issue_write,

    output eph_mode_e mode,
    output logic mode_write,
    output logic switch_ok,
    output logic batch_form,
    output logic join_form,
    output logic batch_drop,
    output logic [RqCountWidth-1:0] batch_size,
    output logic read_phase_start,
    output logic update_drained,
    output logic update_open,
    output logic [1:0] update_step,
    output eph_mode_exit_e mode_exit,
    output logic scrub_phase
);

  localparam int IdleWidth = $clog2(ModeIdleCycles + 1);
  localparam int PrepWidth = $clog2(PrepLimit + 1);
  localparam int GapWidth = $clog2(GapCycles + 1);

  logic [IdleWidth-1:0] idle_cycles;
  logic [PrepWidth-1:0] prep_cycles;
  logic switch_seen;
  logic mode_column;
  logic column_switch;
  logic current_empty;
  logic admit;
  logic capture_critical;
  logic host_due;
  logic phase_due;
  logic update_due;
  logic update_done;
  logic update_takes;
  logic drain_fresh;
  logic [5:0] batch_min;

  typedef enum logic [1:0] {
    UpdIdle,
    UpdDrain,
    UpdPhase,
    UpdDone
  } update_state_e;

  update_state_e update_state;
  logic urgent_other;
  logic urgent_held;
  logic late_batch;
  logic batch_by_late;
  logic [GapWidth-1:0] late_gap_count;
  logic late_gap_ok;
  eph_mode_e mode_next;
  eph_mode_exit_e exit_next;

  assign mode_write = mode != ModeRead;
  assign mode_column = col_issue_valid && (col_issue_write == mode_write);

  // A phase may switch once it has issued a column command, after ModeIdleCycles cycles without
  // one, or away from an empty queue. The idle limit frees a phase whose every request is held
  // by another bank owner.
  assign current_empty = mode_write ? !write_any : !read_any;
  assign switch_ok = switch_seen || idle_cycles == IdleWidth'(ModeIdleCycles) || current_empty;

  // A due phase is admitted when the room covers batch_min reads and no stream FIFO is short of
  // room. No ordinary phase is decided while an update is prepared, nor while the REFsb of
  // capture's index is requested, whose Prep would count as neither fill nor drain.
  assign batch_min = (policy.batch_min == '0) ? 6'd1 : policy.batch_min;
  assign admit = (read_fit >= RqCountWidth'(batch_min)) && !capture_pressure && !headroom_low &&
      !ref_due_hold && !own_busy;
  // A batch that holds a late read is not cut for a full write queue, only for FIFO pressure.
  assign capture_critical = capture_pressure ||
      ((write_count >= WqCountWidth'(policy.wm_high)) && !late_batch);
  assign host_due = host_any && eligible_count != '0 &&
      (read_due || (read_count >= RqCountWidth'(policy.batch_count)) || read_cut);
  assign phase_due = (host_due || scrub_wanted) && !update_prepare && admit;

  // The update's phase takes every eligible read, once wm_low covers them or when forced. A W3,
  // W4 or W5 batch in Drain is the update's only on the same room and with capture's REFsb
  // done; otherwise it is an ordinary phase and Drain goes on.
  assign update_due = update_state == UpdDrain && eligible_count != '0 && !capture_pressure &&
      ((update_fit >= eligible_count && !own_busy) || update_force);
  assign update_takes = batch_form &&
      (exit_next == ExitP1 || (update_fit >= eligible_count && !own_busy));
  assign update_done = update_state == UpdDone;
  assign update_step = update_state;
  assign update_open = update_state == UpdDrain && drain_fresh;

  // the oldest urgent request decides the mode while it is a ready hit
  assign urgent_other = owner_valid && owner_hit && (owner_read == mode_write);
  assign urgent_held = owner_valid && owner_hit && (owner_read != mode_write);

  assign late_gap_ok = late_gap_count == GapWidth'(GapCycles);

  always_comb begin
    exit_next = ExitNone;
    if (!hold && !urgent_held) begin
      unique case (mode)
        ModeWrite: begin
          if (phase_due || update_due) exit_next = ExitP1;
          else if (switch_ok && read_hit && !write_any && !update_done) exit_next = ExitW3;
          else if (switch_ok && host_hit && !update_done &&
                   idle_cycles >= IdleWidth'(ModeIdleCycles))
            exit_next = ExitW4;
          else if (switch_ok && urgent_other) exit_next = ExitU;
          else if (switch_ok && read_late && !capture_pressure && !update_done && late_gap_ok)
            exit_next = ExitW5;
        end
        ModePrep: begin
          // The rows of batch reads in capture's own banks open only in Read, so the switch
          // does not wait for a batch read to be a ready hit. A batch shows with the mode and
          // only shrinks in Prep, so an empty one returns to Write at once.
          if (switch_ok && batch_any &&
              (batch_all_hit || prep_cycles >= PrepWidth'(PrepLimit) || !write_any || late_batch))
            exit_next = ExitP2;
          else if (capture_critical || !batch_any) exit_next = ExitP3;
          else if (switch_ok && urgent_other) exit_next = ExitU;
        end
        ModeRead: begin
          if (switch_ok && write_hit && !batch_any) exit_next = ExitR2;
          else if (switch_ok && write_hit && capture_critical) exit_next = ExitR3;
          else if (switch_ok && urgent_other) exit_next = ExitU;
        end
        default: exit_next = ExitNone;
      endcase
    end
  end

  always_comb begin
    unique case (exit_next)
      ExitP1: mode_next = ModePrep;
      ExitW3, ExitW4, ExitW5, ExitP2: mode_next = ModeRead;
      ExitP3, ExitR2, ExitR3: mode_next = ModeWrite;
      ExitU: mode_next = (mode == ModeRead) ? ModeWrite : ModeRead;
      default: mode_next = mode;
    endcase
  end

  // P1 and P3 keep the column mode
  assign column_switch = mode_write != (mode_next != ModeRead);

  // batch bits follow on the same edge as the mode, and every return to Write drops them
  assign batch_form = (exit_next inside {ExitP1, ExitW3, ExitW4, ExitW5}) ||
      (exit_next == ExitU && mode != ModeRead && mode != ModePrep);
  assign batch_drop = mode != ModeWrite && mode_next == ModeWrite;

  // a W5 batch that a read held by the chain limit may join
  assign join_form = exit_next == ExitW5 &&
      32'(write_count) + 32'(JoinMargin) <= 32'(policy.wm_high);
  assign batch_size = (exit_next == ExitP1 && !update_due) ? read_fit : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= ModeRead;
      switch_seen <= 1'b1;
      mode_exit <= ExitNone;
      idle_cycles <= '0;
      prep_cycles <= '0;
      late_batch <= 1'b0;
      batch_by_late <= 1'b0;
      late_gap_count <= GapWidth'(GapCycles);
      read_phase_start <= 1'b0;
    end else begin
      mode <= mode_next;
      mode_exit <= exit_next;
      read_phase_start <= exit_next == ExitP1;

      if (column_switch) begin
        switch_seen <= 1'b0;
        idle_cycles <= '0;
      end else if (mode_column) begin
        switch_seen <= 1'b1;
        idle_cycles <= '0;
      end else if (!hold && idle_cycles != IdleWidth'(ModeIdleCycles)) begin
        // a held bus is not a starved phase, or W4 would follow every update
        idle_cycles <= idle_cycles + 1'b1;
      end

      if (exit_next == ExitP1) prep_cycles <= '0;
      else if (mode == ModePrep && !hold && prep_cycles != PrepWidth'(PrepLimit))
        prep_cycles <= prep_cycles + 1'b1;

      // Batch bits show a cycle after the forming, and the late bits are registered there. A batch
      // that U took to Read is kept from the wm_high cut as a late one is, because its read is
      // urgent below LateAge when age_cap is programmed low. The flag follows the first Read
      // cycle, in which switch_ok cannot hold yet.
      if (mode_exit == ExitU && mode == ModeRead && !batch_drop) late_batch <= 1'b1;
      else late_batch <= !batch_form && !batch_drop && batch_any && (late_batch || batch_late);

      // the LateGap wait starts where a W5 phase returns to Write
      if (batch_form) batch_by_late <= exit_next == ExitW5;
      else if (batch_drop) batch_by_late <= 1'b0;

      if (batch_drop && batch_by_late) late_gap_count <= '0;
      else if (!late_gap_ok) late_gap_count <= late_gap_count + 1'b1;
    end
  end

  // a phase that the scrub read alone made due, until the mode returns to Write
  if (CFG.ecc != 0) begin : g_scrub_phase
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) scrub_phase <= 1'b0;
      else if (batch_form) scrub_phase <= exit_next == ExitP1 && !host_due && !update_due;
      else if (mode_next == ModeWrite) scrub_phase <= 1'b0;
    end
  end else begin : g_no_scrub_phase
    assign scrub_phase = 1'b0;
  end

  // Update preparation: Drain from the edge after the request, the update's phase, then Done, in
  // which the drain is reported and no read phase starts. The deadlines bound Drain and Phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_state   <= UpdIdle;
      update_drained <= 1'b0;
      drain_fresh    <= 1'b0;
    end else begin
      if (!update_prepare) begin
        update_state <= UpdIdle;
      end else begin
        unique case (update_state)
          UpdIdle: update_state <= UpdDrain;
          UpdDrain: begin
            if (update_takes) begin
              update_state <= UpdPhase;
            end else if (!batch_form && !host_any && !own_busy &&
                         write_count <= WqCountWidth'(policy.wm_low)) begin
              update_state <= UpdDone;
            end
          end
          UpdPhase: begin
            if (mode_next == ModeWrite || (mode == ModeRead && !batch_any)) begin
              update_state <= UpdDone;
            end
          end
          default: update_state <= UpdDone;
        endcase
      end
      // the phase under way at the request formed before Drain, so it does not count
      if (update_state != UpdDrain) drain_fresh <= 1'b1;
      else if (batch_form) drain_fresh <= 1'b0;

      update_drained <= update_prepare && update_done && mode_next == mode &&
          (mode == ModeWrite || (mode == ModeRead && !host_any)) &&
          (write_count <= WqCountWidth'(policy.wm_low));
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // +sched_switches lists the switches
  bit trace;
  initial trace = $test$plusargs("sched_switches");
  always @(posedge clk) begin
    if (trace && rst_n && exit_next != ExitNone) begin
      $display("sched %t: %s, write count %0d, read count %0d, batch %0d", $time, exit_next.name(),
               write_count, read_count, batch_any);
    end
  end

  // no two column-mode switches within ModeIdleCycles cycles without a column command between
  eph_mode_switch_after_column :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) column_switch |-> switch_ok);

  // a read phase starts only when it is admitted, or as the update's phase
  eph_mode_read_phase_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exit_next == ExitP1 |-> (admit && !update_prepare) || update_due);

  // read-phase bound: a due read phase leaves Write in the next cycle
  eph_mode_read_phase_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode == ModeWrite && !hold && !urgent_held && (phase_due || update_due) |=> mode == ModePrep);

  // Prep bound: Prep ends in the first free cycle after PrepLimit unheld cycles in Prep
  eph_mode_prep_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode == ModePrep && prep_cycles >= PrepWidth'(PrepLimit) && !hold && !urgent_held |=>
      mode != ModePrep);

  // a Prep phase with no batch read ends in its next cycle
  eph_mode_prep_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode == ModePrep && !batch_any && !hold && !urgent_held |=> mode != ModePrep);

  // capture bound: critical capture ends a read phase once a write is a ready hit
  eph_mode_capture_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode == ModeRead && capture_critical && write_hit && switch_ok && !hold && !urgent_held |=>
      mode == ModeWrite);

  // urgent bound: an urgent ready hit of the other mode ends a phase free to switch
  eph_mode_urgent_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      urgent_other && switch_ok && !hold |-> exit_next != ExitNone);

  // late-read bound: a late read ends a write phase free to switch, once LateGap has passed
  eph_mode_late_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode == ModeWrite && read_late && switch_ok && !hold && !urgent_held && !capture_pressure &&
      !update_done && late_gap_ok |=> mode == ModeRead || mode == ModePrep);

  eph_mode_late_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      batch_drop && batch_by_late |=> !late_gap_ok);

  eph_mode_late_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exit_next == ExitW5 |-> read_late && !capture_pressure && late_gap_ok);

  // a batch with a late read returns to Write only on pressure, urgency or once it is served
  eph_mode_late_batch_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      late_batch && mode_next == ModeWrite && mode != ModeWrite |->
      exit_next == ExitU || (exit_next inside {ExitP3, ExitR3} && capture_pressure) ||
      (exit_next inside {ExitP3, ExitR2} && !batch_any));

  eph_mode_late_batch_prep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode == ModePrep && late_batch && batch_any && switch_ok && !hold && !urgent_held |=>
      mode == ModeRead);

  eph_mode_late_batch_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mode == ModeWrite |-> !late_batch);

  // one read phase for each update
  eph_mode_update_one_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_done |-> !(exit_next inside {ExitP1, ExitW3, ExitW4}));

  // a phase made due by the scrub read alone forms only while no host read waits
  eph_mode_scrub_phase_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exit_next == ExitP1 && !host_due && !update_due |-> scrub_wanted && !host_any);

  // no ordinary phase and no update's phase beside a REFsb of capture's index, unless forced
  eph_mode_own_busy_no_p1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exit_next == ExitP1 && own_busy |-> update_due && update_force);

  eph_mode_own_busy_ordinary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_prepare && update_state == UpdDrain && batch_form && exit_next != ExitP1 && own_busy
      |=> !update_prepare || update_state == UpdDrain);

  eph_mode_own_busy_drain_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_prepare && update_state == UpdDrain && own_busy && !batch_form |=>
      !update_prepare || update_state == UpdDrain);

  // a batch read is a pending read, so Read never needs an exit for an empty read queue
  eph_mode_batch_reads_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) batch_any |-> read_any);

  eph_mode_drained_out_of_prep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) update_drained |-> mode != ModePrep);
`endif

endmodule

module eph_sched_mode_formal
  import eph_pkg::*;
  import eph_sched_pkg::*;
(
    input logic clk,
    input logic hold,
    input logic write_hit,
    input logic write_any,
    input logic [2:0] write_count,
    input logic read_hit,
    input logic read_any,
    input logic host_hit,
    input logic host_any,
    input logic read_due,
    input logic [2:0] read_count,
    input logic batch_any,
    input logic batch_all_hit,
    input logic owner_valid,
    input logic owner_read,
    input logic owner_hit,
    input logic capture_pressure,
    input logic update_prepare,
    input logic read_cut,
    input logic read_late,
    input logic batch_late,
    input logic [2:0] eligible_count,
    input logic [2:0] read_fit,
    input logic [2:0] update_fit,
    input logic headroom_low,
    input logic ref_due_hold,
    input logic update_force,
    input logic own_busy,
    input logic scrub_wanted,
    input logic col_issue_valid,
    input logic col_issue_write,
    input logic [2:0] wm_low,
    input logic [2:0] wm_high,
    input logic [2:0] batch_count,
    input logic [2:0] batch_min
);

  // LateGap shortened to keep the proof small, still longer than the idle limit
  localparam int FormalGap = 20;

  localparam eph_cfg_t Small = '{
      num_streams: 3,
      fifo_depth: 4,
      ts_width: 8,
      record_width: 32,
      wq_depth: 4,
      rq_depth: 4,
      ret_depth: 4,
      row_bits: 4,
      axi_id_width: 1,
      axi_max_reads: 2,
      axi_max_writes: 2,
      init_depth: 4,
      tag_width: 2,
      age_width: 4,
      ecc: 1,
      rmw_max: 4,
      ranks: 1
  };

  logic rst_n;
  logic in_reset = 1'b1;
  always_ff @(posedge clk) in_reset <= 1'b0;
  assign rst_n = !in_reset;

  eph_policy_t policy;
  always_comb begin
    policy = '0;
    policy.wm_low = 7'(wm_low);
    policy.wm_high = 7'(wm_high);
    policy.batch_count = 6'(batch_count);
    policy.batch_min = 6'(batch_min);
  end

  eph_mode_e mode;
  logic mode_write;
  logic switch_ok;
  logic batch_form;
  logic batch_drop;
  logic [2:0] batch_size;
  logic [1:0] update_step;
  logic read_phase_start;
  logic update_drained;
  logic update_open;
  eph_mode_exit_e mode_exit;
  logic scrub_phase;

  eph_sched_mode #(
      .CFG(Small),
      .GapCycles(FormalGap)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .hold(hold),
      .write_hit(write_hit),
      .write_any(write_any),
      .write_count(write_count),
      .read_hit(read_hit),
      .read_any(read_any),
      .host_hit(host_hit),
      .host_any(host_any),
      .read_due(read_due),
      .read_count(read_count),
      .batch_any(batch_any),
      .batch_all_hit(batch_all_hit),
      .owner_valid(owner_valid),
      .owner_read(owner_read),
      .owner_hit(owner_hit),
      .capture_pressure(capture_pressure),
      .update_prepare(update_prepare),
      .read_cut(read_cut),
      .read_late(read_late),
      .batch_late(batch_late),
      .eligible_count(eligible_count),
      .read_fit(read_fit),
      .update_fit(update_fit),
      .headroom_low(headroom_low),
      .ref_due_hold(ref_due_hold),
      .update_force(update_force),
      .own_busy(own_busy),
      .scrub_wanted(scrub_wanted),
      .col_issue_valid(col_issue_valid),
      .col_issue_write(col_issue_write),
      .mode(mode),
      .mode_write(mode_write),
      .switch_ok(switch_ok),
      .batch_form(batch_form),
      .batch_drop(batch_drop),
      .batch_size(batch_size),
      .read_phase_start(read_phase_start),
      .update_drained(update_drained),
      .update_open(update_open),
      .update_step(update_step),
      .mode_exit(mode_exit),
      .scrub_phase(scrub_phase)
  );

  // consistent summaries and a legal policy held constant
  logic [2:0] wm_low_first;
  logic [2:0] wm_high_first;
  logic [2:0] batch_count_first;
  logic [2:0] batch_min_first;
  always_ff @(posedge clk) begin
    if (in_reset) begin
      wm_low_first <= wm_low;
      wm_high_first <= wm_high;
      batch_count_first <= batch_count;
      batch_min_first <= batch_min;
    end
  end

  always_comb begin
    assume (!write_hit || write_any);
    assume (write_any == (write_count != 0));
    assume (write_count <= 3'd4);
    assume (!read_hit || read_any || batch_any);
    assume (!host_hit || read_hit);
    assume (!host_any || read_any);
    assume (!read_due || host_any);
    assume (host_any == (read_count != 0));
    assume (!scrub_wanted || (read_any && !host_any));
    assume (read_count <= 3'd4);
    assume (!batch_any || read_any);
    assume (!batch_all_hit || batch_any);
    assume (!owner_hit || owner_valid);
    assume (!(owner_valid && owner_read) || host_any);
    assume (!(owner_valid && !owner_read) || write_any);
    assume (!(owner_hit && owner_read) || host_hit);
    assume (!(owner_hit && !owner_read) || write_hit);
    assume (eligible_count <= read_count);
    assume (!read_cut || host_any);
    assume (!read_late || eligible_count != 0);
    // the per-entry late bits are free, only a batch read can carry one
    assume (!batch_late || (batch_any && mode != ModeWrite));
    assume (read_fit <= 3'd4 && update_fit <= 3'd4);
    assume (wm_low < wm_high && wm_high <= 3'd4 && batch_count != 0 && batch_min <= 3'd4);
    if (!in_reset) begin
      assume (wm_low == wm_low_first && wm_high == wm_high_first);
      assume (batch_count == batch_count_first && batch_min == batch_min_first);
    end
  end

  // checks
  logic held;
  logic admitted;
  logic update_room;
  logic update_ready;
  logic p1_allowed;
  logic capture_critical;
  logic mode_write_prev;
  eph_mode_e mode_prev;
  logic column_between;
  logic [6:0] since_switch;
  logic due_prev;
  logic host_any_prev;
  logic update_due_prev;
  logic allowed_prev;
  logic done_write_prev;
  logic [1:0] step_prev;
  logic form_prev;
  logic [2:0] size_prev;
  logic [2:0] fit_prev;
  logic update_ready_prev;
  logic empty_prev;
  logic [6:0] prep_age;
  logic prep_over_prev;
  logic prep_empty_prev;
  logic late_batch;
  logic w5_phase;
  logic w5_end;
  logic [8:0] late_gap;
  logic late_gap_ok;
  logic w5_seen;
  logic [8:0] since_w5;
  logic late_return_prev;
  logic late_exit_pressure;
  logic late_exit_empty;
  logic [6:0] late_wait;
  logic [6:0] critical_wait;
  logic [6:0] urgent_write_wait;
  logic [6:0] urgent_read_wait;
  logic own_busy_prev;
  logic force_prev;
  logic room_prev;
  logic prepare_prev;
  logic drain_formed;
  logic write_cause_prev;

  assign held = hold || (owner_hit && owner_read != mode_write);
  // the admission rule, the update's phase and what a P1 may be
  assign admitted = read_fit >= ((batch_min == 0) ? 3'd1 : batch_min) && !capture_pressure &&
      !headroom_low && !ref_due_hold && !own_busy;
  assign update_room = update_fit >= eligible_count && !own_busy;
  assign update_ready = update_step == 2'd1 && eligible_count != 0 && !capture_pressure &&
      (update_room || update_force);
  assign p1_allowed = (admitted && !update_prepare) || update_ready;
  assign capture_critical = (write_count >= wm_high && !late_batch) || capture_pressure;

  // the return to Write that ends a W5 phase, whose first Read cycle shows ExitW5
  assign w5_end = batch_drop && (w5_phase || mode_exit == ExitW5);
  assign late_gap_ok = late_gap >= 9'(FormalGap);

  always_ff @(posedge clk) begin
    if (in_reset) begin
      mode_write_prev <= 1'b0;
      mode_prev <= ModeRead;
      column_between <= 1'b1;
      since_switch <= '1;
      due_prev <= 1'b0;
      host_any_prev <= 1'b0;
      update_due_prev <= 1'b0;
      allowed_prev <= 1'b0;
      done_write_prev <= 1'b0;
      step_prev <= '0;
      form_prev <= 1'b0;
      size_prev <= '0;
      fit_prev <= '0;
      update_ready_prev <= 1'b0;
      empty_prev <= 1'b0;
      prep_age <= '0;
      prep_over_prev <= 1'b0;
      prep_empty_prev <= 1'b0;
      late_batch <= 1'b0;
      w5_phase <= 1'b0;
      late_gap <= 9'(FormalGap);
      w5_seen <= 1'b0;
      since_w5 <= '1;
      late_return_prev <= 1'b0;
      late_exit_pressure <= 1'b0;
      late_exit_empty <= 1'b0;
      late_wait <= '0;
      critical_wait <= '0;
      urgent_write_wait <= '0;
      urgent_read_wait <= '0;
      own_busy_prev <= 1'b0;
      force_prev <= 1'b0;
      room_prev <= 1'b0;
      prepare_prev <= 1'b0;
      drain_formed <= 1'b0;
      write_cause_prev <= 1'b0;
    end else begin
      mode_write_prev <= mode_write;
      mode_prev <= mode;
      if (mode_write != mode_write_prev) begin
        column_between <= 1'b0;
        since_switch <= 7'(!hold);
      end else if (since_switch != '1) begin
        since_switch <= since_switch + 7'(!hold);
      end
      if (col_issue_valid && col_issue_write == mode_write) column_between <= 1'b1;

      // an admitted due read phase, a cut read included, or the update's phase, in Write with
      // nothing holding the machine
      due_prev <= mode == ModeWrite && !held && (scrub_wanted || host_any && eligible_count != 0 &&
          (read_due || read_count >= batch_count || read_cut)) && !update_prepare && admitted;
      host_any_prev <= host_any;
      update_due_prev <= mode == ModeWrite && !held && update_ready;
      allowed_prev <= p1_allowed;
      done_write_prev <= update_prepare && update_step == 2'd3 && mode == ModeWrite && !held &&
          !(owner_valid && owner_hit && owner_read);
      step_prev <= update_step;
      form_prev <= batch_form;
      size_prev <= batch_size;
      fit_prev <= read_fit;
      update_ready_prev <= update_ready;
      empty_prev <= mode_write ? !write_any : !read_any;

      if (mode != ModePrep) prep_age <= '0;
      else if (!hold && prep_age != '1) prep_age <= prep_age + 1'b1;
      prep_over_prev <= mode == ModePrep && prep_age >= 7'(PrepLimit) && !held;
      prep_empty_prev <= mode == ModePrep && !batch_any && !held;
      // a batch holding a late read or taken to Read by U, and the LateGap wait after a W5 phase
      if (mode_exit == ExitU && mode == ModeRead && !batch_drop) late_batch <= 1'b1;
      else late_batch <= !batch_form && !batch_drop && batch_any && (late_batch || batch_late);
      if (mode_exit == ExitW5) w5_phase <= 1'b1;
      else if (mode == ModeWrite) w5_phase <= 1'b0;
      if (w5_end) late_gap <= '0;
      else if (!late_gap_ok) late_gap <= late_gap + 1'b1;
      if (mode_exit == ExitW5) begin
        w5_seen  <= 1'b1;
        since_w5 <= 9'd1;
      end else if (since_w5 != '1) begin
        since_w5 <= since_w5 + 1'b1;
      end

      // how a phase with a late batch may end
      late_return_prev <= late_batch && batch_drop;
      late_exit_pressure <= capture_pressure;
      late_exit_empty <= !batch_any;

      // a late read waits outside Read while nothing excuses it
      late_wait <= (((mode == ModeWrite && read_late && !capture_pressure && update_step != 2'd3 &&
                      late_gap_ok) || (mode == ModePrep && late_batch && batch_any)) && !held &&
                    late_wait != '1) ? late_wait + 1'b1 : '0;

      critical_wait <= (mode == ModeRead && capture_critical && write_hit && !held &&
                        critical_wait != '1) ? critical_wait + 1'b1 : '0;

      // P1 and P3 restart the wait of an urgent read
      urgent_write_wait <= (mode == ModeRead && owner_hit && !owner_read && !hold &&
                            urgent_write_wait != '1) ? urgent_write_wait + 1'b1 : '0;
      urgent_read_wait <= (mode != ModeRead && mode == mode_prev && owner_hit && owner_read &&
                           !hold && urgent_read_wait != '1) ? urgent_read_wait + 1'b1 : '0;

      // the update's step against the REFsb of capture's index
      own_busy_prev <= own_busy;
      force_prev <= update_force;
      room_prev <= update_room;
      prepare_prev <= update_prepare;
      drain_formed <= update_step == 2'd1 && (drain_formed || batch_form);

      // what may end a read phase: the batch done, capture, or an urgent write
      write_cause_prev <= write_hit && (!batch_any || capture_critical) ||
          (owner_hit && !owner_read);
    end
  end

  always_comb begin
    if (!in_reset) begin
      // switch rule
      if (mode_write != mode_write_prev)
        assert (column_between || empty_prev || since_switch > 7'(ModeIdleCycles));
      // read-phase bound, for ordinary and update phases
      if (due_prev || update_due_prev) assert (mode == ModePrep);
      // a read phase starts only when admitted, or as the update's phase
      if (read_phase_start) assert (mode == ModePrep && allowed_prev);
      // an ordinary P1 takes the reads that the room covers, every other batch every eligible read
      if (form_prev && mode_prev == ModeWrite && mode == ModePrep && !update_ready_prev)
        assert (size_prev == fit_prev);
      else if (form_prev) assert (size_prev == '1);
      // Done takes no read phase unless an urgent read forces one
      if (done_write_prev) assert (mode == ModeWrite);
      // a phase of the scrub read alone starts only while no host read waits, and ends with it
      if (read_phase_start && scrub_phase) assert (!host_any_prev);
      if (scrub_phase) assert (mode != ModeWrite);
      // Prep bound
      if (prep_over_prev) assert (mode != ModePrep);
      // a Prep phase without a batch read holds the bus for no cycle
      if (prep_empty_prev) assert (mode == ModeWrite && mode_exit == ExitP3);
      // late-read bound: W5, or P2 on a late batch
      assert (late_wait <= 7'(ModeIdleCycles + 1));
      if (mode_exit == ExitW5) assert (late_gap_ok);
      if (mode_exit == ExitW5 && w5_seen) assert (since_w5 >= 9'(FormalGap));
      // a late batch returns to Write on pressure, urgency or empty
      if (late_return_prev)
        assert (mode_exit == ExitU ||
                (mode_exit inside {ExitP3, ExitR3} && (late_exit_pressure || late_exit_empty)) ||
                (mode_exit == ExitR2 && late_exit_empty));
      assert (critical_wait <= 7'(ModeIdleCycles + 1));
      assert (urgent_write_wait <= 7'(ModeIdleCycles + 1));
      assert (urgent_read_wait <= 7'(ModeIdleCycles + 1));
      // an update's drain is reported only in Done, and never in Prep
      if (update_drained) assert (mode != ModePrep && step_prev == 2'd3);
    end
  end

  // REFsb of capture's index: no P1 beside it but the forced update's, no phase formed beside it
  // is the update's, and the drain does not end under it
  eph_formal_own_busy_no_p1 :
  assert property (@(posedge clk) in_reset || !read_phase_start || !own_busy_prev ||
                   (step_prev == 2'd1 && force_prev));
  eph_formal_update_phase_room :
  assert property (@(posedge clk) in_reset || !(step_prev == 2'd1 && update_step == 2'd2) ||
                   (form_prev && (room_prev || (read_phase_start && force_prev))));
  eph_formal_update_phase_taken :
  assert property (@(posedge clk) in_reset || !(step_prev == 2'd1 && form_prev && room_prev &&
                                                prepare_prev) || update_step == 2'd2);
  eph_formal_drain_kept :
  assert property (@(posedge clk) in_reset || !(step_prev == 2'd1 && update_step == 2'd3) ||
                   (!own_busy_prev && !form_prev));
  eph_formal_update_open :
  assert property (@(posedge clk) in_reset || update_open == (update_step == 2'd1 && !drain_formed));

  // without R4, Read returns to Write only by R2, R3 or U, and Prep only by P3
  eph_formal_read_exit :
  assert property (@(posedge clk) in_reset || !(mode_prev == ModeRead && mode == ModeWrite) ||
                   (mode_exit inside {ExitR2, ExitR3, ExitU} && write_cause_prev));
  eph_formal_prep_exit :
  assert property (@(posedge clk) in_reset || !(mode_prev == ModePrep && mode == ModeWrite) ||
                   mode_exit == ExitP3);
  eph_formal_no_r4 : assert property (@(posedge clk) in_reset || 4'(mode_exit) != 4'd8);

endmodule

module eph_init_seq
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault
) (
    input logic clk,
    input logic rst_n,
    // only the refresh and write recovery spacings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_timing_t timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input eph_policy_t policy,

    // init table player
    input logic start,
    input logic [6:0] length,
    input logic table_write_en,
    input logic [5:0] table_index,
    input logic [1:0] table_word,
    // bits above each word's field are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] table_write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] table_read_data,
    output logic busy,
    // a RUN_INIT accepted and its table not yet playing
    output logic waiting,
    output logic done,
    output logic phy_ready,
    output eph_dfi_cmd_t [DfiPhases-1:0] cmd,
    // cmd is the DFI command bus; low until the scheduler has been seen quiet after the launch
    output logic drive,
    output logic init_active,

    // bank changes played from the table, and the timer flush after it
    output logic init_evt_valid,
    output eph_bank_evt_t init_evt,
    output logic init_flush,

    // power states
    input  logic power_active,
    input  logic refresh_at_limit,
    output logic update_busy,
    output logic ctrl_due,

    // update preparation and quiesce
    output logic update_prepare,
    output logic update_force,
    input  logic update_drained,
    output logic sched_hold,
    input  logic sched_quiet,
    input  logic data_quiet,

    // DFI init and update
    output logic dfi_init_start,
    input  logic dfi_init_complete,
    output logic dfi_ctrlupd_req,
    input  logic dfi_ctrlupd_ack,
    input  logic dfi_phyupd_req,
    output logic dfi_phyupd_ack,
    output logic update_timeout_event
);

  localparam int Depth = CFG.init_depth;
  localparam int Rows = (Depth + DfiPhases - 1) / DfiPhases;
  localparam int RowIndexWidth = $clog2(Rows + 2);
  localparam int RowSlots = 2 ** RowIndexWidth;
  localparam int OffsetWidth = 17;
  localparam int EventDepth = 4;
  localparam int EventCountWidth = $clog2(EventDepth + 1);
  localparam int EventPtrWidth = $clog2(EventDepth);
  localparam int DataWidth = 8;

  typedef struct packed {
    logic [15:0] delay;
    logic [DfiAddrWidth-1:0] addr;
    logic [BankIndexBits-1:0] bank;
    logic [BankGroupBits-1:0] bg;
    logic [3:0] cmd;
  } entry_t;

  typedef entry_t [DfiPhases-1:0] row_t;

  entry_t table_q[Depth];

  row_t [1:0] window;
  logic [RowIndexWidth-1:0] fetch_row;
  logic [1:0] position;
  logic [6:0] remaining;
  logic [OffsetWidth-1:0] offset;
  logic active;

  logic in_run;
  logic [6:0] run_length;
  logic [6:0] run_remaining;
  logic [OffsetWidth-1:0] run_offset;
  logic [1:0] run_position;
  logic [DfiPhases-1:0][2:0] window_slot;
  entry_t [DfiPhases-1:0] upcoming;
  logic [DfiPhases-1:0] fire;
  logic [DfiPhases-1:0][3:0] slot;
  logic [DfiPhases-1:0][OffsetWidth-1:0] end_offset;
  logic [2:0] fired;
  logic [2:0] advanced_position;
  logic [6:0] remaining_next;
  logic [OffsetWidth-1:0] offset_next;
  logic active_next;
  eph_dfi_cmd_t [DfiPhases-1:0] cmd_next;
  row_t table_rows[RowSlots];
  row_t fetched;
  logic [1:0] last_fired;

  logic update_hold;
  logic init_complete_seen;

  logic start_pending;
  logic launch;
  logic paused;
  logic init_quiet;
  logic flush_pending;
  logic [OffsetWidth-1:0] quiesce;
  logic settling;
  logic [DfiPhases-1:0][DataWidth-1:0] data_end;
  logic [DataWidth-1:0] data_left;
  logic [DataWidth-1:0] data_next;

  eph_bank_evt_t events_q[EventDepth];
  logic [EventPtrWidth-1:0] event_head;
  logic [EventCountWidth-1:0] event_count;
  logic [EventCountWidth-1:0] event_space;
  logic [DfiPhases-1:0] carries_event;
  logic [DfiPhases-1:0][EventCountWidth-1:0] events_before;
  logic [EventCountWidth-1:0] events_fired;
  eph_bank_evt_t [DfiPhases-1:0] upcoming_event;

  // A wait of zero is played as one clock, since two entries cannot share a slot.
  function automatic logic [OffsetWidth-1:0] spacing(input logic [15:0] delay);
    return (delay == '0) ? OffsetWidth'(1) : OffsetWidth'(delay);
  endfunction

  // table storage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Depth; i++) begin
        table_q[i] <= '0;
      end
    end else if (table_write_en && (32'(table_index) < Depth)) begin
      unique case (table_word)
        2'd0: begin
          table_q[table_index].cmd  <= table_write_data[3:0];
          table_q[table_index].bg   <= table_write_data[6:4];
          table_q[table_index].bank <= table_write_data[9:8];
        end
        2'd1: table_q[table_index].addr <= table_write_data[DfiAddrWidth-1:0];
        2'd2: table_q[table_index].delay <= table_write_data[15:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    table_read_data = '0;
    if (32'(table_index) < Depth) begin
      unique case (table_word)
        2'd0: begin
          table_read_data[3:0] = table_q[table_index].cmd;
          table_read_data[6:4] = table_q[table_index].bg;
          table_read_data[9:8] = table_q[table_index].bank;
        end
        2'd1: table_read_data[DfiAddrWidth-1:0] = table_q[table_index].addr;
        2'd2: table_read_data[15:0] = table_q[table_index].delay;
        default: ;
      endcase
    end
  end

  // A RUN_INIT accepted in power-down or self-refresh, or during an update, waits here
  // until the bus is active and the update has ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
    end else begin
      start_pending <= (start || start_pending) && !launch;
    end
  end

  assign launch = (start || start_pending) && !active && power_active && !update_hold;

  // The start cycle itself is covered by the register unit's own command pulse. From the next
  // cycle start_pending holds up to and through the launch, and busy follows the launch.
  assign waiting = start_pending;

  // The scheduler's last refresh or write may still be running at launch. The first entry waits
  // until the scheduler and the data path are quiet, as for an update, and then out both.
  assign quiesce = OffsetWidth'(timing.trfc) + OffsetWidth'(timing.tcwl) + OffsetWidth'(8) +
      OffsetWidth'(timing.twr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settling <= 1'b0;
    end else begin
      settling <= launch || (settling && !(sched_quiet && data_quiet));
    end
  end

  // run setup
  assign in_run = launch || active;
  assign run_length = (32'(length) > Depth) ? 7'(Depth) : length;
  assign run_remaining = launch ? run_length : remaining;
  assign run_offset = launch ? quiesce : offset;
  assign run_position = launch ? '0 : position;

  // entries due in the cycle being prepared, up to one per slot
  always_comb begin
    for (int k = 0; k < DfiPhases; k++) begin
      window_slot[k] = 3'(run_position) + 3'(k);
      upcoming[k] = window[window_slot[k][2]][window_slot[k][1:0]];
    end
  end

  // bank commands of the upcoming entries, as the scheduler's bank table takes them
  always_comb begin
    for (int k = 0; k < DfiPhases; k++) begin
      carries_event[k] = upcoming[k].cmd inside {CmdAct, CmdPre, CmdPreab, CmdRefab};
      upcoming_event[k] = '{
          act: upcoming[k].cmd == CmdAct,
          all: upcoming[k].cmd inside {CmdPreab, CmdRefab},
          bank: eph_bank_id(upcoming[k].bg, upcoming[k].bank),
          row: upcoming[k].addr[RowBits-1:0]
      };
    end
  end

  // the pop of this cycle frees its slot for a push on the same edge
  assign event_space = EventCountWidth'(EventDepth) - event_count +
      EventCountWidth'(event_count != '0);

  // An update holds the next entry once the current wait has passed. An entry whose bank event
  // finds the event FIFO full waits too, which only lengthens a wait.
  always_comb begin
    fire = '0;
    slot = '0;
    events_before = '0;
    for (int k = 0; k < DfiPhases; k++) begin
      if (k == 0) begin
        slot[k] = (run_offset < OffsetWidth'(DfiPhases)) ? 4'(run_offset) : 4'(DfiPhases);
        fire[k] = in_run && !settling && !update_hold && (run_remaining != '0) &&
            (slot[k] < 4'(DfiPhases)) &&
            (!carries_event[k] || (event_space != '0));
      end else begin
        slot[k] = slot[k-1] + ((spacing(upcoming[k-1].delay) < OffsetWidth'(DfiPhases)) ?
                               4'(spacing(upcoming[k-1].delay)) : 4'(DfiPhases));
        events_before[k] = events_before[k-1] + EventCountWidth'(carries_event[k-1]);
        fire[k] = fire[k-1] && (32'(run_remaining) > k) && (slot[k] < 4'(DfiPhases)) &&
            (!carries_event[k] || (events_before[k] < event_space));
      end
      end_offset[k] = OffsetWidth'(slot[k]) + spacing(upcoming[k].delay);
    end
  end

  always_comb begin
    fired = '0;
    for (int k = 0; k < DfiPhases; k++) begin
      fired = fired + 3'(fire[k]);
    end
  end

  assign last_fired = 2'(fired - 3'd1);

  always_comb begin
    offset_next = '0;
    if (launch || settling) begin
      offset_next = run_offset;
    end else if (fired == '0) begin
      if (run_offset > OffsetWidth'(DfiPhases)) begin
        offset_next = run_offset - OffsetWidth'(DfiPhases);
      end
    end else if (end_offset[last_fired] > OffsetWidth'(DfiPhases)) begin
      offset_next = end_offset[last_fired] - OffsetWidth'(DfiPhases);
    end
  end

  // cycles, from the next one on, in which the data of a played MRR may still be on the bus
  always_comb begin
    data_next = (data_left != '0) ? data_left - 1'b1 : '0;
    for (int k = 0; k < DfiPhases; k++) begin
      unique case (upcoming[k].cmd)
        CmdMrr:  data_end[k] = DataWidth'((10'(slot[k]) + 10'(timing.tcl) + 10'd11) >> 2);
        default: data_end[k] = '0;
      endcase
      if (fire[k] && (data_end[k] > data_next)) begin
        data_next = data_end[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left <= '0;
    end else begin
      data_left <= data_next;
    end
  end

  assign remaining_next = run_remaining - 7'(fired);
  assign advanced_position = 3'(run_position) + fired;
  assign active_next = in_run && ((remaining_next != '0) || (offset_next != '0));

  always_comb begin
    for (int phase = 0; phase < DfiPhases; phase++) begin
      cmd_next[phase] = '{cmd: CmdNop, bg: '0, bank: '0, addr: '0};
      for (int k = 0; k < DfiPhases; k++) begin
        if (fire[k] && (slot[k] == 4'(phase))) begin
          cmd_next[phase] = '{
              cmd: eph_cmd_e'(upcoming[k].cmd),
              bg: upcoming[k].bg,
              bank: upcoming[k].bank,
              addr: upcoming[k].addr
          };
        end
      end
    end
  end

  // table seen as rows of four, zero past the last entry
  always_comb begin
    for (int row = 0; row < RowSlots; row++) begin
      for (int k = 0; k < DfiPhases; k++) begin
        table_rows[row][k] = ((DfiPhases * row + k) < Depth) ? table_q[DfiPhases*row+k] : '0;
      end
    end
  end

  assign fetched = table_rows[fetch_row];

  // The window holds rows 0 and 1 whenever the player is idle, so a launch
  // needs no table read on that path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
      fetch_row <= RowIndexWidth'(2);
      position <= '0;
      remaining <= '0;
      offset <= '0;
      active <= 1'b0;
    end else if (!in_run) begin
      window[0] <= table_rows[0];
      window[1] <= table_rows[1];
      fetch_row <= RowIndexWidth'(2);
      position <= '0;
      remaining <= '0;
      offset <= '0;
      active <= 1'b0;
    end else begin
      if (advanced_position[2]) begin
        window[0] <= window[1];
        window[1] <= fetched;
        fetch_row <= fetch_row + 1'b1;
      end
      position <= advanced_position[1:0];
      remaining <= remaining_next;
      offset <= offset_next;
      active <= active_next;
    end
  end

  // command slots and status
  // The player takes the DFI command bus only once settling has seen the scheduler quiet. Until
  // then the scheduler keeps the bus, so a command that select 3 placed up to the launch cycle
  // still reaches the DFI. No entry fires before then, because the quiesce wait starts after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd  <= '0;
      busy <= 1'b0;
      drive <= 1'b0;
      done <= 1'b0;
      paused <= 1'b0;
    end else begin
      cmd  <= cmd_next;
      busy <= in_run;
      drive <= in_run && !launch && !settling;
      if (busy && !in_run) begin
        done <= 1'b1;
      end
      paused <= in_run && update_hold && (fired == '0) && (data_next == '0);
    end
  end

  // A paused table has its last command and data behind it. Its wait goes on counting.
  assign init_quiet = !busy || paused;

  // bank event FIFO, up to one push per slot and one pop per cycle
  assign events_fired = (fired == '0) ? '0 :
      (events_before[last_fired] + EventCountWidth'(carries_event[last_fired]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_head  <= '0;
      event_count <= '0;
    end else begin
      event_head  <= event_head + EventPtrWidth'(event_count != '0);
      event_count <= event_count - EventCountWidth'(event_count != '0) + events_fired;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < DfiPhases; k++) begin
      if (fire[k] && carries_event[k]) begin
        events_q[event_head+EventPtrWidth'(event_count)+EventPtrWidth'(events_before[k])] <=
            upcoming_event[k];
      end
    end
  end

  assign init_evt_valid = event_count != '0;
  assign init_evt = events_q[event_head];

  // the flush follows the last wait once every event has reached the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
      init_flush <= 1'b0;
    end else begin
      init_flush <= 1'b0;
      if (busy && !in_run) begin
        flush_pending <= 1'b1;
      end else if (flush_pending && (event_count == '0)) begin
        flush_pending <= 1'b0;
        init_flush <= 1'b1;
      end
    end
  end

  assign init_active = start || start_pending || in_run || busy || flush_pending || init_flush ||
      (event_count != '0);

  // DFI init handshake, once per reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_init_start <= 1'b0;
      init_complete_seen <= 1'b0;
      phy_ready <= 1'b0;
    end else begin
      phy_ready <= dfi_init_complete;
      init_complete_seen <= init_complete_seen || dfi_init_complete;
      dfi_init_start <= !(init_complete_seen || dfi_init_complete);
    end
  end

  eph_phy_update u_phy_update (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .init_active(init_active),
      .init_quiet(init_quiet),
      .init_done(done),
      .power_active(power_active),
      .refresh_at_limit(refresh_at_limit),
      .update_prepare(update_prepare),
      .update_force(update_force),
      .update_drained(update_drained),
      .hold(update_hold),
      .sched_quiet(sched_quiet),
      .data_quiet(data_quiet),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .timeout_event(update_timeout_event),
      .busy(update_busy),
      .ctrl_due(ctrl_due)
  );

  // the hold stays on until the flush has reached the timing engine
  assign sched_hold = launch || busy || flush_pending || init_flush || (event_count != '0) ||
      update_hold;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  eph_init_seq_cmd_only_driving :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !drive |-> (cmd[0].cmd == CmdNop) && (cmd[1].cmd == CmdNop) && (cmd[2].cmd == CmdNop) &&
      (cmd[3].cmd == CmdNop));
  // the bus passes to the player only from a quiet scheduler, and back only under the hold
  eph_init_seq_drive_after_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(drive) |-> $past(sched_quiet, 2) && sched_hold);
  eph_init_seq_drive_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drive |-> busy && sched_hold);
  eph_init_seq_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start |-> !active && !busy);
  eph_init_seq_launch_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch |-> power_active && !update_hold);
  eph_init_seq_events_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) init_evt_valid |-> sched_hold);
  eph_init_seq_no_event_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_count <= EventCountWidth'(EventDepth));
  eph_init_seq_flush_after_events :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) init_flush |-> !init_evt_valid && !busy);
  eph_init_seq_paused_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      paused |-> (cmd[0].cmd == CmdNop) && (cmd[1].cmd == CmdNop) && (cmd[2].cmd == CmdNop) &&
      (cmd[3].cmd == CmdNop));
  eph_init_seq_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |=> done);
  eph_init_seq_no_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) table_write_en |-> !in_run);
  eph_init_seq_waiting_hands_over :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start || waiting |=> waiting || busy);
  eph_init_seq_waiting_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) waiting |-> !busy && !active);
  eph_init_seq_busy_after_run_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      busy
  ) |-> $past(
      start || waiting
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

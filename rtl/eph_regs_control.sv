module eph_regs_control
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // APB access phase
    input logic access,
    input logic write_access,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [1:0] table_word,
    output logic pslverr,

    // address decode
    input logic addr_mapped,
    input logic addr_read_only,
    input logic addr_table,
    input logic addr_staging,
    input logic addr_cmd,
    input logic addr_irq_status,
    input logic addr_irq_enable,
    input logic addr_counter_clear,

    // settings
    input logic [3:0] load_error,
    input logic arm_too_large,
    input logic spacings_differ,
    input logic refresh_differ,
    input logic timing_loaded,
    input logic scrub_empty,

    // accepted commands and writes
    output logic cmd_arm,
    output logic cmd_disarm,
    output logic cmd_force_trigger,
    output logic cmd_run_init,
    output logic load_accept,
    output logic fill_accept,
    output logic staging_write,
    output logic table_write_en,
    output logic counter_clear,

    // status
    input logic arm_ok,
    input eph_cap_state_e capture_state,
    input logic init_busy,
    input logic init_waiting,
    input logic init_done,
    input logic phy_ready,
    input logic trigger_seen,
    input logic [1:0] power_state,
    input logic update_busy,
    input logic writes_busy,
    input logic fill_busy,
    input logic cmd_fill,
    input logic refresh_owed,
    input logic reads_queued,

    // events
    input logic [CFG.num_streams-1:0] loss_event,
    input logic [CFG.num_streams-1:0] order_error_event,
    input logic trigger_event,
    input logic capture_done_event,
    input logic update_timeout_event,
    input logic [2:0] ecc_irq_set,

    // register values
    output logic [31:0] state,
    output logic [31:0] irq_status_value,
    output logic [31:0] irq_enable_value,
    output logic [ 3:0] cmd_error_value,

    output logic irq
);

  localparam bit Ecc = CFG.ecc != 0;
  localparam int IrqBits = Ecc ? 9 : 6;
  localparam int CmdBits = Ecc ? 6 : 5;

  // command bits
  localparam int CmdLoadTiming = 0;
  localparam int CmdRunInit = 1;
  localparam int CmdArm = 2;
  localparam int CmdDisarm = 3;
  localparam int CmdForceTrigger = 4;
  localparam int CmdFill = 5;

  // refusal codes
  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrLocked      = 4'd1,
    ErrTiming      = 4'd2,
    ErrRefreshMode = 4'd3,
    ErrBuffer      = 4'd4,
    ErrPolicy      = 4'd5,
    ErrNoTiming    = 4'd6,
    ErrNoInit      = 4'd7,
    ErrArmSize     = 4'd8,
    ErrNotArmed    = 4'd9,
    ErrCommand     = 4'd10
  } error_e;

  // interrupt bits
  localparam int IrqTrigger = 0;
  localparam int IrqCaptureDone = 1;
  localparam int IrqLoss = 2;
  localparam int IrqOrderError = 3;
  localparam int IrqInitDone = 4;
  localparam int IrqUpdateTimeout = 5;
  localparam int IrqEccFirst = 6;

  logic idle_or_done;
  logic settings_locked;
  logic writes_state;
  logic fill_running;
  logic table_refused;
  logic write_refused;

  logic hold_refused;
  logic rerun_refused;

  logic cmd_write;
  logic cmd_one_hot;
  error_e cmd_refusal;
  logic cmd_accept;

  error_e cmd_error;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_enable;
  logic [IrqBits-1:0] irq_set;
  logic init_busy_q;
  logic init_running;
  logic init_done_q;
  logic init_shown_busy;
  logic loss_seen;
  logic order_seen;
  logic [CFG.num_streams-1:0] loss_counted;
  logic [CFG.num_streams-1:0] order_counted;
  logic [1:0] power_shown;

  assign idle_or_done = (capture_state == CapIdle) || (capture_state == CapDone);
  // A RUN_INIT that waits for its table counts as init running. The pulse covers the cycle before
  // the player's wait flag or busy rises.
  assign init_running = init_busy || init_waiting || cmd_run_init;
  assign settings_locked = !idle_or_done || init_running;

  // Capture and host writes on both builds, and fill writes and scrub write-backs on the ECC build.
  // The capture writes' part falls a cycle before the state leaves Stopping, so Stopping holds it.
  assign writes_state = writes_busy || (capture_state == CapStopping);
  assign fill_running = Ecc && (cmd_fill || fill_busy);

  // A changed spacing, and an init table after the first, flush every timer and hold the bus. A
  // hold may not meet a queued read or a round owed, and the refresh pace and limit may change
  // only with nothing owed.
  assign hold_refused = (spacings_differ && (refresh_owed || reads_queued)) ||
      (refresh_differ && refresh_owed);
  assign rerun_refused = init_done && (refresh_owed || reads_queued);

  // command decode and refusal
  assign cmd_write = write_access && addr_cmd;
  assign cmd_one_hot = (pwdata[31:CmdBits] == '0) && $onehot(pwdata[CmdBits-1:0]);

  always_comb begin
    cmd_refusal = ErrNone;
    if (!cmd_one_hot) begin
      cmd_refusal = ErrCommand;
    end else if (pwdata[CmdLoadTiming]) begin
      if (settings_locked || writes_state || fill_running) begin
        cmd_refusal = ErrLocked;
      end else if (hold_refused) begin
        cmd_refusal = ErrLocked;
      end else begin
        cmd_refusal = error_e'(load_error);
      end
    end else if (pwdata[CmdRunInit]) begin
      if (!idle_or_done || init_running || update_busy || fill_running || rerun_refused) begin
        cmd_refusal = ErrLocked;
      end else if (!timing_loaded) begin
        cmd_refusal = ErrNoTiming;
      end else if (!phy_ready) begin
        cmd_refusal = ErrNoInit;
      end
    end else if (pwdata[CmdArm]) begin
      if (!idle_or_done || init_running || !arm_ok || fill_running) begin
        cmd_refusal = ErrLocked;
      end else if (!timing_loaded) begin
        cmd_refusal = ErrNoTiming;
      end else if (!init_done) begin
        cmd_refusal = ErrNoInit;
      end else if (arm_too_large) begin
        cmd_refusal = ErrArmSize;
      end
    end else if (pwdata[CmdDisarm]) begin
      if ((capture_state != CapArmed) && (capture_state != CapTriggered)) begin
        cmd_refusal = ErrNotArmed;
      end
    end else if (pwdata[CmdForceTrigger]) begin
      if (capture_state != CapArmed) begin
        cmd_refusal = ErrNotArmed;
      end
    end else if (Ecc) begin
      if (!idle_or_done || !init_done || init_running || writes_state || fill_running) begin
        cmd_refusal = ErrLocked;
      end else if (scrub_empty) begin
        cmd_refusal = ErrBuffer;
      end
    end
  end

  assign cmd_accept = cmd_write && (cmd_refusal == ErrNone);
  assign load_accept = cmd_accept && pwdata[CmdLoadTiming];
  assign fill_accept = cmd_accept && pwdata[CmdFill];
  assign staging_write = write_access && addr_staging && !settings_locked;
  assign table_write_en = write_access && addr_table && !settings_locked && !table_refused;
  assign counter_clear = write_access && addr_counter_clear;

  // The player has no data path, so it cannot give RD or WR their data phases, and a played REFsb
  // would fall outside the refresh unit's rounds. The table refuses all three.
  assign table_refused = addr_table && (table_word == 2'd0) &&
      (pwdata[3:0] inside {4'(CmdRd), 4'(CmdWr), 4'(CmdRefsb)});
  assign write_refused = (addr_read_only || ((addr_staging || addr_table) && settings_locked) ||
                          table_refused || (addr_cmd && (cmd_refusal != ErrNone)));
  assign pslverr = access && rst_n && (!addr_mapped || (pwrite && write_refused));

  // command pulses, one cycle after the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_run_init <= 1'b0;
      cmd_arm <= 1'b0;
      cmd_disarm <= 1'b0;
      cmd_force_trigger <= 1'b0;
    end else begin
      cmd_run_init <= cmd_accept && pwdata[CmdRunInit];
      cmd_arm <= cmd_accept && pwdata[CmdArm];
      cmd_disarm <= cmd_accept && pwdata[CmdDisarm];
      cmd_force_trigger <= cmd_accept && pwdata[CmdForceTrigger];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_error <= ErrNone;
    end else if (cmd_write) begin
      cmd_error <= cmd_refusal;
    end
  end

  // The counters take each event through one stage, and the flags and interrupts that go with them
  // take the same stage.
  eph_stage #(
      .data_t(logic [CFG.num_streams-1:0])
  ) u_loss_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(loss_event),
      .out_data(loss_counted)
  );

  eph_stage #(
      .data_t(logic [CFG.num_streams-1:0])
  ) u_order_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(order_error_event),
      .out_data(order_counted)
  );

  eph_stage #(
      .data_t(logic [1:0])
  ) u_power_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(power_state),
      .out_data(power_shown)
  );

  // state flags, until the next arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_seen  <= 1'b0;
      order_seen <= 1'b0;
    end else if (cmd_arm) begin
      loss_seen  <= 1'b0;
      order_seen <= 1'b0;
    end else begin
      loss_seen  <= loss_seen || (|loss_counted);
      order_seen <= order_seen || (|order_counted);
    end
  end

  // The end of a table is seen one cycle after INIT_BUSY falls, so STATE shows the fall and INIT_DONE
  // one cycle late, with IRQ_STATUS.INIT_DONE. The refusals take the player's own flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      init_busy_q <= init_busy;
      init_done_q <= init_done;
    end
  end

  assign init_shown_busy = init_busy || init_waiting || init_busy_q;

  assign state = {
    19'd0,
    power_shown,
    trigger_seen,
    phy_ready,
    writes_state,
    order_seen,
    loss_seen,
    timing_loaded,
    init_shown_busy,
    init_done_q,
    capture_state
  };

  // interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IrqTrigger] = trigger_event;
    irq_set[IrqCaptureDone] = capture_done_event;
    irq_set[IrqLoss] = |loss_counted;
    irq_set[IrqOrderError] = |order_counted;
    irq_set[IrqInitDone] = init_busy_q && !init_busy;
    irq_set[IrqUpdateTimeout] = update_timeout_event;
    irq_set = irq_set | IrqBits'(32'(ecc_irq_set) << IrqEccFirst);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      if (write_access && addr_irq_status) begin
        irq_status <= (irq_status & ~pwdata[IrqBits-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (write_access && addr_irq_enable) begin
        irq_enable <= pwdata[IrqBits-1:0];
      end
    end
  end

  assign irq = |(irq_status & irq_enable);
  assign irq_status_value = 32'(irq_status);
  assign irq_enable_value = 32'(irq_enable);
  assign cmd_error_value = cmd_error;

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // disable iff reads the reset as data; the flops still reset asynchronously
  /* verilator lint_off SYNCASYNCNET */
  eph_regs_control_one_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {cmd_run_init, cmd_arm, cmd_disarm, cmd_force_trigger, cmd_fill}
  ));
  eph_regs_control_refused_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && (cmd_refusal != ErrNone) |=> !(cmd_run_init || cmd_arm || cmd_disarm ||
      cmd_force_trigger || cmd_fill));
  eph_regs_control_no_command_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_running |-> !load_accept && !(cmd_accept && (pwdata[CmdArm] || pwdata[CmdRunInit] ||
      pwdata[CmdFill])));
  eph_regs_control_no_init_in_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_busy && cmd_write && (pwdata == 32'(1 << CmdRunInit)) |-> cmd_refusal == ErrLocked);
  eph_regs_control_locked_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      settings_locked |-> !staging_write && !table_write_en && !load_accept);
  eph_regs_control_locked_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && cmd_one_hot && settings_locked &&
      (pwdata[CmdLoadTiming] || pwdata[CmdRunInit] || pwdata[CmdArm] || (Ecc && pwdata[CmdFill]))
      |-> cmd_refusal == ErrLocked);
  // a changed set holds the bus, so it waits for a paid refresh account and an empty read queue
  eph_regs_control_changed_set_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load_accept |-> !spacings_differ || !(refresh_owed || reads_queued));
  eph_regs_control_refresh_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load_accept |-> !refresh_differ || !refresh_owed);
  eph_regs_control_unchanged_set_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && (pwdata == 32'(1 << CmdLoadTiming)) &&
      !(spacings_differ && reads_queued) && !((spacings_differ || refresh_differ) && refresh_owed) &&
      (cmd_refusal == ErrLocked) |-> settings_locked || writes_state || fill_running);
  // an init table after the first also flushes every timer
  eph_regs_control_rerun_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_accept && pwdata[CmdRunInit] && init_done |-> !refresh_owed && !reads_queued);
  eph_regs_control_first_init_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && (pwdata == 32'(1 << CmdRunInit)) && !init_done && (cmd_refusal == ErrLocked)
      |-> !idle_or_done || init_running || update_busy || fill_running);
  eph_regs_control_run_init_locks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_run_init || init_waiting |-> settings_locked && !staging_write && !table_write_en);
  eph_regs_control_table_refused_not_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      table_write_en && (table_word == 2'd0) |->
      !(pwdata[3:0] inside {4'(CmdRd), 4'(CmdWr), 4'(CmdRefsb)}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

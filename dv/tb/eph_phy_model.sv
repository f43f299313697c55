module eph_phy_model
  import eph_pkg::*;
  import eph_ecc_ref_pkg::RefEccBeatBits;
#(
    parameter bit Ecc = 0,
    parameter int ReadLatency = 8,
    parameter int InitCycles = 8,
    parameter int CtrlupdAckCycles = 2,
    // two beats a phase, each with its check bits on the ECC build
    localparam int PhaseBits = Ecc ? 2 * RefEccBeatBits : DfiDataWidth
) (
    input logic clk,
    input logic rst_n,

    input logic [DfiPhases-1:0][3:0] dfi_cmd,
    input logic [DfiPhases-1:0][BankGroupBits-1:0] dfi_bg,
    input logic [DfiPhases-1:0][BankIndexBits-1:0] dfi_bank,
    input logic [DfiPhases-1:0][DfiAddrWidth-1:0] dfi_addr,

    input  logic [DfiPhases-1:0] dfi_wrdata_en,
    input  logic [DfiPhases-1:0][PhaseBits-1:0] dfi_wrdata,
    input  logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask,
    input  logic [DfiPhases-1:0] dfi_rddata_en,
    output logic [DfiPhases-1:0] dfi_rddata_valid,
    output logic [DfiPhases-1:0][PhaseBits-1:0] dfi_rddata,

    input  logic dfi_ctrlupd_req,
    output logic dfi_ctrlupd_ack,
    output logic dfi_phyupd_req,
    input  logic dfi_phyupd_ack,
    input  logic dfi_init_start,
    output logic dfi_init_complete
);

  localparam int StoredBits = BurstPhases * PhaseBits;

  typedef struct {
    longint location;
    longint issue_t;
    logic [StoredBits-1:0] data;
    logic [LineBytes-1:0] mask;
  } write_slot_t;

  eph_ddr5_model #(
      .Ecc(Ecc)
  ) u_device ();

  int unsigned errors = 0;
  int unsigned max_errors_shown = 50;
  bit quiet = 0;
  longint cycle = 0;

  // expected data phases, keyed by DRAM clock
  int expected_write[longint];
  bit expected_read[longint];
  write_slot_t write_slots[int];
  int next_write_id = 0;
  logic [PhaseBits-1:0] read_words[$];
  logic [PhaseBits-1:0] return_data[longint];

  // first read enable of every RD, for latency tests
  longint read_enable_log[$];
  longint read_cmd_log[$];
  bit prev_two_clock = 0;
  longint prev_cmd_t;

  // update handshakes
  bit phyupd_active = 0;
  int phyupd_limit = 512;
  longint phyupd_req_cycle;
  int phyupd_wait_max = 0;
  int ctrlupd_count = 0;
  int init_count = 0;
  int init_delay = 0;
  bit init_start_seen = 0;

  function automatic void flag(input string what);
    errors++;
    if (quiet) $display("%t phy: cycle %0d: %s (expected)", $time, cycle, what);
    else if (errors <= max_errors_shown) $error("phy: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void clear_expectations();
    expected_write.delete();
    expected_read.delete();
    write_slots.delete();
    read_words.delete();
    return_data.delete();
    prev_two_clock = 0;
  endfunction

  initial begin
    dfi_rddata_valid = '0;
    dfi_rddata = '0;
    dfi_ctrlupd_ack = 1'b0;
    dfi_phyupd_req = 1'b0;
    dfi_init_complete = 1'b0;
  end

  // commands, data phases and returned data
  always @(posedge clk) begin
    automatic eph_timing_t timing = u_device.timing;
    automatic logic quiet_required = dfi_phyupd_ack || dfi_ctrlupd_ack;

    if (!rst_n) begin
      clear_expectations();
      if ($time > 0 && (dfi_cmd != '0 || dfi_wrdata_en != '0 || dfi_rddata_en != '0))
        flag("DFI command or data enable while reset is applied");
    end else begin
      if (dfi_phyupd_ack && !u_device.initialized) u_device.init_held = 1;
      for (int p = 0; p < DfiPhases; p++) begin
        automatic longint t = 4 * cycle + p;
        automatic eph_cmd_e cmd = eph_cmd_e'(dfi_cmd[p]);
        longint location;

        // two-clock CA commands
        if (cmd != CmdNop && prev_two_clock)
          flag($sformatf("%s at clock %0d on the second CA clock of the command at %0d",
                         cmd.name(), t, prev_cmd_t));
        if (cmd != CmdNop && quiet_required)
          flag($sformatf("%s at clock %0d while an update is acknowledged", cmd.name(), t));
        prev_two_clock = eph_two_clock(cmd);
        if (cmd != CmdNop) prev_cmd_t = t;

        location = u_device.command(t, cmd, int'(dfi_bg[p]), int'(dfi_bank[p]), dfi_addr[p]);
        if (cmd == CmdWr) begin
          write_slot_t slot;
          slot.location = location;
          slot.issue_t = t;
          slot.data = '0;
          slot.mask = '1;
          write_slots[next_write_id] = slot;
          for (int k = 0; k < BurstPhases; k++) begin
            automatic longint due = t + longint'(timing.tcwl) + k;
            if (expected_write.exists(due)) flag($sformatf("write data phases overlap at clock %0d", due));
            expected_write[due] = next_write_id * BurstPhases + k;
          end
          next_write_id++;
        end
        if (cmd == CmdRd) begin
          automatic logic [StoredBits-1:0] line = u_device.read_upset(u_device.read_burst(location));
          read_cmd_log.push_back(t);
          for (int k = 0; k < BurstPhases; k++) begin
            automatic longint due = t + longint'(timing.tcl) + k;
            if (expected_read.exists(due)) flag($sformatf("read enable phases overlap at clock %0d", due));
            expected_read[due] = (k == 0);
            read_words.push_back(line[PhaseBits*k+:PhaseBits]);
          end
        end
      end

      // data phases of this cycle
      for (int p = 0; p < DfiPhases; p++) begin
        automatic longint t = 4 * cycle + p;
        if (dfi_wrdata_en[p] && quiet_required)
          flag($sformatf("write data at clock %0d while an update is acknowledged", t));
        if (dfi_rddata_en[p] && quiet_required)
          flag($sformatf("read enable at clock %0d while an update is acknowledged", t));
        if ((dfi_wrdata_en[p] || dfi_rddata_en[p]) && (u_device.power_down || u_device.self_refresh) &&
            t > u_device.entry_t)
          flag($sformatf("data phase at clock %0d in %s", t,
                         u_device.self_refresh ? string'("self-refresh") : string'("power-down")));
        if (expected_write.exists(t)) begin
          automatic int beat = expected_write[t];
          automatic int id = beat / BurstPhases;
          automatic int k = beat % BurstPhases;
          expected_write.delete(t);
          if (!dfi_wrdata_en[p]) flag($sformatf("missing write data phase %0d of the WR at clock %0d", k,
                                                write_slots[id].issue_t));
          else begin
            write_slots[id].data[PhaseBits*k+:PhaseBits] = dfi_wrdata[p];
            write_slots[id].mask[DfiMaskWidth*k+:DfiMaskWidth] = dfi_wrdata_mask[p];
            if (Ecc && dfi_wrdata_mask[p] != '0)
              flag($sformatf("write data mask %02x at clock %0d on the ECC build", dfi_wrdata_mask[p], t));
          end
          if (k == BurstPhases - 1) begin
            if (write_slots[id].location >= 0)
              u_device.write_burst(write_slots[id].location, write_slots[id].data, write_slots[id].mask);
            write_slots.delete(id);
          end
        end else if (dfi_wrdata_en[p]) flag($sformatf("write data phase at clock %0d with no WR", t));

        if (expected_read.exists(t)) begin
          if (expected_read[t]) read_enable_log.push_back(t);
          expected_read.delete(t);
          if (!dfi_rddata_en[p]) flag($sformatf("missing read enable at clock %0d", t));
          if (read_words.size() == 0) flag("read enable with no read data");
          else return_data[t+ReadLatency] = read_words.pop_front();
        end else if (dfi_rddata_en[p]) flag($sformatf("read enable at clock %0d with no RD", t));
      end
      u_device.tick(4 * cycle + 3);
    end

    // drive the next cycle's read data
    for (int p = 0; p < DfiPhases; p++) begin
      automatic longint t = 4 * (cycle + 1) + p;
      if (rst_n && return_data.exists(t)) begin
        dfi_rddata_valid[p] <= 1'b1;
        dfi_rddata[p] <= return_data[t];
        return_data.delete(t);
      end else begin
        dfi_rddata_valid[p] <= 1'b0;
        dfi_rddata[p] <= '0;
      end
    end
    cycle++;
  end

  // init handshake
  always @(posedge clk) begin
    if (dfi_init_start && !init_start_seen) begin
      init_start_seen = 1;
      init_delay = InitCycles;
      dfi_init_complete <= 1'b0;
      init_count++;
    end else if (init_delay > 0) begin
      init_delay--;
      if (init_delay == 0) dfi_init_complete <= 1'b1;
    end
    if (!dfi_init_start) init_start_seen = 0;
  end

  // dfi_init_start low from the cycle after the first cycle with dfi_init_complete high
  bit init_requested = 0;
  bit init_complete_seen = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      init_requested = 0;
      init_complete_seen = 0;
    end else begin
      if (init_complete_seen && dfi_init_start) flag("dfi_init_start high after dfi_init_complete");
      if (dfi_init_start) init_requested = 1;
      if (init_requested && dfi_init_complete) init_complete_seen = 1;
    end
  end

  // controller update
  int ctrlupd_delay = 0;
  always @(posedge clk) begin
    if (dfi_ctrlupd_req && !dfi_ctrlupd_ack) begin
      ctrlupd_delay++;
      if (ctrlupd_delay >= CtrlupdAckCycles) begin
        dfi_ctrlupd_ack <= 1'b1;
        ctrlupd_count++;
        ctrlupd_delay = 0;
      end
    end else if (!dfi_ctrlupd_req) begin
      dfi_ctrlupd_ack <= 1'b0;
      ctrlupd_delay = 0;
    end
  end

  // PHY update; the ack must come within limit cycles
  task automatic phyupd_begin(input int limit, output int waited);
    phyupd_limit = limit;
    phyupd_active = 1;
    dfi_phyupd_req <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!dfi_phyupd_ack) begin
      waited++;
      if (waited == limit + 1) flag($sformatf("no dfi_phyupd_ack within %0d cycles", limit));
      @(posedge clk);
    end
    if (waited > phyupd_wait_max) phyupd_wait_max = waited;
  endtask

  task automatic phyupd_end();
    int waited = 0;
    dfi_phyupd_req <= 1'b0;
    @(posedge clk);
    while (dfi_phyupd_ack) begin
      waited++;
      if (waited == 64) flag("dfi_phyupd_ack held 64 cycles after the request dropped");
      @(posedge clk);
    end
    phyupd_active = 0;
  endtask

  task automatic phy_update(input int hold_cycles, input int limit);
    int waited;
    phyupd_begin(limit, waited);
    repeat (hold_cycles) begin
      if (!dfi_phyupd_ack) flag("dfi_phyupd_ack dropped while the request was held");
      @(posedge clk);
    end
    phyupd_end();
  endtask

  // every expected data phase has been seen
  function automatic bit drained();
    return expected_write.size() == 0 && expected_read.size() == 0 && return_data.size() == 0;
  endfunction

endmodule

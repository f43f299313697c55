`timescale 1ps / 1ps

module eph_gate_reset_tb;
  localparam int HalfPeriodPs = 833;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HalfPeriodPs) clk = ~clk;

  // the other ports, declared from the netlist's own port list with every input at zero
  `include "eph_gate_ports.svh"

  eph_dmc u_dut (.*);

  // control outputs: handshakes, enables, commands, update and init requests, interrupt
  logic [127:0] control;
  assign control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    apb_pready,
    apb_pslverr,
    dfi_cmd,
    dfi_bg,
    dfi_bank,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_ctrlupd_req,
    dfi_phyupd_ack,
    dfi_init_start,
    irq
  };

  int errors = 0;

  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) $error("%s cycle %0d: unknown control output %b", phase, cycle, control);
    end
  endtask

  task automatic check_quiet(input int cycle);
    if (s_axi_awready || s_axi_wready || s_axi_arready || apb_pready || s_axi_bvalid ||
        s_axi_rvalid || dfi_cmd != '0 || dfi_wrdata_en != '0 || dfi_rddata_en != '0) begin
      errors++;
      if (errors <= 10) $error("reset cycle %0d: a port is not quiet in reset", cycle);
    end
  endtask

  initial begin
    s_axi_bready = 1'b1;
    s_axi_rready = 1'b1;

    // registers start unknown, and the asynchronous reset alone must clear them
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_known("reset", cycle);
      check_quiet(cycle);
    end

    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_known("run", cycle);
    end

    if (errors == 0) $display("PASS gate reset: control outputs known in and after reset");
    else $error("FAIL gate reset: %0d checks failed", errors);
    $finish;
  end
endmodule

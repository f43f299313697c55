`timescale 1ps / 1ps

module eph_gate_reset_tb;
  import eph_pkg::*;

  localparam eph_cfg_t CFG = EphCfgDefault;
  localparam int HalfPeriodPs = 833;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HalfPeriodPs) clk = ~clk;

  // idle inputs
  logic [CFG.num_streams-1:0] stream_valid = '0;
  logic [CFG.num_streams-1:0][CFG.record_width-1:0] stream_record = '0;
  logic [CFG.num_streams-1:0][CFG.ts_width-1:0] stream_heartbeat = '0;
  logic s_axi_awvalid = 1'b0;
  logic [CFG.axi_id_width-1:0] s_axi_awid = '0;
  logic [AddrWidth-1:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = '0;
  logic [1:0] s_axi_awburst = '0;
  logic s_axi_wvalid = 1'b0;
  logic [AxiDataWidth-1:0] s_axi_wdata = '0;
  logic [AxiStrbWidth-1:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_bready = 1'b1;
  logic s_axi_arvalid = 1'b0;
  logic [CFG.axi_id_width-1:0] s_axi_arid = '0;
  logic [AddrWidth-1:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = '0;
  logic [1:0] s_axi_arburst = '0;
  logic s_axi_rready = 1'b1;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [DfiPhases-1:0] dfi_rddata_valid = '0;
  logic [DfiPhases-1:0][DfiDataWidth-1:0] dfi_rddata = '0;
  logic dfi_ctrlupd_ack = 1'b0;
  logic dfi_phyupd_req = 1'b0;
  logic dfi_init_complete = 1'b0;

  // outputs
  logic s_axi_awready;
  logic s_axi_wready;
  logic s_axi_bvalid;
  logic [CFG.axi_id_width-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_arready;
  logic s_axi_rvalid;
  logic [CFG.axi_id_width-1:0] s_axi_rid;
  logic [AxiDataWidth-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [DfiPhases-1:0][3:0] dfi_cmd;
  logic [DfiPhases-1:0][BankGroupBits-1:0] dfi_bg;
  logic [DfiPhases-1:0][BankIndexBits-1:0] dfi_bank;
  logic [DfiPhases-1:0][DfiAddrWidth-1:0] dfi_addr;
  logic [DfiPhases-1:0] dfi_wrdata_en;
  logic [DfiPhases-1:0][DfiDataWidth-1:0] dfi_wrdata;
  logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask;
  logic [DfiPhases-1:0] dfi_rddata_en;
  logic dfi_ctrlupd_req;
  logic dfi_phyupd_ack;
  logic dfi_init_start;
  logic irq;

  // the synthesized netlist has no parameters
  eph_dmc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .stream_valid(stream_valid),
      .stream_record(stream_record),
      .stream_heartbeat(stream_heartbeat),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .dfi_cmd(dfi_cmd),
      .dfi_bg(dfi_bg),
      .dfi_bank(dfi_bank),
      .dfi_addr(dfi_addr),
      .dfi_wrdata_en(dfi_wrdata_en),
      .dfi_wrdata(dfi_wrdata),
      .dfi_wrdata_mask(dfi_wrdata_mask),
      .dfi_rddata_en(dfi_rddata_en),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata(dfi_rddata),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_init_start(dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .irq(irq)
  );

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

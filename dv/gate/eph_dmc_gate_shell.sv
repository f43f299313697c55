module eph_dmc
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgBuild,
    parameter type record_t = eph_record_t,
    parameter type wq_req_t = eph_wq_req_t,
    parameter type rq_req_t = eph_rq_req_t,
    parameter type wr_done_t = eph_wr_done_t
) (
    input logic clk,
    input logic rst_n,

    // capture streams
    input logic [CFG.num_streams-1:0] stream_valid,
    input logic [CFG.num_streams-1:0][CFG.record_width-1:0] stream_record,
    input logic [CFG.num_streams-1:0][CFG.ts_width-1:0] stream_heartbeat,

    // AXI4 subordinate
    input  logic s_axi_awvalid,
    output logic s_axi_awready,
    input  logic [CFG.axi_id_width-1:0] s_axi_awid,
    input  logic [AddrWidth-1:0] s_axi_awaddr,
    input  logic [7:0] s_axi_awlen,
    input  logic [2:0] s_axi_awsize,
    input  logic [1:0] s_axi_awburst,
    input  logic s_axi_wvalid,
    output logic s_axi_wready,
    input  logic [AxiDataWidth-1:0] s_axi_wdata,
    input  logic [AxiStrbWidth-1:0] s_axi_wstrb,
    input  logic s_axi_wlast,
    output logic s_axi_bvalid,
    input  logic s_axi_bready,
    output logic [CFG.axi_id_width-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    input  logic s_axi_arvalid,
    output logic s_axi_arready,
    input  logic [CFG.axi_id_width-1:0] s_axi_arid,
    input  logic [AddrWidth-1:0] s_axi_araddr,
    input  logic [7:0] s_axi_arlen,
    input  logic [2:0] s_axi_arsize,
    input  logic [1:0] s_axi_arburst,
    output logic s_axi_rvalid,
    input  logic s_axi_rready,
    output logic [CFG.axi_id_width-1:0] s_axi_rid,
    output logic [AxiDataWidth-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,

    // APB registers
    input  logic apb_psel,
    input  logic apb_penable,
    input  logic apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // DFI commands, phase 0 first
    output logic [DfiPhases-1:0][3:0] dfi_cmd,
    output logic [DfiPhases-1:0][BankGroupBits-1:0] dfi_bg,
    output logic [DfiPhases-1:0][BankIndexBits-1:0] dfi_bank,
    output logic [DfiPhases-1:0][DfiAddrWidth-1:0] dfi_addr,

    // DFI data
    output logic [DfiPhases-1:0] dfi_wrdata_en,
    output logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_wrdata,
    output logic [DfiPhases-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask,
    output logic [DfiPhases-1:0] dfi_rddata_en,
    input  logic [DfiPhases-1:0] dfi_rddata_valid,
    input  logic [DfiPhases-1:0][eph_dfi_data_width(CFG)-1:0] dfi_rddata,

    // DFI update and init
    output logic dfi_ctrlupd_req,
    input  logic dfi_ctrlupd_ack,
    input  logic dfi_phyupd_req,
    output logic dfi_phyupd_ack,
    output logic dfi_init_start,
    input  logic dfi_init_complete,

    output logic irq
);

  // the netlist is built for its build's configuration only
  if (CFG != EphCfgBuild) begin : g_config_check
    $fatal(1, "eph_dmc gate shell: the netlist takes only EphCfgBuild");
  end

  eph_dmc_gates u_gates (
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
endmodule

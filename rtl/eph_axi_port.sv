module eph_axi_port
  import eph_pkg::*;
#(
    parameter eph_cfg_t CFG = EphCfgDefault,
    parameter type wq_req_t = eph_wq_req_t,
    parameter type rq_req_t = eph_rq_req_t
) (
    input logic clk,
    // reset also gates ready outputs and disables the assertions
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic init_done,

    // AXI4 subordinate
    input logic awvalid,
    output logic awready,
    input logic [CFG.axi_id_width-1:0] awid,
    input logic [AddrWidth-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic wvalid,
    output logic wready,
    input logic [AxiDataWidth-1:0] wdata,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [CFG.axi_id_width-1:0] bid,
    output logic [1:0] bresp,
    input logic arvalid,
    output logic arready,
    input logic [CFG.axi_id_width-1:0] arid,
    input logic [AddrWidth-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    output logic rvalid,
    input logic rready,
    output logic [CFG.axi_id_width-1:0] rid,
    output logic [AxiDataWidth-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,

    // queues and return buffer
    output logic wq_valid,
    output wq_req_t wq_req,
    input logic wq_ready,
    output logic rq_valid,
    output rq_req_t rq_req,
    input logic rq_ready,
    input logic ret_fill_valid,
    input logic [$clog2(CFG.ret_depth)-1:0] ret_fill_slot,
    output logic ret_read_en,
    output logic [$clog2(CFG.ret_depth)-1:0] ret_read_slot,
    input logic [LineBits-1:0] ret_read_data,
    input logic [1:0] ret_read_error,

    output logic latency_valid,
    output logic [15:0] latency_cycles,

    // no burst between its address handshake and its last response
    output logic idle
);

  localparam int FlightWidth = $clog2(CFG.axi_max_reads + CFG.axi_max_writes + 1);

  logic [FlightWidth-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FlightWidth'(awvalid && awready) + FlightWidth'(arvalid && arready) -
          FlightWidth'(bvalid && bready) - FlightWidth'(rvalid && rready && rlast);
    end
  end

  assign idle = in_flight == '0;

  eph_axi_write #(
      .CFG(CFG),
      .wq_req_t(wq_req_t)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .wq_valid(wq_valid),
      .wq_req(wq_req),
      .wq_ready(wq_ready)
  );

  eph_axi_read #(
      .CFG(CFG),
      .rq_req_t(rq_req_t)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rq_valid(rq_valid),
      .rq_req(rq_req),
      .rq_ready(rq_ready),
      .ret_fill_valid(ret_fill_valid),
      .ret_fill_slot(ret_fill_slot),
      .ret_read_en(ret_read_en),
      .ret_read_slot(ret_read_slot),
      .ret_read_data(ret_read_data),
      .ret_read_error(ret_read_error),
      .latency_valid(latency_valid),
      .latency_cycles(latency_cycles)
  );

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // beats are counted from AWLEN, so WLAST is only checked
  eph_axi_wlast_consistent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (wvalid && wready) |-> (wlast == u_write.aw_pop));
`endif

endmodule

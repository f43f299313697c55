module eph_merger_drain #(
    parameter int Streams = 8,
    parameter int TsWidth = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [Streams-1:0] in_valid,
    input logic [Streams-1:0][TsWidth-1:0] in_bound,
    input logic out_valid,
    input logic out_ready
);

  import eph_tb_pkg::merger_drain_cycles;

  // the drain of eph_props_progress, seen while the tree still sends records
  always @(posedge clk)
    if (rst_n && in_valid == '0 && in_bound == '1 && out_ready && out_valid)
      merger_drain_cycles++;

endmodule

bind eph_merger eph_merger_drain #(
    .Streams(CFG.num_streams),
    .TsWidth(CFG.ts_width)
) u_merger_drain (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_bound(in_bound),
    .out_valid(out_valid),
    .out_ready(out_ready)
);

module eph_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic clk,
    input  logic write_en,
    input  logic [$clog2(Depth)-1:0] write_addr,
    input  logic [Width-1:0] write_data,
    input  logic read_en,
    input  logic [$clog2(Depth)-1:0] read_addr,
    output logic [Width-1:0] read_data
);

`ifdef EPH_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  // arrays over 4096 bits go to the PDK's register file macros
  if (MacroBuild && (Depth * Width > 4096)) begin : g_macro
    eph_ram_asap7 #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk(clk),
        .write_en(write_en),
        .write_addr(write_addr),
        .write_data(write_data),
        .read_en(read_en),
        .read_addr(read_addr),
        .read_data(read_data)
    );
  end else begin : g_flops
    logic [Width-1:0] storage[Depth];

    // a same-address write returns the old line
    always_ff @(posedge clk) begin
      if (write_en) begin
        storage[write_addr] <= write_data;
      end
      if (read_en) begin
        read_data <= storage[read_addr];
      end
    end
  end

endmodule

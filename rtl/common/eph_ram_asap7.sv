module eph_ram_asap7 #(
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

  // macro shape
  localparam bit UseNarrow = (Depth <= 32);
  localparam int unsigned MacroDepth = UseNarrow ? 32 : ((Depth <= 64) ? 64 : 128);
  localparam int unsigned MacroWidth = UseNarrow ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Tiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Tiles * MacroWidth;

  logic [PaddedWidth-1:0] write_padded;
  // the last tile's padding bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedWidth-1:0] read_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MacroAddrWidth-1:0] write_index;
  logic [MacroAddrWidth-1:0] read_index;

  assign write_padded = PaddedWidth'(write_data);
  assign write_index = MacroAddrWidth'(write_addr);
  assign read_index = MacroAddrWidth'(read_addr);
  assign read_data = read_padded[Width-1:0];

  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    if (MacroDepth == 32) begin : g_narrow
      fakeregfile_32x46 u_macro (
          .rclk(clk),
          .wclk(clk),
          .wen_in(write_en),
          .ren_in(read_en),
          .waddr_in(write_index),
          .raddr_in(read_index),
          .wdata_in(write_padded[tile*MacroWidth+:MacroWidth]),
          .wmask_in({MacroWidth{1'b1}}),
          .rdata_out(read_padded[tile*MacroWidth+:MacroWidth])
      );
    end else if (MacroDepth == 64) begin : g_square
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .wclk(clk),
          .wen_in(write_en),
          .ren_in(read_en),
          .waddr_in(write_index),
          .raddr_in(read_index),
          .wdata_in(write_padded[tile*MacroWidth+:MacroWidth]),
          .wmask_in({MacroWidth{1'b1}}),
          .rdata_out(read_padded[tile*MacroWidth+:MacroWidth])
      );
    end else begin : g_deep
      fakeregfile_128x64 u_macro (
          .rclk(clk),
          .wclk(clk),
          .wen_in(write_en),
          .ren_in(read_en),
          .waddr_in(write_index),
          .raddr_in(read_index),
          .wdata_in(write_padded[tile*MacroWidth+:MacroWidth]),
          .wmask_in({MacroWidth{1'b1}}),
          .rdata_out(read_padded[tile*MacroWidth+:MacroWidth])
      );
    end
  end

endmodule

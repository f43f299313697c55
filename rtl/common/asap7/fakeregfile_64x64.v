module fakeregfile_64x64 (
    input  wire rclk,
    input  wire wclk,
    input  wire wen_in,
    input  wire ren_in,
    input  wire [5:0] waddr_in,
    input  wire [5:0] raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] storage[0:63];

  // write and read on their own clocks; a read of the written word returns the old data
  always @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule

module eph_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic [1:0] stages;

  // assert asynchronously, release on the second clock edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_n_sync = stages[1];

endmodule

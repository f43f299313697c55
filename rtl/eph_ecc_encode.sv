module eph_ecc_encode
  import eph_ecc_pkg::*;
#(
    parameter int unsigned Beats = 1,
    parameter bit Registered = 1'b0
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // the data's valid, for the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Beats-1:0][EccDataBits-1:0] data,
    input logic [Beats-1:0] poison,
    output eph_ecc_word_t [Beats-1:0] word
);

  eph_ecc_word_t [Beats-1:0] encoded;

  for (genvar beat = 0; beat < Beats; beat++) begin : g_beat
    assign encoded[beat].data = data[beat];
    assign encoded[beat].check = eph_ecc_check(
        data[beat]
    ) ^ EccCheckInvert ^ (poison[beat] ? EccPoison : '0);
  end

  eph_stage #(
      .data_t(logic [$bits(encoded)-1:0]),
      .Registered(Registered)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(encoded),
      .out_data(word)
  );

`ifndef SYNTHESIS
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // every column has odd weight and the inversion even weight, so clean check bits have the
  // data's parity
  for (genvar beat = 0; beat < Beats; beat++) begin : g_check
    eph_ecc_encode_parity :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        valid |-> (^encoded[beat].check) == (^data[beat] ^ poison[beat]));
  end
`endif

endmodule

module ecc_formal
  import eph_ecc_pkg::*;
#(
    parameter bit Registered = 1'b0
) (
    input logic clk,
    input logic [EccDataBits-1:0] data,
    input logic [5:0] flip_a,
    input logic [5:0] flip_b
);

  localparam int Latency = Registered ? 2 : 0;
  localparam int CodeBits = EccDataBits + EccCheckBits;

  // two distinct codeword bits, data bits first
  eph_ecc_flip_a_in_word :
  assume property (@(posedge clk) flip_a < 6'(CodeBits));
  eph_ecc_flip_b_in_word :
  assume property (@(posedge clk) flip_b < 6'(CodeBits));
  eph_ecc_flips_distinct :
  assume property (@(posedge clk) flip_a != flip_b);

  eph_ecc_word_t [1:0] encoded;
  eph_ecc_word_t [6:0] received;
  logic [CodeBits-1:0] mask_a;
  logic [CodeBits-1:0] mask_b;
  logic [6:0][EccDataBits-1:0] decoded;
  logic [6:0] corrected;
  logic [6:0] uncorrectable;
  logic [6:0] poisoned;
  logic [6:0][EccCheckBits-1:0] syndrome;

  eph_ecc_encode #(
      .Beats(2),
      .Registered(Registered)
  ) u_encode (
      .clk(clk),
      .rst_n(1'b1),
      .valid(1'b1),
      .data({data, data}),
      .poison(2'b10),
      .word(encoded)
  );

  // the flips come with the data, so they travel through the encoder's stage too
  logic [5:0] stage_a;
  logic [5:0] stage_b;
  if (Registered) begin : g_flip_stage
    always_ff @(posedge clk) begin
      stage_a <= flip_a;
      stage_b <= flip_b;
    end
  end else begin : g_flip_direct
    assign stage_a = flip_a;
    assign stage_b = flip_b;
  end

  assign mask_a = CodeBits'(1) << stage_a;
  assign mask_b = CodeBits'(1) << stage_b;
  assign received[0] = encoded[0];
  assign received[1] = encoded[0] ^ mask_a;
  assign received[2] = encoded[0] ^ mask_a ^ mask_b;
  assign received[3] = encoded[1];
  assign received[4] = encoded[1] ^ mask_a;
  assign received[5] = '0;
  assign received[6] = '1;

  eph_ecc_decode #(
      .Beats(7),
      .Registered(Registered)
  ) u_decode (
      .clk(clk),
      .rst_n(1'b1),
      .word(received),
      .data(decoded),
      .corrected(corrected),
      .uncorrectable(uncorrectable),
      .poisoned(poisoned),
      .syndrome(syndrome)
  );

  // the data as sent, Latency cycles back
  logic [Latency:0][EccDataBits-1:0] history;
  logic [1:0] filled;
  initial filled = '0;
  assign history[0] = data;
  for (genvar step = 1; step <= Latency; step++) begin : g_history
    always_ff @(posedge clk) history[step] <= history[step-1];
  end
  always @(posedge clk) if (filled != 2'(Latency)) filled <= filled + 1'b1;

  eph_ecc_props u_props (
      .clk(clk),
      .enable(filled == 2'(Latency)),
      .expected(history[Latency]),
      .data(decoded),
      .corrected(corrected),
      .uncorrectable(uncorrectable),
      .poisoned(poisoned)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0][EccCheckBits-1:0] unused_syndrome;
  assign unused_syndrome = syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

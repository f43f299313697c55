module eph_read_ecc_event
  import eph_pkg::*;
#(
    parameter int unsigned Words = 8
) (
    input logic clk,
    // assertions use the reset in disable iff, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // decoded codewords of one cycle in DFI order, each already filtered by its line's rules
    input logic [Words-1:0] counted,
    input logic [Words-1:0] next_line,
    input logic [Words-1:0][3:0] beat,
    input logic [Words-1:0] corrected,
    input logic [Words-1:0] uncorrectable,
    input logic [Words-1:0] poisoned,
    input logic [Words-1:0][7:0] syndrome,

    // the line that ends in this cycle and the one after it
    input eph_burst_addr_t line_addr,
    input eph_read_src_e   line_src,
    input eph_burst_addr_t next_addr,
    input eph_read_src_e   next_src,

    output eph_ecc_event_t ecc_event
);

  localparam int CountWidth = 4;
  localparam int IndexWidth = $clog2(Words);

  logic [Words-1:0] ce;
  logic [Words-1:0] ue;
  logic [CountWidth-1:0] ce_count;
  logic [CountWidth-1:0] ue_count;
  logic [IndexWidth-1:0] ce_first;
  logic [IndexWidth-1:0] ue_first;
  eph_ecc_event_t found;

  assign ce = counted & corrected;
  assign ue = counted & uncorrectable;

  // words arrive in RD order and in beat order within a line, so the lowest index wins
  always_comb begin
    ce_count = '0;
    ue_count = '0;
    ce_first = '0;
    ue_first = '0;
    for (int w = Words - 1; w >= 0; w--) begin
      ce_count = ce_count + CountWidth'(ce[w]);
      ue_count = ue_count + CountWidth'(ue[w]);
      if (ce[w]) begin
        ce_first = w[IndexWidth-1:0];
      end
      if (ue[w]) begin
        ue_first = w[IndexWidth-1:0];
      end
    end
  end

  always_comb begin
    found = '0;
    found.ce_count = ce_count;
    found.ue_count = ue_count;
    found.ce_valid = |ce;
    found.ce_addr = next_line[ce_first] ? next_addr : line_addr;
    found.ce_beat = beat[ce_first];
    found.ce_syndrome = syndrome[ce_first];
    found.ce_src = next_line[ce_first] ? next_src : line_src;
    found.ue_valid = |ue;
    found.ue_addr = next_line[ue_first] ? next_addr : line_addr;
    found.ue_beat = beat[ue_first];
    found.ue_syndrome = syndrome[ue_first];
    found.ue_src = next_line[ue_first] ? next_src : line_src;
    found.ue_poisoned = poisoned[ue_first];
    if (!found.ce_valid) begin
      found.ce_addr = '0;
      found.ce_beat = '0;
      found.ce_syndrome = '0;
      found.ce_src = ReadHost;
    end
    if (!found.ue_valid) begin
      found.ue_addr = '0;
      found.ue_beat = '0;
      found.ue_syndrome = '0;
      found.ue_src = ReadHost;
      found.ue_poisoned = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event <= '0;
    end else begin
      ecc_event <= found;
    end
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  eph_ecc_event_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (ce & ue) == '0);
  eph_ecc_event_poison_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (counted & poisoned & ~uncorrectable) == '0);
  eph_ecc_event_line_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (Words'(next_line << 1) & ~next_line) == '0);
`endif

endmodule

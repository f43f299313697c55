module eph_sched_select #(
    parameter int unsigned Depth = 64,
    parameter int unsigned ClassBits = 1,
    localparam int unsigned Block = (Depth >= 16) ? 16 : Depth,
    localparam int unsigned Blocks = (Depth + Block - 1) / Block,
    localparam int unsigned Span = Blocks * Block
) (
    input logic clk,
    input logic rst_n,

    // select 1
    input logic [Depth-1:0] cand,
    input logic [Depth-1:0][ClassBits-1:0] cand_class,
    input logic [Depth-1:0] mask,
    input logic [Depth-1:0][Depth-1:0] older,

    // select 2
    output logic pick_valid,
    output logic [Depth-1:0] pick,
    output logic [ClassBits-1:0] pick_class
);

  localparam int unsigned Classes = 1 << ClassBits;

  logic [Depth-1:0] open_cand;
  logic [Classes-1:0] present;
  logic [ClassBits-1:0] top_class;
  logic [Depth-1:0] top_cand;
  logic [Depth-1:0][Blocks-1:0] partial;
  logic [Span-1:0] top_span;

  // a depth that is not a multiple of the block leaves the last block short
  always_comb begin
    open_cand = cand & ~mask;
    for (int unsigned cls = 0; cls < Classes; cls++) begin
      present[cls] = 1'b0;
      for (int entry = 0; entry < Depth; entry++) begin
        present[cls] |= open_cand[entry] && cand_class[entry] == ClassBits'(cls);
      end
    end
    top_class = '0;
    for (int unsigned cls = 1; cls < Classes; cls++) begin
      if (present[cls]) top_class = ClassBits'(cls);
    end
    for (int entry = 0; entry < Depth; entry++) begin
      top_cand[entry] = open_cand[entry] && cand_class[entry] == top_class;
    end
    top_span = Span'(top_cand);
    for (int entry = 0; entry < Depth; entry++) begin
      logic [Span-1:0] older_span;
      older_span = Span'(older[entry]);
      for (int unsigned block = 0; block < Blocks; block++) begin
        partial[entry][block] = |(top_span[block*Block+:Block] & older_span[block*Block+:Block]);
      end
    end
  end

  logic [Depth-1:0] top_reg;
  logic [Depth-1:0][Blocks-1:0] partial_reg;
  logic [ClassBits-1:0] class_reg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_reg <= '0;
      partial_reg <= '0;
      class_reg <= '0;
    end else begin
      top_reg <= top_cand;
      partial_reg <= partial;
      class_reg <= top_class;
    end
  end

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      pick[entry] = top_reg[entry] && partial_reg[entry] == '0;
    end
    pick_valid = |top_reg;
    pick_class = class_reg;
  end

`ifndef SYNTHESIS
  // assertions wait for the first reset, because a random start can break them before it
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // the age matrix is a strict order among live entries, so one candidate wins
  eph_select_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(pick) && (pick_valid == (pick != '0)));
`endif

endmodule

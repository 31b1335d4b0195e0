// Carry-select adder that keeps each carry chain to one block.
module hbv_fmul_add #(
    parameter int unsigned Width      = 384,
    parameter int unsigned BlockWidth = 32
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  // A caller that needs the carry out widens both operands by one zero bit.
  localparam int unsigned Blocks = (Width + BlockWidth - 1) / BlockWidth;
  localparam int unsigned FullBlocks = Blocks - 1;
  localparam int unsigned LastWidth = Width - (Blocks - 1) * BlockWidth;
  localparam int unsigned LastLow = Width - LastWidth;

  logic [Blocks-1:0] carry;  // into each block

  assign carry[0] = carry_i;

  // FULL BLOCKS
  for (genvar k = 0; k < FullBlocks; k++) begin : g_block
    logic [BlockWidth:0] sum_clear;
    logic [BlockWidth:0] sum_set;

    assign sum_clear = {1'b0, a_i[k*BlockWidth+:BlockWidth]} +
        {1'b0, b_i[k*BlockWidth+:BlockWidth]};
    assign sum_set = {1'b0, a_i[k*BlockWidth+:BlockWidth]} +
        {1'b0, b_i[k*BlockWidth+:BlockWidth]} + {{BlockWidth{1'b0}}, 1'b1};
    assign sum_o[k*BlockWidth+:BlockWidth] = carry[k] ? sum_set[BlockWidth-1:0] :
        sum_clear[BlockWidth-1:0];
    assign carry[k+1] = carry[k] ? sum_set[BlockWidth] : sum_clear[BlockWidth];
  end

  // TOP BLOCK
  logic [LastWidth-1:0] last_clear;
  logic [LastWidth-1:0] last_set;

  assign last_clear = a_i[LastLow+:LastWidth] + b_i[LastLow+:LastWidth];
  assign last_set = a_i[LastLow+:LastWidth] + b_i[LastLow+:LastWidth] +
      {{(LastWidth - 1) {1'b0}}, 1'b1};
  assign sum_o[LastLow+:LastWidth] = carry[Blocks-1] ? last_set : last_clear;

endmodule

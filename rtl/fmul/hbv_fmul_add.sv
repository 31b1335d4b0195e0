// Wide adder with a carry in.
module hbv_fmul_add #(
    parameter int unsigned Width = 384
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  // Kept as one sum so that synthesis builds the carry network to fit the path. A carry chain
  // written out by hand is not read back as an adder and was the slower form here.
  // A caller that needs the carry out widens both operands by one zero bit.
  assign sum_o = a_i + b_i + Width'(carry_i);

endmodule

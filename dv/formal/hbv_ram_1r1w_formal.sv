// Proof harness of hbv_ram_1r1w: free write and read ports.
module hbv_ram_1r1w_formal #(
    parameter bit WriteThrough = 1'b1,
    parameter bit NoCollision = 1'b0
) (
    input logic       clk_i,
    input logic       we_i,
    input logic [1:0] waddr_i,
    input logic [7:0] wdata_i,
    input logic       re_i,
    input logic [1:0] raddr_i
);

  logic [7:0] rdata;

  hbv_ram_1r1w #(
      .Width       (8),
      .Depth       (4),
      .WriteThrough(WriteThrough),
      .NoCollision (NoCollision)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata)
  );

  hbv_ram_1r1w_props #(
      .Width       (8),
      .Depth       (4),
      .WriteThrough(WriteThrough),
      .NoCollision (NoCollision)
  ) u_props (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata)
  );

endmodule

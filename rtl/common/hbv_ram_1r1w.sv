// One-read one-write RAM wrapper with one cycle of read latency.
module hbv_ram_1r1w #(
    parameter int unsigned Width = 384,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) storage_q[waddr_i] <= wdata_i;
  end

  always_ff @(posedge clk_i) begin
    if (re_i) rdata_o <= storage_q[raddr_i];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
  a_raddr_range : assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);
`endif

endmodule

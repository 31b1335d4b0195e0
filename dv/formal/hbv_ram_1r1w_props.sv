// Reference array of hbv_ram_1r1w, checked against its ports.
module hbv_ram_1r1w_props #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit WriteThrough = 1'b0,
    parameter bit NoCollision = 1'b0,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk_i,
    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic             re_i,
    input logic [AddrW-1:0] raddr_i,
    input logic [Width-1:0] rdata_o
);

  // The array has no reset, so the shadow starts empty by its declaration: a word counts only
  // once it has been written.
  logic [Depth-1:0][Width-1:0] model_q;
  logic [Depth-1:0]            written_q = '0;
  logic [Width-1:0]            expect_q;
  logic                        expect_known_q = 1'b0;
  logic                        collision;

  assign collision = we_i && re_i && waddr_i == raddr_i;

  // REFERENCE ARRAY
  // A read that meets a write of its word returns the new word with write-through. Without it
  // the word read is undefined in the macros, so that read is not compared.
  always_ff @(posedge clk_i) begin
    if (we_i && 32'(waddr_i) < Depth) begin
      model_q[waddr_i]   <= wdata_i;
      written_q[waddr_i] <= 1'b1;
    end
    if (re_i) begin
      if (collision) begin
        expect_q       <= wdata_i;
        expect_known_q <= WriteThrough;
      end else begin
        expect_q       <= model_q[raddr_i];
        expect_known_q <= 32'(raddr_i) < Depth && written_q[raddr_i];
      end
    end
  end

  // PROPERTIES
  // Read data holds from the cycle after its read until the next read.
`ifdef FORMAL
  f_read_data : assert property (@(posedge clk_i) !expect_known_q || rdata_o == expect_q);
`else
  a_read_data : assert property (@(posedge clk_i) expect_known_q |-> rdata_o == expect_q);
  if (NoCollision) begin : g_no_collision
    a_collision_flagged : assert property (@(posedge clk_i) we_i && re_i |-> waddr_i != raddr_i);
  end
`endif

endmodule

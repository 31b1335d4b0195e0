// Round-robin arbiter that grants one requester per cycle.
module hbv_jobs_arbiter #(
    parameter  int unsigned Width  = 16,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ Width-1:0] request_i,
    input  logic              advance_i,  // the grant was taken
    output logic              valid_o,
    output logic [IndexW-1:0] index_o
);

  logic [ Width-1:0] above_q;  // requesters after the last grant
  logic [ Width-1:0] masked;
  logic [IndexW-1:0] first_any;
  logic [IndexW-1:0] first_masked;

  assign masked = request_i & above_q;

  // LOWEST SET BITS
  always_comb begin
    first_any    = '0;
    first_masked = '0;
    for (int unsigned i = Width; i > 0; i--) begin
      if (request_i[i-1]) first_any = IndexW'(i - 1);
      if (masked[i-1]) first_masked = IndexW'(i - 1);
    end
  end

  assign valid_o = |request_i;
  assign index_o = (|masked) ? first_masked : first_any;

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (advance_i && valid_o) begin
      for (int unsigned i = 0; i < Width; i++) above_q[i] <= (i > 32'(index_o));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> request_i[index_o]);
`endif

endmodule

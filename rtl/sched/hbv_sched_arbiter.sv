// Round-robin lane arbiter in which requesters passed over for AgeLimit cycles win first.
module hbv_sched_arbiter #(
    parameter int unsigned Requesters = 16,
    parameter int unsigned AgeLimit   = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [Requesters-1:0] request_i,
    input  logic                  enable_i,
    input  logic [Requesters-1:0] clear_i,
    output logic [Requesters-1:0] grant_o
);

  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  logic [Requesters-1:0] mask_q;
  logic [Requesters-1:0] old_q;
  logic [      AgeW-1:0] age_q       [Requesters];
  logic [Requesters-1:0] old_request;
  logic [Requesters-1:0] base;
  logic [Requesters-1:0] upper;
  logic [Requesters-1:0] pick;

  function automatic logic [Requesters-1:0] lowest(logic [Requesters-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  // SELECTION
  assign old_request = request_i & old_q;
  assign base = (old_request != '0) ? old_request : request_i;
  assign upper = base & mask_q;
  assign pick = (upper != '0) ? lowest(upper) : lowest(base);
  assign grant_o = enable_i ? pick : '0;

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '0;
    else if (grant_o != '0) mask_q <= ~(grant_o | (grant_o - 1'b1));
  end

  // AGES
  for (genvar i = 0; i < Requesters; i++) begin : g_age
    logic [AgeW-1:0] age_d;

    always_comb begin
      age_d = age_q[i];
      if (clear_i[i] || grant_o[i]) age_d = '0;
      else if (request_i[i] && age_q[i] != AgeW'(AgeLimit)) age_d = age_q[i] + 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[i] <= '0;
        old_q[i] <= 1'b0;
      end else begin
        age_q[i] <= age_d;
        old_q[i] <= (age_d == AgeW'(AgeLimit));
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);
  a_grant_when_able :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && request_i != '0 |-> grant_o != '0);
`endif

endmodule

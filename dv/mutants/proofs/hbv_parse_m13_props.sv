// Failure-arbiter properties of hbv_parse, bound into the unit for the M13 proof.
module hbv_parse_m13_props (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                          [3:0] engine_busy,
    input logic                          [3:0] engine_kill,
    input logic     [hbv_pkg::CTX_W-1:0]       engine_ctx      [4],
    input logic                          [3:0] report_valid,
    input logic                          [3:0] report_fail,
    input logic [hbv_pkg::MAX_CONTEXTS-1:0]    fail_onehot,
    input logic [hbv_pkg::MAX_CONTEXTS-1:0]    pend_valid_q,
    input hbv_pkg::hbv_parse_cmd_t             pend_q          [hbv_pkg::MAX_CONTEXTS]
);

  import hbv_pkg::*;

  logic [3:0] waiting;
  logic [MAX_CONTEXTS-1:0] request;
  logic [MAX_CONTEXTS-1:0] lowest;
  logic started_q = 1'b0;

  assign waiting = report_valid & report_fail;
  assign request = MAX_CONTEXTS'(waiting & ~engine_kill);
  assign lowest  = request & (~request + 1'b1);

  // RESET IN THE FIRST CYCLE
  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // HELPER INVARIANTS
  // A pending command sits at the index of its own context, and busy engines serve different
  // contexts, so a beat reaches at most one engine.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        if (pend_valid_q[c]) assert (pend_q[c].ctx == CTX_W'(c));
      end
      for (int e = 0; e < 4; e++) begin
        for (int f = e + 1; f < 4; f++) begin
          assert (!(engine_busy[e] && engine_busy[f] && engine_ctx[e] == engine_ctx[f]));
        end
      end
    end
  end

  // ARBITER CLAIMS
  // The mutant holds the pointer at zero, so it takes the lowest waiting failure. The second
  // assertion says the original takes the same one in every reachable state.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((waiting & (waiting - 1'b1)) == '0);
      assert (fail_onehot == lowest);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) cover (fail_onehot != '0);
  end

endmodule

bind hbv_parse hbv_parse_m13_props u_m13_props (.*);

// Write-backs of one lane still to come, one entry per future cycle.
module hbv_sched_pending #(
    parameter type         entry_t = logic,
    parameter int unsigned Depth   = 26
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       insert_i,
    input  logic   [$clog2(Depth)-1:0] insert_index_i,
    input  entry_t                     insert_entry_i,
    output entry_t [        Depth-1:0] entries_o
);

  localparam int unsigned IndexW = $clog2(Depth);

  entry_t [Depth-1:0] entries_q;

  assign entries_o = entries_q;

  // Entry k holds the write-back k cycles from now, so every entry moves down one place a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else begin
      for (int unsigned k = 0; k < Depth; k++) begin
        if (insert_i && insert_index_i == IndexW'(k)) entries_q[k] <= insert_entry_i;
        else if (k + 1 < Depth) entries_q[k] <= entries_q[k+1];
        else entries_q[k] <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_insert_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_i |-> insert_index_i < IndexW'(Depth));
  a_insert_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_i && insert_index_i + 1 < IndexW'(Depth) |-> entries_q[insert_index_i+1] == '0);
`endif

endmodule

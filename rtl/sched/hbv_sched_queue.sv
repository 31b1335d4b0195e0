// Shifting macro-operation queue of one context, with its two oldest entries in fixed places.
module hbv_sched_queue #(
    parameter type         entry_t = hbv_pkg::hbv_mop_t,
    parameter int unsigned Depth   = hbv_pkg::MOP_QUEUE_DEPTH
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         push_i,
    input  entry_t                       push_data_i,
    input  logic                         pop_i,
    output entry_t                       head_o,
    output entry_t                       next_o,
    output logic                         head_valid_o,
    output logic                         next_valid_o,
    output logic   [$clog2(Depth+1)-1:0] count_next_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  entry_t              storage_q   [Depth];
  logic   [CountW-1:0] count_q;
  logic   [CountW-1:0] count_d;
  logic   [CountW-1:0] write_index;
  logic                pop;

  assign pop          = pop_i && (count_q != '0);
  assign write_index  = count_q - CountW'(pop);
  assign head_o       = storage_q[0];
  assign next_o       = storage_q[1];
  assign head_valid_o = (count_q != '0);
  assign next_valid_o = (count_q > CountW'(1'b1));
  assign count_next_o = count_d;

  always_comb begin
    if (flush_i) count_d = '0;
    else count_d = count_q + CountW'(push_i) - CountW'(pop);
  end

  // COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_d;
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (push_i && CountW'(i) == write_index) storage_q[i] <= push_data_i;
      else if (pop && i + 1 < Depth) storage_q[i] <= storage_q[i+1];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q < CountW'(Depth));
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
`endif

endmodule

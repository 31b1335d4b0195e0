// Reference queue of hbv_fifo, checked against its ports.
module hbv_fifo_props #(
    parameter type         data_t = logic [7:0],
    parameter int unsigned Depth  = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         flush_i,
    input logic                         in_valid_i,
    input logic                         in_ready_o,
    input data_t                        in_data_i,
    input logic                         out_valid_o,
    input logic                         out_ready_i,
    input data_t                        out_data_o,
    input logic [$clog2(Depth+1)-1:0]   count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t [Depth-1:0] model_q;
  logic [CountW-1:0] model_count_q;
  logic              push;
  logic              pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // REFERENCE QUEUE
  // Entry 0 is the oldest. A pop shifts the queue down, and a push lands behind the last entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Depth; k++) begin
      if (pop && k + 1 < Depth) model_q[k] <= model_q[k+1];
      if (push && 32'(model_count_q) - 32'(pop) == k) model_q[k] <= in_data_i;
    end
  end

  // PROPERTIES
  // Nothing is lost or duplicated: every pop returns the oldest entry pushed and not yet popped,
  // and the FIFO offers data exactly while the reference queue holds some.
`ifdef FORMAL
  f_count : assert property (@(posedge clk_i) !rst_ni || count_o == model_count_q);
  f_valid : assert property (@(posedge clk_i) !rst_ni || out_valid_o == (model_count_q != '0));
  f_ready : assert property (@(posedge clk_i)
      !rst_ni || in_ready_o == (model_count_q != CountW'(Depth)));
  f_data : assert property (@(posedge clk_i) !rst_ni || !out_valid_o || out_data_o == model_q[0]);
`else
  a_count : assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == model_count_q);
  a_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o == (model_count_q != '0));
  a_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready_o == (model_count_q != CountW'(Depth)));
  a_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_data_o == model_q[0]);
`endif

endmodule

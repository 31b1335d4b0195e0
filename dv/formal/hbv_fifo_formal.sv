// Proof harness of hbv_fifo: free inputs, reset in the first cycle.
module hbv_fifo_formal #(
    parameter int unsigned Depth = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [7:0] in_data_i,
    input logic       out_ready_i
);

  typedef logic [7:0] data_t;

  logic                       in_ready;
  logic                       out_valid;
  data_t                      out_data;
  logic [$clog2(Depth+1)-1:0] count;
  logic                       started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  hbv_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  hbv_fifo_props #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

endmodule

// Reset synchronizer: asserts asynchronously, deasserts on the clock.
module hbv_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[Stages-2:0], 1'b1};
  end

  assign rst_sync_no = sync_q[Stages-1];

endmodule

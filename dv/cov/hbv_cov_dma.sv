module hbv_cov_dma #(
    parameter int unsigned Ids = 3,
    parameter int unsigned IdW = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                rvalid_i,
    input logic                rready_i,
    input logic [     IdW-1:0] rid_i,
    input logic [         1:0] rresp_i,
    input logic                rlast_i,
    input logic                bvalid_i,
    input logic                bready_i,
    input logic [         1:0] bresp_i,
    input logic                reads_outstanding_i
);

  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // BEAT POSITION IN ITS BURST
  logic [Ids-1:0] inside_q;  // a burst of this ID has delivered a beat but not its last
  logic           r_fire;
  logic           first;
  logic           middle;
  logic           last;

  assign r_fire = rvalid_i && rready_i && 32'(rid_i) < Ids;
  assign first  = r_fire && !inside_q[rid_i] && !rlast_i;
  assign middle = r_fire && inside_q[rid_i] && !rlast_i;
  assign last   = r_fire && inside_q[rid_i] && rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inside_q <= '0;
    else if (r_fire) inside_q[rid_i] <= !rlast_i;
  end

  // ERROR RESPONSES
  slverr_first_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
      first && rresp_i == RespSlvErr);
  slverr_middle_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
      middle && rresp_i == RespSlvErr);
  slverr_last_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
      last && rresp_i == RespSlvErr);
  decerr_first_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
      first && rresp_i == RespDecErr);
  decerr_middle_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
      middle && rresp_i == RespDecErr);
  decerr_last_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
      last && rresp_i == RespDecErr);
  slverr_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_i && bready_i && bresp_i == RespSlvErr);
  decerr_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_i && bready_i && bresp_i == RespDecErr);

  // RESET IN MID-TRAFFIC
  // The flag starts clear so that the random initial state never counts as traffic.
  logic reading_q = 1'b0;

  always_ff @(posedge clk_i) reading_q <= rst_ni && reads_outstanding_i;

  reset_with_reads : cover property (@(posedge clk_i) !rst_ni && reading_q);

endmodule

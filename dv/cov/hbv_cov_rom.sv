module hbv_cov_rom #(
    parameter int unsigned Words = 1,
    parameter int unsigned PcW   = 10,
    parameter int unsigned Unit  = 0   // keeps the points of each ROM apart
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           advance_i,
    input logic [PcW-1:0] pc_i
);

  // EVERY MICROCODE WORD EXECUTED
  // Points in a loop stay unlabeled, because the simulator merges labeled ones across indices.
  for (genvar w = 0; w < Words; w++) begin : g_word
    cover property (@(posedge clk_i) disable iff (!rst_ni) advance_i && pc_i == PcW'(w));
  end

endmodule

module hbv_cov_pages #(
    parameter int unsigned Pages    = 16,
    parameter int unsigned Contexts = 16
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [Pages-1:0]        take_i,
    input logic                    head_valid_i,
    input logic [Contexts-1:0]     head_i,
    input logic [Contexts-1:0]     fits_i
);

  // EVERY PAGE GRANTED
  // Points in a loop stay unlabeled, because the simulator merges labeled ones across indices.
  for (genvar p = 0; p < Pages; p++) begin : g_page_granted
    cover property (@(posedge clk_i) disable iff (!rst_ni) take_i[p]);
  end

  // A REQUEST WAITING FOR PAGES
  request_waits : cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_i && (head_i & fits_i) == '0);

endmodule

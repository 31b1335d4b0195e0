// Random traffic through hbv_fifo of depths 1, 3 and 4, checked by the bound reference queue.
module tb_formal_fifo;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumFifos = 3;
  localparam int unsigned Depths[NumFifos] = '{1, 3, 4};

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [NumFifos-1:0]    flush;
  logic [NumFifos-1:0]    in_valid;
  logic [NumFifos-1:0]    in_ready;
  logic [NumFifos-1:0][7:0] in_data;
  logic [NumFifos-1:0]    out_valid;
  logic [NumFifos-1:0]    out_ready;
  logic [NumFifos-1:0][7:0] out_data;
  int unsigned            pops[NumFifos];

  always #5 clk = ~clk;

  for (genvar f = 0; f < NumFifos; f++) begin : g_fifo
    logic [$clog2(Depths[f]+1)-1:0] count;

    hbv_fifo #(
        .data_t(logic [7:0]),
        .Depth (Depths[f])
    ) u_fifo (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush[f]),
        .in_valid_i (in_valid[f]),
        .in_ready_o (in_ready[f]),
        .in_data_i  (in_data[f]),
        .out_valid_o(out_valid[f]),
        .out_ready_i(out_ready[f]),
        .out_data_o (out_data[f]),
        .count_o    (count)
    );
  end

  // STIMULUS
  // Inputs change after the falling edge. Each FIFO gets its own mix of fill and drain rates,
  // a rare flush, and one reset in mid-traffic.
  initial begin
    rst_n     = 1'b0;
    flush     = '0;
    in_valid  = '0;
    in_data   = '0;
    out_ready = '0;
    pops      = '{default: 0};
    void'($urandom(1));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = (cycle != Cycles / 2);
      for (int unsigned f = 0; f < NumFifos; f++) begin
        if (out_valid[f] && out_ready[f]) pops[f]++;
        in_valid[f]  = $urandom_range(0, 3) < f + 1;
        in_data[f]   = 8'($urandom);
        out_ready[f] = $urandom_range(0, 3) < 3 - f;
        flush[f]     = $urandom_range(0, 499) == 0;
      end
    end

    for (int unsigned f = 0; f < NumFifos; f++) begin
      if (pops[f] < Cycles / 8) $error("FIFO %0d popped only %0d words", f, pops[f]);
      $display("FIFO of depth %0d: %0d words popped", Depths[f], pops[f]);
    end
    $finish;
  end

endmodule

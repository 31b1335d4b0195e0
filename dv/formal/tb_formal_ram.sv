// Random reads and writes of hbv_ram_1r1w, checked by the bound reference array.
module tb_formal_ram;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 8;
  localparam int unsigned AddrW = 3;

  logic             clk = 1'b0;
  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic             re_through;
  logic [AddrW-1:0] raddr_through;
  logic             re_first;
  logic [AddrW-1:0] raddr_first;
  logic [Width-1:0] rdata_through;
  logic [Width-1:0] rdata_first;

  always #5 clk = ~clk;

  // Both arrays take the same writes. The read-first one is read only at other words.
  hbv_ram_1r1w #(
      .Width       (Width),
      .Depth       (Depth),
      .WriteThrough(1'b1)
  ) u_through (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re_through),
      .raddr_i(raddr_through),
      .rdata_o(rdata_through)
  );

  hbv_ram_1r1w #(
      .Width      (Width),
      .Depth      (Depth),
      .NoCollision(1'b1)
  ) u_first (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re_first),
      .raddr_i(raddr_first),
      .rdata_o(rdata_first)
  );

  // STIMULUS
  initial begin
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    re_through = 1'b0;
    raddr_through = '0;
    re_first = 1'b0;
    raddr_first = '0;
    void'($urandom(1));

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      we = $urandom_range(0, 1);
      waddr = AddrW'($urandom);
      wdata = Width'($urandom);
      re_through = $urandom_range(0, 1);
      raddr_through = ($urandom_range(0, 3) == 0) ? waddr : AddrW'($urandom);
      re_first = $urandom_range(0, 1);
      raddr_first = AddrW'($urandom);
      if (we && raddr_first == waddr) raddr_first = waddr + 1'b1;
    end

    // One read of the word being written, which the collision check must report.
    if ($test$plusargs("collide")) begin
      @(negedge clk);
      we = 1'b1;
      re_first = 1'b1;
      raddr_first = waddr;
      @(negedge clk);
      we = 1'b0;
      re_first = 1'b0;
      @(negedge clk);
    end
    $display("%0d cycles of reads and writes", Cycles);
    $finish;
  end

endmodule

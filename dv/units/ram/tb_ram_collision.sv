// RAM wrapper instances that promise never to read the word they write in the same cycle.
module tb_ram_collision;

  localparam int unsigned SmallWidth = 32;
  localparam int unsigned SmallDepth = 16;  // 512 bits, flops in either mode
  localparam int unsigned LargeWidth = 384;
  localparam int unsigned LargeDepth = 64;  // 24,576 bits, macros with HBV_RAM_MACROS
  localparam int unsigned Words = 300;

  /* verilator lint_off PROCASSINIT */
  logic clk = 1'b0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  /* verilator lint_on PROCASSINIT */

  always #5 clk = ~clk;

  logic                          small_we;
  logic [$clog2(SmallDepth)-1:0] small_waddr;
  logic [        SmallWidth-1:0] small_wdata;
  logic                          small_re;
  logic [$clog2(SmallDepth)-1:0] small_raddr;
  logic [        SmallWidth-1:0] small_rdata;

  logic                          large_we;
  logic [$clog2(LargeDepth)-1:0] large_waddr;
  logic [        LargeWidth-1:0] large_wdata;
  logic                          large_re;
  logic [$clog2(LargeDepth)-1:0] large_raddr;
  logic [        LargeWidth-1:0] large_rdata;

  hbv_ram_1r1w #(
      .Width      (SmallWidth),
      .Depth      (SmallDepth),
      .NoCollision(1'b1)
  ) u_small (
      .clk_i  (clk),
      .we_i   (small_we),
      .waddr_i(small_waddr),
      .wdata_i(small_wdata),
      .re_i   (small_re),
      .raddr_i(small_raddr),
      .rdata_o(small_rdata)
  );

  hbv_ram_1r1w #(
      .Width      (LargeWidth),
      .Depth      (LargeDepth),
      .NoCollision(1'b1)
  ) u_large (
      .clk_i  (clk),
      .we_i   (large_we),
      .waddr_i(large_waddr),
      .wdata_i(large_wdata),
      .re_i   (large_re),
      .raddr_i(large_raddr),
      .rdata_o(large_rdata)
  );

  // REFERENCE ARRAYS
  logic [SmallWidth-1:0] small_ref[SmallDepth];
  logic [LargeWidth-1:0] large_ref[LargeDepth];
  bit small_known[SmallDepth];
  bit large_known[LargeDepth];

  function automatic logic [LargeWidth-1:0] random_word();
    logic [LargeWidth-1:0] word;
    for (int unsigned k = 0; k < LargeWidth / 32; k++) word[32*k+:32] = $urandom;
    return word;
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Drive both ports between edges. Outside the collision a read never meets the write of its
  // own instance, and the read of the previous cycle is compared one cycle later.
  task automatic traffic(int unsigned cycles);
    bit                            small_pending = 0;
    bit                            large_pending = 0;
    logic [$clog2(SmallDepth)-1:0] small_last;
    logic [$clog2(LargeDepth)-1:0] large_last;
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (small_pending && small_known[small_last]) begin
        check(small_rdata == small_ref[small_last], $sformatf("small word %0d", small_last));
      end
      if (large_pending && large_known[large_last]) begin
        check(large_rdata == large_ref[large_last], $sformatf("large word %0d", large_last));
      end

      small_we = $urandom_range(1, 0) == 1;
      small_waddr = $clog2(SmallDepth)'($urandom_range(SmallDepth - 1, 0));
      small_wdata = SmallWidth'(random_word());
      small_re = $urandom_range(1, 0) == 1;
      small_raddr = $clog2(SmallDepth)'($urandom_range(SmallDepth - 1, 0));
      if (small_we && small_re && small_raddr == small_waddr) small_raddr = small_raddr + 1'b1;

      large_we = $urandom_range(1, 0) == 1;
      large_waddr = $clog2(LargeDepth)'($urandom_range(LargeDepth - 1, 0));
      large_wdata = random_word();
      large_re = $urandom_range(1, 0) == 1;
      large_raddr = $clog2(LargeDepth)'($urandom_range(LargeDepth - 1, 0));
      if (large_we && large_re && large_raddr == large_waddr) large_raddr = large_raddr + 1'b1;

      small_pending = small_re;
      small_last = small_raddr;
      large_pending = large_re;
      large_last = large_raddr;
      if (small_we) begin
        small_ref[small_waddr] = small_wdata;
        small_known[small_waddr] = 1;
      end
      if (large_we) begin
        large_ref[large_waddr] = large_wdata;
        large_known[large_waddr] = 1;
      end
    end
    @(negedge clk);
    if (small_pending && small_known[small_last]) begin
      check(small_rdata == small_ref[small_last], $sformatf("small word %0d", small_last));
    end
    if (large_pending && large_known[large_last]) begin
      check(large_rdata == large_ref[large_last], $sformatf("large word %0d", large_last));
    end
    small_we = 0;
    small_re = 0;
    large_we = 0;
    large_re = 0;
  endtask

  // One cycle in which the chosen instance writes and reads the same in-range word
  task automatic collide(string which);
    @(negedge clk);
    if (which == "small") begin
      small_we = 1;
      small_waddr = 3;
      small_wdata = 32'h0BAD_C0DE;
      small_re = 1;
      small_raddr = 3;
    end else begin
      large_we = 1;
      large_waddr = 5;
      large_wdata = random_word();
      large_re = 1;
      large_raddr = 5;
    end
    $display("collision: %s writes and reads word %0d at time %0t", which,
             which == "small" ? 3 : 5, $time + 5);
    @(negedge clk);
    small_we = 0;
    small_re = 0;
    large_we = 0;
    large_re = 0;
  endtask

  initial begin
    string which;
    small_we = 0;
    small_re = 0;
    large_we = 0;
    large_re = 0;
    if (!$value$plusargs("collide=%s", which)) which = "none";
    if (!(which inside {"none", "small", "large"})) $fatal(1, "unknown +collide=%s", which);

    traffic(Words);
    if (which != "none") collide(which);
    traffic(Words);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "RAM wrapper traffic failed");
    $finish;
  end

endmodule

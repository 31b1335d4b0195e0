// RAM wrapper checks: random traffic on several geometries against reference arrays.
module tb_orf_ram (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  int unsigned passed = 0;
  int unsigned failed = 0;
  logic        run = 1'b0;

  task automatic report(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // INSTANCES
  tb_orf_ram_port #(
      .Width(384),
      .Depth(256),
      .WriteThrough(1'b1),
      .Name("bank")
  ) u_bank (
      .clk_i(clk_i),
      .run_i(run)
  );
  tb_orf_ram_port #(
      .Width(384),
      .Depth(1920),
      .WriteThrough(1'b1),
      .Name("pair")
  ) u_pair (
      .clk_i(clk_i),
      .run_i(run)
  );
  tb_orf_ram_port #(
      .Width(384),
      .Depth(64),
      .WriteThrough(1'b0),
      .Name("const")
  ) u_const (
      .clk_i(clk_i),
      .run_i(run)
  );
  tb_orf_ram_port #(
      .Width(100),
      .Depth(300),
      .WriteThrough(1'b0),
      .Name("odd")
  ) u_odd (
      .clk_i(clk_i),
      .run_i(run)
  );
  tb_orf_ram_port #(
      .Width(32),
      .Depth(16),
      .WriteThrough(1'b1),
      .Name("small")
  ) u_small (
      .clk_i(clk_i),
      .run_i(run)
  );

  // MACRO MAPPING
  // Address 200 of the bank geometry is word 72 of macro row 1, and the small array
  // stays in flops either way.
  task automatic check_mapping();
    logic [383:0] word;
    word = u_bank.model[200];
`ifdef HBV_RAM_MACROS
    report(
        u_bank.u_dut.g_macro.g_row[1].g_column[0].u_macro.storage_q[72] == word[63:0]
           && u_bank.u_dut.g_macro.g_row[1].g_column[5].u_macro.storage_q[72] == word[383:320],
        "bank word 200 is not in macro row 1");
`else
    report(u_bank.u_dut.g_flops.storage_q[200] == word, "bank word 200 is not in the flops");
`endif
    report(u_small.u_dut.g_flops.storage_q[3] == u_small.model[3], "small array left the flops");
  endtask

  initial begin
    done_o = 1'b0;
    repeat (2) @(posedge clk_i);
    run = 1'b1;
    repeat (6000) @(posedge clk_i);
    run = 1'b0;
    repeat (3) @(posedge clk_i);

    #1;
    u_bank.write_now(8'd200);
    #1;
    u_small.write_now(4'd3);
    @(posedge clk_i);
    #1;
    check_mapping();

    passed_o = passed + u_bank.passed + u_pair.passed + u_const.passed + u_odd.passed
        + u_small.passed;
    failed_o = failed + u_bank.failed + u_pair.failed + u_const.failed + u_odd.failed
        + u_small.failed;
    u_bank.close_trace();
    u_pair.close_trace();
    u_const.close_trace();
    u_odd.close_trace();
    u_small.close_trace();
    done_o = 1'b1;
  end

endmodule

// One wrapper geometry with its own reference array and checker.
module tb_orf_ram_port #(
    parameter  int unsigned Width        = 384,
    parameter  int unsigned Depth        = 64,
    parameter  bit          WriteThrough = 1'b0,
    parameter  string       Name         = "ram",
    localparam int unsigned AddrW        = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic run_i
);

  logic                        we = 1'b0;
  logic            [AddrW-1:0] waddr = '0;
  logic            [Width-1:0] wdata = '0;
  logic                        re = 1'b0;
  logic            [AddrW-1:0] raddr = '0;
  logic            [Width-1:0] rdata;

  logic            [Width-1:0] model               [Depth];
  logic                        written             [Depth];
  logic                        expect_valid = 1'b0;
  logic            [Width-1:0] expect_data;
  logic            [AddrW-1:0] expect_addr;
  int unsigned                 passed = 0;
  int unsigned                 failed = 0;
  longint unsigned             cycle = 0;

  hbv_ram_1r1w #(
      .Width       (Width),
      .Depth       (Depth),
      .WriteThrough(WriteThrough),
      .NoCollision (!WriteThrough)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Every geometry writes its reads to its own trace file, for the comparison of builds.
  int trace_file;

  initial begin
    string prefix;
    for (int i = 0; i < Depth; i++) written[i] = 1'b0;
    if (!$value$plusargs("ram_trace=%s", prefix)) prefix = "ram_trace";
    trace_file = $fopen({prefix, ".", Name}, "w");
  end

  task automatic close_trace();
    $fclose(trace_file);
  endtask

  // RANDOM SOURCE
  // A private generator per geometry keeps the stimulus identical in both builds, whatever
  // order the simulator runs the instances in.
  longint unsigned rng_state = 64'h9e3779b97f4a7c15 ^ (64'(Width) << 32) ^ 64'(Depth);

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 64) word[i+:64] = next_random();
    return word;
  endfunction

  // Used after the random phase to place a known word.
  task automatic write_now(logic [AddrW-1:0] address);
    we    <= 1'b1;
    waddr <= address;
    wdata <= random_word();
    re    <= 1'b0;
    @(posedge clk_i);
    model[address]   = wdata;
    written[address] = 1'b1;
    we <= 1'b0;
  endtask

  // STIMULUS AND CHECK
  // A read driven for one cycle must show its word during the next cycle, which is
  // checked at that cycle's falling edge.
  logic             check_valid = 1'b0;
  logic [Width-1:0] check_data;
  logic [AddrW-1:0] check_addr;

  always @(negedge clk_i) begin
    if (check_valid) begin
      if (rdata === check_data) passed++;
      else begin
        failed++;
        $display("FAIL %s: read of %0d returned %h, expected %h", Name, check_addr, rdata,
                 check_data);
      end
      $fwrite(trace_file, "%0d %s %0d %h\n", cycle, Name, check_addr, rdata);
    end
  end

  always @(posedge clk_i) begin
    check_valid  <= expect_valid;
    check_data   <= expect_data;
    check_addr   <= expect_addr;
    expect_valid <= 1'b0;

    if (run_i) begin
      logic                        do_write;
      logic                        do_read;
      logic            [AddrW-1:0] write_address;
      logic            [AddrW-1:0] read_address;
      logic            [Width-1:0] write_word;
      longint unsigned             draw;

      draw = next_random();
      do_write = draw[1:0] != 2'd0;
      do_read = draw[3:2] != 2'd0;
      write_address = AddrW'(draw[47:16] % Depth);
      read_address = AddrW'(draw[63:48] % Depth);
      // Collisions are frequent on purpose where they are defined.
      if (WriteThrough && draw[6:4] == 3'd0) read_address = write_address;
      if (!WriteThrough && do_write && write_address == read_address) do_read = 1'b0;
      if (do_read && !written[read_address] && !(do_write && write_address == read_address)) begin
        do_read = 1'b0;
      end
      write_word = random_word();

      we    <= do_write;
      waddr <= write_address;
      wdata <= write_word;
      re    <= do_read;
      raddr <= read_address;

      if (do_write) begin
        model[write_address]   = write_word;
        written[write_address] = 1'b1;
      end
      if (do_read) begin
        expect_valid <= 1'b1;
        expect_data  <= model[read_address];
        expect_addr  <= read_address;
      end
    end else begin
      we <= 1'b0;
      re <= 1'b0;
    end
    cycle++;
  end

endmodule

module hbv_tb_host
  import hbv_tb_pkg::*;
(
    input  logic        clk_i,
    output logic [11:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  localparam int unsigned StallLimit = 2000;

  bit busy = 0;
  bit trace = 0;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    bready  = 1;
    arvalid = 0;
    rready  = 1;
    awaddr  = 0;
    wdata   = 0;
    wstrb   = 0;
    araddr  = 0;
  end

  // Tasks may be called from parallel processes, so one access runs at a time
  task automatic acquire();
    while (busy) @(posedge clk_i);
    busy = 1;
  endtask

  // A register access that waits this long ends the test, because every later step would wait too
  function automatic void stalled(string what);
    check(0, $sformatf("%s stalled for %0d cycles", what, StallLimit));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fatal(1, "register port stalled");
  endfunction

  // REGISTER ACCESS
  task automatic write(logic [11:0] addr, logic [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned waited = 0;
    acquire();
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    while (!(aw_done && w_done) && waited < StallLimit) begin
      @(posedge clk_i);
      waited++;
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
    end
    if (aw_done && w_done) begin
      do begin
        @(posedge clk_i);
        waited++;
      end while (!bvalid && waited < StallLimit);
    end
    if (waited >= StallLimit) begin
      stalled($sformatf(
              "register write %h: address %0s, data %0s, response %0s",
              addr,
              aw_done ? "taken" : "waiting",
              w_done ? "taken" : "waiting",
              bvalid ? "given" : "missing"
              ));
    end
    check(bresp == RESP_OKAY, $sformatf("write %h got response %0d", addr, bresp));
    if (trace) $display("[%0d] write %h %h", cycle, addr, data);
    busy = 0;
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    int unsigned waited = 0;
    acquire();
    araddr  <= addr;
    arvalid <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!arready && waited < StallLimit);
    arvalid <= 1'b0;
    while (!rvalid && waited < StallLimit) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= StallLimit) stalled($sformatf("register read %h", addr));
    data = rdata;
    check(rresp == RESP_OKAY, $sformatf("read %h got response %0d", addr, rresp));
    if (trace) $display("[%0d] read %h %h", cycle, addr, data);
    busy = 0;
  endtask

  // Read and compare under a mask
  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1,
                            string what = "");
    logic [31:0] data;
    read(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "%s register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
  endtask

  task automatic read64(logic [11:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read(addr, low);
    read(addr + 12'd4, high);
    value = longint'({high, low});
  endtask

endmodule

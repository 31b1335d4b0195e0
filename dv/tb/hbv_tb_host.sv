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

  // PORT DRIVE
  // The tasks stage a port value and count the drive, and one process per port makes the
  // nonblocking assignment. The simulator keeps a flag for every nonblocking assignment at every
  // call site of a task and tests them all on every edge, which took a third of a run. The staged
  // values start as the ports do, because the simulator may run each process once at time zero.
  logic [11:0] awaddr_next = 0;
  logic        awvalid_next = 0;
  logic [31:0] wdata_next = 0;
  logic [ 3:0] wstrb_next = 0;
  logic        wvalid_next = 0;
  logic [11:0] araddr_next = 0;
  logic        arvalid_next = 0;
  int unsigned awaddr_drives = 0;
  int unsigned awvalid_drives = 0;
  int unsigned wdata_drives = 0;
  int unsigned wstrb_drives = 0;
  int unsigned wvalid_drives = 0;
  int unsigned araddr_drives = 0;
  int unsigned arvalid_drives = 0;

  always @(awaddr_drives) awaddr <= awaddr_next;
  always @(awvalid_drives) awvalid <= awvalid_next;
  always @(wdata_drives) wdata <= wdata_next;
  always @(wstrb_drives) wstrb <= wstrb_next;
  always @(wvalid_drives) wvalid <= wvalid_next;
  always @(araddr_drives) araddr <= araddr_next;
  always @(arvalid_drives) arvalid <= arvalid_next;

  function automatic void drive_aw(logic [11:0] addr);
    awaddr_next  = addr;
    awvalid_next = 1'b1;
    awaddr_drives++;
    awvalid_drives++;
  endfunction

  function automatic void drive_w(logic [31:0] data, logic [3:0] strobes = 4'hF);
    wdata_next  = data;
    wstrb_next  = strobes;
    wvalid_next = 1'b1;
    wdata_drives++;
    wstrb_drives++;
    wvalid_drives++;
  endfunction

  function automatic void drive_ar(logic [11:0] addr);
    araddr_next  = addr;
    arvalid_next = 1'b1;
    araddr_drives++;
    arvalid_drives++;
  endfunction

  function automatic void drop_awvalid();
    awvalid_next = 1'b0;
    awvalid_drives++;
  endfunction

  function automatic void drop_wvalid();
    wvalid_next = 1'b0;
    wvalid_drives++;
  endfunction

  function automatic void drop_arvalid();
    arvalid_next = 1'b0;
    arvalid_drives++;
  endfunction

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
    drive_aw(addr);
    drive_w(data);
    while (!(aw_done && w_done) && waited < StallLimit) begin
      @(posedge clk_i);
      waited++;
      if (awvalid && awready) begin
        aw_done = 1;
        drop_awvalid();
      end
      if (wvalid && wready) begin
        w_done = 1;
        drop_wvalid();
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

  // The address and data are offered from the falling edge before rising edge `at`, as the cycle
  // counter numbers them, so a ready slave takes both at that edge. The caller must call before
  // that falling edge, and a late call fails.
  task automatic write_at(logic [11:0] addr, logic [31:0] data, longint at);
    @(negedge clk_i);
    while (cycle < at - 1) @(negedge clk_i);
    check(cycle == at - 1, $sformatf("write %h timed for cycle %0d offered at cycle %0d", addr, at,
                                     cycle + 1));
    write(addr, data);
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    int unsigned waited = 0;
    acquire();
    drive_ar(addr);
    do begin
      @(posedge clk_i);
      waited++;
    end while (!arready && waited < StallLimit);
    drop_arvalid();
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

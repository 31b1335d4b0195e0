// One-read one-write RAM wrapper with one cycle of read latency.
module hbv_ram_1r1w #(
    parameter int unsigned Width = 384,
    parameter int unsigned Depth = 64,
    parameter bit WriteThrough = 1'b0,  // a read meeting a write of its address gets the new word
    parameter bit NoCollision = 1'b0,  // the user never reads the address it writes that cycle
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef HBV_RAM_MACROS
  localparam int unsigned MacroThreshold = 4096;  // bits, larger arrays map to macros
  localparam bit UseMacros = (Width * Depth > MacroThreshold);
`else
  localparam bit UseMacros = 1'b0;
`endif

  logic [Width-1:0] array_rdata;

  if (!WriteThrough && !NoCollision) begin : g_collision_unhandled
    $error("hbv_ram_1r1w: set WriteThrough, or NoCollision where reads never meet writes");
  end

  // STORAGE
  if (UseMacros) begin : g_macro
`ifdef HBV_RAM_MACROS
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? AddrW - MacroAddrW : 1;
    localparam int unsigned LowW = (AddrW < MacroAddrW) ? AddrW : MacroAddrW;

    logic [Columns*MacroWidth-1:0] wdata_padded;
    logic [        MacroAddrW-1:0] waddr_low;
    logic [        MacroAddrW-1:0] raddr_low;
    logic [              RowW-1:0] write_row;
    logic [              RowW-1:0] read_row;
    logic [              RowW-1:0] read_row_q;
    logic [Columns*MacroWidth-1:0] row_rdata    [2**RowW];  // rows past the last read as zero

    always_comb begin
      wdata_padded            = '0;
      wdata_padded[Width-1:0] = wdata_i;
      waddr_low               = '0;
      waddr_low[LowW-1:0]     = waddr_i[LowW-1:0];
      raddr_low               = '0;
      raddr_low[LowW-1:0]     = raddr_i[LowW-1:0];
    end

    if (Rows > 1) begin : g_rows
      assign write_row = waddr_i[AddrW-1:MacroAddrW];
      assign read_row  = raddr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // The macro registers the read address, so only the row select is held here.
    always_ff @(posedge clk_i) begin
      if (re_i) read_row_q <= read_row;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam logic [RowW-1:0] RowIndex = RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == RowIndex)),
            .waddr_in (waddr_low),
            .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == RowIndex)),
            .raddr_in (raddr_low),
            .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    for (genvar row = Rows; row < 2 ** RowW; row++) begin : g_no_row
      assign row_rdata[row] = '0;
    end

    assign array_rdata = row_rdata[read_row_q][Width-1:0];
`endif
  end else begin : g_flops
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) storage_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) array_rdata <= (32'(raddr_i) < Depth) ? storage_q[raddr_i] : '0;
    end
  end

  // WRITE-THROUGH
  // Without it, a read of the address written in the same cycle returns old data in flops
  // and undefined data in the macros, so a user must keep the two apart and set NoCollision.
  if (WriteThrough) begin : g_write_through
    logic             bypass_q;
    logic [Width-1:0] bypass_data_q;
    logic             collision;

    assign collision = we_i && re_i && (waddr_i == raddr_i);

    always_ff @(posedge clk_i) begin
      if (re_i) bypass_q <= collision;
      if (collision) bypass_data_q <= wdata_i;
    end

    assign rdata_o = bypass_q ? bypass_data_q : array_rdata;
  end else begin : g_read_first
    assign rdata_o = array_rdata;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A user may drive the ports from registers, which hold random values until the first edge
  // has passed, so the checks start after it.
  /* verilator lint_off PROCASSINIT */  // a simulation flag that starts low
  logic clocked_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) clocked_q <= 1'b1;

  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!clocked_q) we_i |-> 32'(waddr_i) < Depth);
  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!clocked_q) re_i |-> 32'(raddr_i) < Depth);
  if (NoCollision) begin : g_no_collision
    a_no_collision :
    assert property (@(posedge clk_i) disable iff (!clocked_q)
        we_i && re_i |-> waddr_i != raddr_i);
  end
`endif

endmodule

// Simulation model of the PDK's 128 x 64 register-file macro, synchronous read.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Words = 128;

  logic [63:0] storage_q[Words];

  // WRITE
  always_ff @(posedge wclk) begin
    if (wen_in) storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // READ
  // The library gives no order for a read and a write of one word on the same edge, so
  // the model returns unknown data there to expose any design that relies on either.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) rdata_out <= 'x;
      else rdata_out <= storage_q[raddr_in];
    end
  end

endmodule

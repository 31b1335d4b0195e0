// Constant table: fixed ROM and host-loaded RAM, one read port per lane.
module hbv_orf_const
  import hbv_pkg::*;
#(
    parameter type         const_wr_t = hbv_const_wr_t,
    parameter int unsigned ReadPorts  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      wr_valid_i,
    input const_wr_t wr_i,

    input  logic [ReadPorts-1:0]              re_i,
    input  logic [ReadPorts-1:0][CONST_W-1:0] index_i,
    output fp_t  [ReadPorts-1:0]              rdata_o
);

  localparam int unsigned LoadedW = $clog2(CONST_LOADED);

  // INDEX DECODE
  // The fixed part is 00xxxxxx and the loaded part 01xxxxxx and 10xxxxxx, so the RAM address,
  // index - 64, is the top index bit over the low six bits and needs no subtractor.
  if (CONST_LOADED_BASE != 2 ** (CONST_W - 2) || NUM_CONSTS != 3 * CONST_LOADED_BASE)
  begin : g_layout_unsupported
    $error("hbv_orf_const: the index decode needs entries 64..191 loaded of an 8-bit index");
  end

  logic                              loaded_we;
  logic [  LoadedW-1:0]              write_address;
  logic [ReadPorts-1:0]              read_fixed;
  logic [ReadPorts-1:0][LoadedW-1:0] read_address;

  assign loaded_we     = wr_valid_i && (wr_i.index[CONST_W-1] != wr_i.index[CONST_W-2]);
  assign write_address = {wr_i.index[CONST_W-1], wr_i.index[LoadedW-2:0]};

  for (genvar port = 0; port < ReadPorts; port++) begin : g_decode
    assign read_fixed[port]   = index_i[port][CONST_W-1:CONST_W-2] == 2'b00;
    assign read_address[port] = {index_i[port][CONST_W-1], index_i[port][LoadedW-2:0]};
  end

  for (genvar port = 0; port < ReadPorts; port++) begin : g_port
    logic fixed_re;
    logic loaded_re;
    fp_t  rom_data;
    fp_t  rom_q;
    fp_t  loaded_data;
    logic loaded_q;

    assign fixed_re  = re_i[port] && read_fixed[port];
    assign loaded_re = re_i[port] && !read_fixed[port];

    // FIXED PART
    hbv_const_rom u_rom (
        .index_i(index_i[port]),
        .data_o (rom_data)
    );

    always_ff @(posedge clk_i) begin
      if (fixed_re) rom_q <= rom_data;
      if (re_i[port]) loaded_q <= !read_fixed[port];
    end

    // LOADED PART, one copy per port
    // Writes come only while the table is unlocked, and only map microcode reads the loaded
    // part, for jobs admitted while it was locked. Unlock is refused while any job is in flight.
    hbv_ram_1r1w #(
        .Width      (FP_W),
        .Depth      (CONST_LOADED),
        .NoCollision(1'b1)
    ) u_loaded (
        .clk_i  (clk_i),
        .we_i   (loaded_we),
        .waddr_i(write_address),
        .wdata_i(wr_i.data),
        .re_i   (loaded_re),
        .raddr_i(read_address[port]),
        .rdata_o(loaded_data)
    );

    assign rdata_o[port] = loaded_q ? loaded_data : rom_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar port = 0; port < ReadPorts; port++) begin : g_port_checks
    a_read_in_table :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        re_i[port] |-> 32'(index_i[port]) < NUM_CONSTS);
    a_read_address :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        re_i[port] && !read_fixed[port] |->
        32'(read_address[port]) == 32'(index_i[port]) - CONST_LOADED_BASE);
  end

  a_write_loaded_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i |-> 32'(wr_i.index) >= CONST_LOADED_BASE && 32'(wr_i.index) < NUM_CONSTS);
  a_write_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded_we |-> 32'(write_address) == 32'(wr_i.index) - CONST_LOADED_BASE);
`endif

endmodule

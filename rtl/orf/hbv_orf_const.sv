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

  localparam int unsigned LoadedEntries = NUM_CONSTS - CONST_LOADED_BASE;
  localparam int unsigned LoadedW = $clog2(LoadedEntries);

  logic loaded_we;

  assign loaded_we = wr_valid_i && (wr_i.index >= CONST_W'(CONST_LOADED_BASE));

  for (genvar port = 0; port < ReadPorts; port++) begin : g_port
    logic fixed_re;
    logic loaded_re;
    logic is_loaded;
    fp_t  rom_data;
    fp_t  rom_q;
    fp_t  loaded_data;
    logic loaded_q;

    assign is_loaded = index_i[port] >= CONST_W'(CONST_LOADED_BASE);
    assign fixed_re  = re_i[port] && !is_loaded;
    assign loaded_re = re_i[port] && is_loaded;

    // FIXED PART
    hbv_const_rom u_rom (
        .index_i(index_i[port]),
        .data_o (rom_data)
    );

    always_ff @(posedge clk_i) begin
      if (fixed_re) rom_q <= rom_data;
      if (re_i[port]) loaded_q <= is_loaded;
    end

    // LOADED PART, one copy per port
    // Writes come only while the table is unlocked, and only map microcode reads the loaded
    // part, for jobs admitted while it was locked. Unlock is refused while any job is in flight.
    hbv_ram_1r1w #(
        .Width      (FP_W),
        .Depth      (LoadedEntries),
        .NoCollision(1'b1)
    ) u_loaded (
        .clk_i  (clk_i),
        .we_i   (loaded_we),
        .waddr_i(LoadedW'(wr_i.index - CONST_W'(CONST_LOADED_BASE))),
        .wdata_i(wr_i.data),
        .re_i   (loaded_re),
        .raddr_i(LoadedW'(index_i[port] - CONST_W'(CONST_LOADED_BASE))),
        .rdata_o(loaded_data)
    );

    assign rdata_o[port] = loaded_q ? loaded_data : rom_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_loaded_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i |-> 32'(wr_i.index) >= CONST_LOADED_BASE);
`endif

endmodule

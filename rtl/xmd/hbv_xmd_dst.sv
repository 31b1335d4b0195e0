// DST copies of the hash streams, taken from the DST table when a job starts.
module hbv_xmd_dst #(
    parameter int unsigned NumStreams = 4,
    localparam int unsigned StreamW = $clog2(NumStreams)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           grant_i,
    input  logic [            StreamW-1:0] grant_stream_i,
    input  logic [hbv_pkg::DST_SLOT_W-1:0] grant_slot_i,
    input  logic [         NumStreams-1:0] copy_want_i,
    input  logic [         NumStreams-1:0] drop_i,
    input  logic [                    7:0] dst_len_i     [NumStreams],
    output logic [         NumStreams-1:0] copy_take_o,
    output logic [         NumStreams-1:0] copy_done_o,
    output logic                           dst_rd_en_o,
    output logic [hbv_pkg::DST_SLOT_W-1:0] dst_rd_slot_o,
    output logic [                    5:0] dst_rd_word_o,
    input  logic [                   31:0] dst_rd_data_i,
    input  logic                           read_i,
    input  logic [            StreamW-1:0] read_stream_i,
    input  logic [                    3:0] read_word_i,
    output logic [                  127:0] read_data_o
);

  import hbv_pkg::*;

  localparam int unsigned DstWords = 16;  // 128-bit words per stream, DST_prime up to 256 bytes
  localparam int unsigned DstRamDepth = NumStreams * DstWords;

  typedef logic [StreamW-1:0] stream_t;

  logic [DST_SLOT_W-1:0] dst_slot_q[NumStreams];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dst_slot_q <= '{default: '0};
    else if (grant_i) dst_slot_q[grant_stream_i] <= grant_slot_i;
  end

  // COPY SEQUENCE
  logic                  copy_busy_q;
  stream_t               copy_stream_q;
  logic    [  5:0]       copy_word_q;
  logic    [  5:0]       copy_last_word_q;
  logic    [  7:0]       copy_len_q;
  logic                  copy_pick;
  stream_t               copy_pick_stream;
  logic                  cdata_valid_q;
  stream_t               cdata_stream_q;
  logic    [  5:0]       cdata_word_q;
  logic                  cdata_last_q;
  logic    [  7:0]       cdata_len_q;
  logic    [  2:0][31:0] cdata_acc_q;
  logic    [ 31:0]       cdata_in;
  logic    [127:0]       dst_ram_wdata;
  logic                  dst_ram_we;

  always_comb begin
    copy_pick = 1'b0;
    copy_pick_stream = '0;
    for (int s = int'(NumStreams) - 1; s >= 0; s--) begin
      if (copy_want_i[s] && !drop_i[s]) begin
        copy_pick = !copy_busy_q;
        copy_pick_stream = stream_t'(s);
      end
    end
  end

  always_comb begin
    copy_take_o = '0;
    copy_take_o[copy_pick_stream] = copy_pick;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q      <= 1'b0;
      cdata_valid_q    <= 1'b0;
      copy_stream_q    <= '0;
      copy_word_q      <= '0;
      copy_last_word_q <= '0;
    end else begin
      cdata_valid_q <= copy_busy_q && !drop_i[copy_stream_q];
      if (copy_pick) begin
        copy_busy_q      <= 1'b1;
        copy_stream_q    <= copy_pick_stream;
        copy_word_q      <= '0;
        copy_last_word_q <= 6'(dst_len_i[copy_pick_stream] >> 2);
      end else if (copy_busy_q) begin
        copy_word_q <= copy_word_q + 6'd1;
        if ((copy_word_q == copy_last_word_q) || drop_i[copy_stream_q]) copy_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_pick) copy_len_q <= dst_len_i[copy_pick_stream];

    cdata_stream_q <= copy_stream_q;
    cdata_word_q   <= copy_word_q;
    cdata_last_q   <= (copy_word_q == copy_last_word_q);
    cdata_len_q    <= copy_len_q;
    if (cdata_valid_q && (cdata_word_q[1:0] != 2'd3)) cdata_acc_q[cdata_word_q[1:0]] <= cdata_in;
  end

  assign dst_rd_en_o   = copy_busy_q;
  assign dst_rd_slot_o = dst_slot_q[copy_stream_q];
  assign dst_rd_word_o = copy_word_q;

  // The byte after the DST is its length, so each copy holds DST_prime whole.
  always_comb begin
    cdata_in = dst_rd_data_i;
    if (cdata_last_q) cdata_in[{cdata_len_q[1:0], 3'b000}+:8] = cdata_len_q;
  end

  always_comb begin
    dst_ram_wdata = {cdata_in, cdata_in, cdata_in, cdata_in};
    for (int unsigned l = 0; l < 3; l++) begin
      if (l < 32'(cdata_word_q[1:0])) dst_ram_wdata[32*l+:32] = cdata_acc_q[l];
    end
  end

  assign dst_ram_we = cdata_valid_q && !drop_i[cdata_stream_q]
      && ((cdata_word_q[1:0] == 2'd3) || cdata_last_q);

  always_comb begin
    copy_done_o = '0;
    copy_done_o[cdata_stream_q] = dst_ram_we && cdata_last_q;
  end

  // COPIES
  // A stream reads its copy only after the copy's last write, and the copier serves one stream
  // at a time.
  hbv_ram_1r1w #(
      .Width      (128),
      .Depth      (DstRamDepth),
      .NoCollision(1'b1)
  ) u_dst_ram (
      .clk_i  (clk_i),
      .we_i   (dst_ram_we),
      .waddr_i({cdata_stream_q, cdata_word_q[5:2]}),
      .wdata_i(dst_ram_wdata),
      .re_i   (read_i),
      .raddr_i({read_stream_i, read_word_i}),
      .rdata_o(read_data_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      copy_take_o
  ) && !(copy_busy_q && (copy_take_o != '0)));
  a_copy_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_busy_q |-> copy_word_q <= copy_last_word_q);
`endif

endmodule

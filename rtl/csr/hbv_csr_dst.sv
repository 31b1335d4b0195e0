// DST staging buffer and the committed DST slots read by xmd.
module hbv_csr_dst (
    input logic clk_i,
    input logic rst_ni,

    input  logic                            stage_write_i,
    input  logic [hbv_pkg::AXIL_DATA_W-1:0] stage_data_i,
    input  logic                            stage_len_write_i,
    input  logic [                     7:0] stage_len_i,
    output logic [                     7:0] stage_len_o,

    input logic commit_i,  // already checked against the refusal rules
    input logic [hbv_pkg::DST_SLOT_W-1:0] commit_slot_i,
    output logic busy_o,

    output logic [  hbv_pkg::DST_SLOTS-1:0] dst_valid_o,
    output logic [hbv_pkg::DST_SLOTS*8-1:0] dst_len_o,
    input  logic                            dst_rd_en_i,
    input  logic [ hbv_pkg::DST_SLOT_W-1:0] dst_rd_slot_i,
    input  logic [                     5:0] dst_rd_word_i,
    output logic [                    31:0] dst_rd_data_o
);

  import hbv_pkg::*;

  localparam int unsigned SlotWords = 64;
  localparam int unsigned WordW = 6;

  // STAGING
  logic [WordW:0] stage_count_q;  // saturates at 64
  logic           stage_we;

  assign stage_we = stage_write_i && !stage_count_q[WordW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
      stage_len_o   <= '0;
    end else if (stage_len_write_i) begin
      stage_count_q <= '0;
      stage_len_o   <= stage_len_i;
    end else if (stage_we) begin
      stage_count_q <= stage_count_q + 1'b1;
    end
  end

  // COPY ENGINE
  // A commit reads the staging buffer word by word into the slot, 65 cycles in all. The slot is
  // marked invalid for that time, and the caller holds off admission and host writes.
  logic                  copy_read_q;
  logic                  copy_write_q;
  logic [     WordW-1:0] copy_index_q;
  logic [     WordW-1:0] copy_windex_q;
  logic [DST_SLOT_W-1:0] copy_slot_q;
  logic [          31:0] stage_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_read_q   <= 1'b0;
      copy_write_q  <= 1'b0;
      copy_index_q  <= '0;
      copy_windex_q <= '0;
      copy_slot_q   <= '0;
      dst_valid_o   <= '0;
      dst_len_o     <= '0;
    end else begin
      copy_write_q  <= copy_read_q;
      copy_windex_q <= copy_index_q;
      if (commit_i) begin
        copy_read_q                <= 1'b1;
        copy_index_q               <= '0;
        copy_slot_q                <= commit_slot_i;
        dst_valid_o[commit_slot_i] <= 1'b0;
      end else if (copy_read_q) begin
        copy_index_q <= copy_index_q + 1'b1;
        if (copy_index_q == WordW'(SlotWords - 1)) copy_read_q <= 1'b0;
      end
      if (copy_write_q && !copy_read_q && (copy_windex_q == WordW'(SlotWords - 1))) begin
        dst_valid_o[copy_slot_q]            <= 1'b1;
        dst_len_o[{copy_slot_q, 3'b000}+:8] <= stage_len_o;
      end
    end
  end

  assign busy_o = copy_read_q || copy_write_q;

  // Staging writes are held off while the copy reads (asserted below).
  hbv_ram_1r1w #(
      .Width      (32),
      .Depth      (SlotWords),
      .NoCollision(1'b1)
  ) u_stage (
      .clk_i  (clk_i),
      .we_i   (stage_we),
      .waddr_i(stage_count_q[WordW-1:0]),
      .wdata_i(stage_data_i),
      .re_i   (copy_read_q),
      .raddr_i(copy_index_q),
      .rdata_o(stage_rdata)
  );

  // A commit writes only while no job is in flight, so xmd never reads the slots then (asserted
  // below).
  hbv_ram_1r1w #(
      .Width      (32),
      .Depth      (DST_SLOTS * SlotWords),
      .NoCollision(1'b1)
  ) u_slots (
      .clk_i  (clk_i),
      .we_i   (copy_write_q),
      .waddr_i({copy_slot_q, copy_windex_q}),
      .wdata_i(stage_rdata),
      .re_i   (dst_rd_en_i),
      .raddr_i({dst_rd_slot_i, dst_rd_word_i}),
      .rdata_o(dst_rd_data_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !busy_o);
  a_no_stage_during_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> !stage_write_i && !stage_len_write_i);
  a_no_read_during_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> !dst_rd_en_i);
  a_commit_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> stage_len_o != '0);
`endif

endmodule

// Pair store: private and pool pair slots of 12 words, written by STORE and read by LOAD.
module hbv_orf_pair
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg     = HBV_CFG_DEFAULT,
    parameter type      store_t = hbv_store_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen_i,

    input logic   store_valid_i,
    input store_t store_i,

    input  logic                    re_i,
    input  logic [OPND_INDEX_W-1:0] rd_index_i,
    output fp_t                     rdata_o
);

  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned PrivateSlots = MAX_CONTEXTS * PRIVATE_PAIRS;
  localparam int unsigned UsedSlots = NumContexts * PRIVATE_PAIRS + POOL_PAIRS;
  localparam int unsigned Depth = UsedSlots * PAIR_WORDS;
  localparam int unsigned AddrW = PAIR_SLOT_W + 3;  // slot times 12 plus word
  localparam int unsigned DepthAddrW = $clog2(Depth);
  localparam logic [PAIR_SLOT_W-1:0] PoolShift = PAIR_SLOT_W'(PrivateSlots - NumContexts * PRIVATE_PAIRS);

  // Pool slots sit above the private slots of every context the build has, so a build
  // with fewer contexts drops the gap instead of leaving it unused in the macros.
  function automatic logic [AddrW-1:0] address_of(logic [OPND_INDEX_W-1:0] index);
    logic [PAIR_SLOT_W-1:0] slot;
    logic [PAIR_SLOT_W-1:0] packed_slot;
    slot = index[PAIR_WORD_W+:PAIR_SLOT_W];
    packed_slot = (32'(slot) >= PrivateSlots) ? slot - PoolShift : slot;
    return {packed_slot, 3'b000} + {1'b0, packed_slot, 2'b00}
        + {{(AddrW - PAIR_WORD_W) {1'b0}}, index[PAIR_WORD_W-1:0]};
  endfunction

  function automatic logic index_in_range(logic [OPND_INDEX_W-1:0] index);
    logic [PAIR_SLOT_W-1:0] slot;
    slot = index[PAIR_WORD_W+:PAIR_SLOT_W];
    return (32'(index[PAIR_WORD_W-1:0]) < PAIR_WORDS) && (32'(slot) < PAIR_SLOTS)
        && ((32'(slot) >= PrivateSlots) || (32'(slot) < NumContexts * PRIVATE_PAIRS));
  endfunction

  if (DepthAddrW != AddrW) begin : g_depth_check
    $error("pair store depth needs a wider address");
  end

  logic store_pair;
  logic store_current;
  logic we;

  assign store_pair = store_valid_i && (store_i.dst.space == SPACE_PAIR);
  assign store_current = store_i.gen == ctx_gen_i[store_i.ctx*GEN_W+:GEN_W];
  assign we = store_pair && store_current;

  // A LOAD in the cycle of a STORE to the same word returns the stored data.
  hbv_ram_1r1w #(
      .Width       (FP_W),
      .Depth       (Depth),
      .WriteThrough(1'b1)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(address_of(store_i.dst.index)),
      .wdata_i(store_i.data),
      .re_i   (re_i),
      .raddr_i(address_of(rd_index_i)),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PAIR_SLOT_W-1:0] store_slot;

  assign store_slot = store_i.dst.index[PAIR_WORD_W+:PAIR_SLOT_W];

  a_store_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we |-> index_in_range(store_i.dst.index));
  a_store_own_private :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      we && (32'(store_slot) < PrivateSlots) |-> store_slot[PAIR_SLOT_W-1:1] == (PAIR_SLOT_W - 1)'(store_i.ctx));
  a_read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> index_in_range(rd_index_i));
`endif

endmodule

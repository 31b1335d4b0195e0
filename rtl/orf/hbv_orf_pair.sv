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

    input logic                             store_valid_i,
    input store_t                           store_i,
    input hbv_page_owner_t [POOL_PAGES-1:0] page_owner_i,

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

  logic                              store_pair;
  logic                              store_current;
  logic            [PAIR_SLOT_W-1:0] store_slot;
  logic            [     PAGE_W-1:0] store_page;
  logic                              store_pool;
  hbv_page_owner_t                   store_owner;
  logic                              store_owned;
  logic                              we;

  assign store_pair = store_valid_i && (store_i.dst.space == SPACE_PAIR);
  assign store_current = store_i.gen == ctx_gen_i[store_i.ctx*GEN_W+:GEN_W];

  // POOL PAGE OWNERSHIP
  // A pool STORE lands only in a page held by its own job. This catches a STORE still in
  // flight after its job ended and the page went to another job.
  assign store_slot = store_i.dst.index[PAIR_WORD_W+:PAIR_SLOT_W];
  assign store_pool = 32'(store_slot) >= POOL_BASE;
  assign store_page =
      PAGE_W'(store_slot[PAIR_SLOT_W-1:3] - (PAIR_SLOT_W - 3)'(POOL_BASE / PAGE_PAIRS));
  assign store_owner = page_owner_i[store_page];
  assign store_owned = !store_pool || (store_owner.valid && store_owner.ctx == store_i.ctx
      && store_owner.gen == store_i.gen);

  assign we = store_pair && store_current && store_owned;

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
  // Owner of a pool slot found by a scan over the pages, not by the slot's bits.
  function automatic logic held_by(hbv_page_owner_t [POOL_PAGES-1:0] owners,
                                   logic [PAIR_SLOT_W-1:0] slot, logic [CTX_W-1:0] ctx,
                                   logic [GEN_W-1:0] gen);
    int unsigned first;
    for (int unsigned page = 0; page < POOL_PAGES; page++) begin
      first = POOL_BASE + page * PAGE_PAIRS;
      if (32'(slot) >= first && 32'(slot) < first + PAGE_PAIRS)
        return owners[page].valid && owners[page].ctx == ctx && owners[page].gen == gen;
    end
    return 1'b0;
  endfunction

  logic store_held;

  assign store_held = held_by(page_owner_i, store_slot, store_i.ctx, store_i.gen);

  a_store_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we |-> index_in_range(store_i.dst.index));
  a_store_own_private :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      we && (32'(store_slot) < PrivateSlots) |-> store_slot[PAIR_SLOT_W-1:1] == (PAIR_SLOT_W - 1)'(store_i.ctx));
  a_pool_drop_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_pair && store_pool && !we |-> !store_current || !store_held);
  a_pool_owned_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_pair && store_pool && store_current && store_held |-> we);
  a_read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> index_in_range(rd_index_i));
`endif

endmodule

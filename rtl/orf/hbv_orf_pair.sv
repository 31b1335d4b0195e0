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

  // COLUMNS
  // The store and the read address reach each column of macros through a register of its own,
  // because one register for all of them would drive every macro of the store. The copies are
  // equivalent registers, and keep stops synthesis from merging them. Each copy checks the
  // page owner and the generation in the cycle it reaches its macros, against the tables of
  // that cycle, so that a STORE of an ended job still in the register never lands in a page
  // granted since.
  localparam int unsigned ColumnW = 64;  // one register-file macro wide
  localparam int unsigned Columns = FP_W / ColumnW;

  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [GEN_W-1:0]        gen;
    logic [PAIR_SLOT_W-1:0]  slot;
    logic [OPND_INDEX_W-1:0] index;
  } column_store_t;

  if (FP_W % ColumnW != 0) begin : g_column_check
    $error("pair store columns must divide the word");
  end
  if (XPORT_WR != 1 || XPORT_RD_ADDR != 1) begin : g_xport_check
    $error("the pair store's transport is one register on each path");
  end

  logic store_pair;

  assign store_pair = store_valid_i && (store_i.dst.space == SPACE_PAIR);

  for (genvar column = 0; column < Columns; column++) begin : g_column
    (* keep *) logic                    store_q;
    (* keep *) column_store_t           store_info_q;
    (* keep *) logic [ColumnW-1:0]      store_data_q;
    (* keep *) logic                    re_q;
    (* keep *) logic [OPND_INDEX_W-1:0] rd_index_q;

    logic                  store_current;
    logic                  store_pool;
    logic [    PAGE_W-1:0] store_page;
    hbv_page_owner_t       store_owner;
    logic                  store_owned;
    logic                  we;

    // TRANSPORT
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        store_q <= 1'b0;
        re_q    <= 1'b0;
      end else begin
        store_q <= store_pair;
        re_q    <= re_i;
      end
    end

    always_ff @(posedge clk_i) begin
      store_info_q <= '{
          ctx: store_i.ctx,
          gen: store_i.gen,
          slot: store_i.dst.index[PAIR_WORD_W+:PAIR_SLOT_W],
          index: store_i.dst.index
      };
      store_data_q <= store_i.data[column*ColumnW+:ColumnW];
      rd_index_q   <= rd_index_i;
    end

    // POOL PAGE OWNERSHIP
    assign store_current = store_info_q.gen == ctx_gen_i[store_info_q.ctx*GEN_W+:GEN_W];
    assign store_pool = 32'(store_info_q.slot) >= POOL_BASE;
    assign store_page = PAGE_W'(store_info_q.slot[PAIR_SLOT_W-1:3]
        - (PAIR_SLOT_W - 3)'(POOL_BASE / PAGE_PAIRS));
    assign store_owner = page_owner_i[store_page];
    assign store_owned = !store_pool || (store_owner.valid && store_owner.ctx == store_info_q.ctx
        && store_owner.gen == store_info_q.gen);

    assign we = store_q && store_current && store_owned;

    // A LOAD in the cycle of a STORE to the same word returns the stored data.
    hbv_ram_1r1w #(
        .Width       (ColumnW),
        .Depth       (Depth),
        .WriteThrough(1'b1)
    ) u_data (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(address_of(store_info_q.index)),
        .wdata_i(store_data_q),
        .re_i   (re_q),
        .raddr_i(address_of(rd_index_q)),
        .rdata_o(rdata_o[column*ColumnW+:ColumnW])
    );

    // ASSERTIONS
`ifndef SYNTHESIS
    logic store_held;

    assign store_held = held_by(page_owner_i, store_info_q.slot, store_info_q.ctx, store_info_q.gen);

    a_store_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        we |-> index_in_range(store_info_q.index));
    a_store_own_private :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        we && (32'(store_info_q.slot) < PrivateSlots)
        |-> store_info_q.slot[PAIR_SLOT_W-1:1] == (PAIR_SLOT_W - 1)'(store_info_q.ctx));
    // No pool write reaches a macro for a page that its context and generation do not hold.
    a_pool_write_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        we && store_pool |-> store_held && store_current);
    a_pool_owned_lands :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_q && store_pool && store_current && store_held |-> we);
    a_read_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_q |-> index_in_range(rd_index_q));
`endif
  end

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
`endif

endmodule

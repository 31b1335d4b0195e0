// Load buffer: per-context slots written by parse and xmd, taken by LOAD.
module hbv_orf_lb
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg     = HBV_CFG_DEFAULT,
    parameter type      lb_wr_t = hbv_lb_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    // producers
    input  logic   [LB_PRODUCERS-1:0] wr_valid_i,
    output logic   [LB_PRODUCERS-1:0] wr_ready_o,
    input  lb_wr_t [LB_PRODUCERS-1:0] wr_i,

    // context state
    input logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen_i,
    input logic                          flush_valid_i,
    input logic [             CTX_W-1:0] flush_ctx_i,

    // read, data in the next cycle
    input  logic                 re_i,
    input  logic                 take_i,          // a LOAD, clears the slot
    input  logic [    CTX_W-1:0] rd_ctx_i,
    input  logic [LB_SLOT_W-1:0] rd_slot_i,
    output fp_t                  rdata_o,
    output logic                 rd_side_sign_o,
    output logic                 rd_side_inf_o,

    output logic [MAX_CONTEXTS*LB_SLOTS-1:0] valid_o
);

  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned CtxBits = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned UsedEntries = (2 ** CtxBits) * LB_SLOTS;
  localparam int unsigned EntryW = CtxBits + LB_SLOT_W;

  logic running_q;
  logic priority_q;  // producer preferred on a tie
  logic [LB_PRODUCERS-1:0] grant;
  logic take_write;
  lb_wr_t winner;
  logic [GEN_W-1:0] winner_gen;
  logic keep_write;
  logic [EntryW-1:0] write_entry;
  logic [EntryW-1:0] read_entry;
  logic [UsedEntries-1:0] valid_q;
  logic [UsedEntries-1:0] live;  // valid and of the current generation
  logic [GEN_W-1:0] gen_q[UsedEntries];
  logic [1:0] side_q[UsedEntries];  // sign, infinity

  // ARBITRATION
  assign grant[LB_PRODUCER_PARSE] = wr_valid_i[LB_PRODUCER_PARSE]
      && (!wr_valid_i[LB_PRODUCER_XMD] || !priority_q);
  assign grant[LB_PRODUCER_XMD] = wr_valid_i[LB_PRODUCER_XMD]
      && (!wr_valid_i[LB_PRODUCER_PARSE] || priority_q);
  assign wr_ready_o = running_q ? grant : '0;
  assign take_write = |wr_ready_o;
  assign winner = grant[LB_PRODUCER_XMD] ? wr_i[LB_PRODUCER_XMD] : wr_i[LB_PRODUCER_PARSE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      priority_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (take_write) priority_q <= grant[LB_PRODUCER_PARSE];
    end
  end

  // STALE AND FLUSHED WRITES
  // A write of the context being flushed in the same cycle is dropped with the flush.
  assign winner_gen = ctx_gen_i[winner.ctx*GEN_W+:GEN_W];
  assign keep_write = take_write && (winner.gen == winner_gen)
      && !(flush_valid_i && (flush_ctx_i == winner.ctx)) && (32'(winner.ctx) < NumContexts);
  assign write_entry = {winner.ctx[CtxBits-1:0], winner.slot};
  assign read_entry = {rd_ctx_i[CtxBits-1:0], rd_slot_i};

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else begin
      if (flush_valid_i && (32'(flush_ctx_i) < NumContexts)) begin
        valid_q[{flush_ctx_i[CtxBits-1:0], {LB_SLOT_W{1'b0}}}+:LB_SLOTS] <= '0;
      end
      if (re_i && take_i) valid_q[read_entry] <= 1'b0;
      if (keep_write) valid_q[write_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_write) begin
      side_q[write_entry] <= {winner.side_sign, winner.side_inf};
      gen_q[write_entry]  <= winner.gen;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < UsedEntries; entry++) begin
      live[entry] = valid_q[entry] && (gen_q[entry] == ctx_gen_i[(entry/LB_SLOTS)*GEN_W+:GEN_W]);
    end
    valid_o = '0;
    valid_o[UsedEntries-1:0] = live;
  end

  // DATA
  logic [1:0] rd_side_q;

  always_ff @(posedge clk_i) begin
    if (re_i) rd_side_q <= side_q[read_entry];
  end

  assign rd_side_sign_o = rd_side_q[1];
  assign rd_side_inf_o  = rd_side_q[0];

  // Writes go only to entries that are not live and reads only to live ones (asserted below).
  hbv_ram_1r1w #(
      .Width      (FP_W),
      .Depth      (UsedEntries),
      .NoCollision(1'b1)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (keep_write),
      .waddr_i(write_entry),
      .wdata_i(winner.data),
      .re_i   (re_i),
      .raddr_i(read_entry),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_held(logic valid, logic ready, lb_wr_t data);
    @(posedge clk_i) disable iff (!rst_ni || flush_valid_i) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  for (genvar producer = 0; producer < LB_PRODUCERS; producer++) begin : g_producer_checks
    a_write_stable :
    assert property (p_held(wr_valid_i[producer], wr_ready_o[producer], wr_i[producer]));
  end
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_ready_o));
  a_write_ctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_write |-> 32'(winner.ctx) < NumContexts);
  a_no_write_to_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_write |-> !live[write_entry]);
  a_no_read_of_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> live[read_entry]);
`endif

endmodule

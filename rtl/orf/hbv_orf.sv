// Operand store: register banks, constant table, load buffer and pair store.
module hbv_orf
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg         = HBV_CFG_DEFAULT,
    parameter type      mul_issue_t = hbv_mul_issue_t,
    parameter type      lin_issue_t = hbv_lin_issue_t,
    parameter type      leg_issue_t = hbv_leg_issue_t,
    parameter type      mul_req_t   = hbv_mul_req_t,
    parameter type      lin_req_t   = hbv_lin_req_t,
    parameter type      leg_req_t   = hbv_leg_req_t,
    parameter type      wb_t        = hbv_wb_t,
    parameter type      store_t     = hbv_store_t,
    parameter type      lb_wr_t     = hbv_lb_wr_t,
    parameter type      const_wr_t  = hbv_const_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    // issue from the scheduler
    input  logic       mul_issue_valid_i,
    input  mul_issue_t mul_issue_i,
    input  logic       lin_issue_valid_i,
    input  lin_issue_t lin_issue_i,
    input  logic       leg_issue_valid_i,
    input  leg_issue_t leg_issue_i,
    output logic       leg_ready_o,

    // lane requests
    output logic     mul_valid_o,
    output mul_req_t mul_req_o,
    output logic     lin_valid_o,
    output lin_req_t lin_req_o,
    output logic     leg_valid_o,
    input  logic     leg_ready_i,
    output leg_req_t leg_req_o,

    // write-back and stores
    // Flag fields of the write-backs go to the scheduler only, and a build without
    // pairing has no pair store.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             mul_wb_valid_i,
    input wb_t                              mul_wb_i,
    input logic                             lin_wb_valid_i,
    input wb_t                              lin_wb_i,
    input logic                             store_valid_i,
    input store_t                           store_i,
    input hbv_page_owner_t [POOL_PAGES-1:0] page_owner_i,    // owner of each pool page
    /* verilator lint_on UNUSEDSIGNAL */

    // load buffer
    input  logic   [         LB_PRODUCERS-1:0] lb_wr_valid_i,
    output logic   [         LB_PRODUCERS-1:0] lb_wr_ready_o,
    input  lb_wr_t [         LB_PRODUCERS-1:0] lb_wr_i,
    output logic   [MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid_o,

    // loaded constants
    input logic      const_wr_valid_i,
    input const_wr_t const_wr_i,

    // contexts
    input  logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen_i,
    input  logic                          flush_valid_i,
    input  logic [             CTX_W-1:0] flush_ctx_i,
    output logic [      MAX_CONTEXTS-1:0] idle_o
);

  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned CtxBits = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned RowW = REG_W - BANK_W;
  localparam int unsigned BankDepth = (2 ** CtxBits) * (2 ** RowW);
  localparam int unsigned BankAddrW = CtxBits + RowW;

  function automatic logic [BankAddrW-1:0] bank_address(logic [CTX_W-1:0] ctx,
                                                        logic [RowW-1:0] row);
    return {ctx[CtxBits-1:0], row};
  endfunction

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // LANE READ SEQUENCERS
  logic       [ORF_PORTS-1:0]                   mul_port_re;
  logic       [ORF_PORTS-1:0][OPND_INDEX_W-1:0] mul_port_index;
  logic       [    CTX_W-1:0]                   mul_port_ctx;
  fp_t        [ORF_PORTS-1:0]                   mul_port_rdata;
  logic       [ MAX_CONTEXTS-1:0]                mul_busy;
  logic                                         mul_read_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // source fields end at the read
  mul_issue_t                                   mul_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  fp_t                                          mul_a;
  fp_t                                          mul_b;
  logic                                         mul_uses;

  logic       [ORF_PORTS-1:0]                   lin_port_re;
  logic       [ORF_PORTS-1:0][OPND_INDEX_W-1:0] lin_port_index;
  logic       [    CTX_W-1:0]                   lin_port_ctx;
  fp_t        [ORF_PORTS-1:0]                   lin_port_rdata;
  logic       [ MAX_CONTEXTS-1:0]                lin_busy;
  logic                                         lin_read_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // source b ends at the read
  lin_issue_t                                   lin_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  fp_t                                          lin_a;
  fp_t                                          lin_b;

  assign mul_uses = hbv_mul_uses_ab(mul_issue_i.op);

  // LANE FORWARD
  // The lane requests take register writes of the ORF_FWD cycles after their read from the lane
  // outputs and from a copy of the last ones kept beside the lanes, so that a dependent
  // operation does not wait for the write transport and the read data register.
  if (ORF_FWD != 2) begin : g_fwd_check
    $error("the lane forward covers the lane outputs and one cycle behind them");
  end

  localparam int unsigned FwdSources = 4;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [REG_W-1:0] dst;
    fp_t              data;
  } fwd_t;

  logic                                   mul_fwd_valid_q;
  fwd_t                                   mul_fwd_q;
  logic                                   lin_fwd_valid_q;
  fwd_t                                   lin_fwd_q;
  logic [FwdSources-1:0]                  fwd_valid;
  logic [FwdSources-1:0][      CTX_W-1:0] fwd_ctx;
  logic [FwdSources-1:0][      REG_W-1:0] fwd_reg;
  fp_t  [FwdSources-1:0]                  fwd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_fwd_valid_q <= 1'b0;
      lin_fwd_valid_q <= 1'b0;
    end else begin
      mul_fwd_valid_q <= mul_wb_valid_i && mul_wb_i.wr;
      lin_fwd_valid_q <= lin_wb_valid_i && lin_wb_i.wr;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_fwd_q <= '{ctx: mul_wb_i.ctx, dst: mul_wb_i.dst, data: mul_wb_i.data};
    lin_fwd_q <= '{ctx: lin_wb_i.ctx, dst: lin_wb_i.dst, data: lin_wb_i.data};
  end

  assign fwd_valid = {
    lin_fwd_valid_q, mul_fwd_valid_q, lin_wb_valid_i && lin_wb_i.wr, mul_wb_valid_i && mul_wb_i.wr
  };
  assign fwd_ctx = {lin_fwd_q.ctx, mul_fwd_q.ctx, lin_wb_i.ctx, mul_wb_i.ctx};
  assign fwd_reg = {lin_fwd_q.dst, mul_fwd_q.dst, lin_wb_i.dst, mul_wb_i.dst};
  assign fwd_data = {lin_fwd_q.data, mul_fwd_q.data, lin_wb_i.data, mul_wb_i.data};

  hbv_orf_read #(
      .payload_t (mul_issue_t),
      .FwdSources(FwdSources)
  ) u_mul_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fwd_valid_i    (fwd_valid),
      .fwd_ctx_i      (fwd_ctx),
      .fwd_reg_i      (fwd_reg),
      .fwd_data_i     (fwd_data),
      .issue_valid_i  (mul_issue_valid_i),
      .issue_payload_i(mul_issue_i),
      .issue_ctx_i    (mul_issue_i.ctx),
      .issue_src_a_i  (mul_issue_i.src_a),
      .issue_src_b_i  (mul_issue_i.src_b),
      .issue_use_a_i  (mul_uses),
      .issue_use_b_i  (mul_uses),
      .port_re_o      (mul_port_re),
      .port_index_o   (mul_port_index),
      .port_ctx_o     (mul_port_ctx),
      .port_rdata_i   (mul_port_rdata),
      .req_valid_o    (mul_read_valid),
      .req_payload_o  (mul_payload),
      .req_a_o        (mul_a),
      .req_b_o        (mul_b),
      .busy_o         (mul_busy)
  );

  hbv_orf_read #(
      .payload_t (lin_issue_t),
      .FwdSources(FwdSources)
  ) u_lin_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fwd_valid_i    (fwd_valid),
      .fwd_ctx_i      (fwd_ctx),
      .fwd_reg_i      (fwd_reg),
      .fwd_data_i     (fwd_data),
      .issue_valid_i  (lin_issue_valid_i),
      .issue_payload_i(lin_issue_i),
      .issue_ctx_i    (lin_issue_i.ctx),
      .issue_src_a_i  (lin_issue_i.src_a),
      .issue_src_b_i  (lin_issue_i.src_b),
      .issue_use_a_i  (lin_issue_i.op != LIN_FLAG),
      .issue_use_b_i  (hbv_lin_uses_b(lin_issue_i.op)),
      .port_re_o      (lin_port_re),
      .port_index_o   (lin_port_index),
      .port_ctx_o     (lin_port_ctx),
      .port_rdata_i   (lin_port_rdata),
      .req_valid_o    (lin_read_valid),
      .req_payload_o  (lin_payload),
      .req_a_o        (lin_a),
      .req_b_o        (lin_b),
      .busy_o         (lin_busy)
  );

  // LEGENDRE OPERAND
  // The Legendre lane has no read port of its own. Its operand is read through the linear copy
  // of the bank, or the multiply copy, in the first cycle that leaves one free, and arrives
  // XPORT_RD_ADDR + 1 cycles later. The context must not write the operand until leg_ready_o
  // rises again, which the scheduler meets by retiring the LEGENDRE from its queue only then.
  typedef struct packed {
    logic              valid;
    logic              mul;  // read through the multiply copy
    logic [BANK_W-1:0] bank;
  } leg_fetch_t;

  localparam int unsigned LegFetchSteps = XPORT_RD_ADDR + 1;

  logic                                   leg_wait_q;  // issued, operand not read yet
  leg_fetch_t [LegFetchSteps-1:0]         leg_fetch_q;  // read on its way, words arrive at the last
  logic                                   leg_fetching;
  logic                                   leg_out_valid_q;
  leg_issue_t                             leg_issue_q;
  leg_req_t                               leg_out_q;
  logic                                   leg_take;
  logic                                   leg_pending;
  logic       [              CTX_W-1:0]   leg_ctx;
  logic       [              REG_W-1:0]   leg_register;
  logic       [             BANK_W-1:0]   leg_bank;
  logic                                   leg_read_lin;
  logic                                   leg_read_mul;
  leg_fetch_t                             leg_arrive;

  always_comb begin
    leg_fetching = 1'b0;
    for (int unsigned k = 0; k < LegFetchSteps; k++) leg_fetching |= leg_fetch_q[k].valid;
  end

  assign leg_ready_o = running_q && !leg_wait_q && !leg_fetching && !leg_out_valid_q;
  assign leg_take = leg_issue_valid_i && leg_ready_o;
  assign leg_pending = leg_take || leg_wait_q;
  assign leg_ctx = leg_wait_q ? leg_issue_q.ctx : leg_issue_i.ctx;
  assign leg_register = leg_wait_q ? leg_issue_q.src_a.index[REG_W-1:0]
      : leg_issue_i.src_a.index[REG_W-1:0];
  assign leg_bank = leg_register[BANK_W-1:0];
  assign leg_read_lin = leg_pending && !lin_port_re[ORF_PORT_W'(leg_bank)];
  assign leg_read_mul = leg_pending && lin_port_re[ORF_PORT_W'(leg_bank)]
      && !mul_port_re[ORF_PORT_W'(leg_bank)];
  assign leg_arrive = leg_fetch_q[LegFetchSteps-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leg_wait_q      <= 1'b0;
      leg_fetch_q     <= '0;
      leg_out_valid_q <= 1'b0;
    end else begin
      leg_wait_q <= leg_pending && !leg_read_lin && !leg_read_mul;
      leg_fetch_q[0] <= '{valid: leg_read_lin || leg_read_mul, mul: leg_read_mul, bank: leg_bank};
      for (int unsigned k = 1; k < LegFetchSteps; k++) leg_fetch_q[k] <= leg_fetch_q[k-1];
      if (leg_arrive.valid) leg_out_valid_q <= 1'b1;
      else if (leg_ready_i) leg_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (leg_take) leg_issue_q <= leg_issue_i;
    if (leg_arrive.valid) begin
      leg_out_q.ctx <= leg_issue_q.ctx;
      leg_out_q.gen <= leg_issue_q.gen;
      leg_out_q.a   <= leg_arrive.mul ? mul_port_rdata[leg_arrive.bank]
          : lin_port_rdata[leg_arrive.bank];
    end
  end

  assign leg_valid_o = leg_out_valid_q;
  assign leg_req_o   = leg_out_q;

  // REGISTER BANKS
  // Write data and addresses reach each bank through a register of its own, and read addresses
  // through one register per macro copy, so that no register drives the macros of two banks.
  // These copies are equivalent registers, and keep stops synthesis from merging them.
  if (XPORT_WR != 1 || XPORT_RD_ADDR != 1) begin : g_xport_check
    $error("the operand store's transport is one register on each path");
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam logic [BANK_W-1:0] BankIndex = BANK_W'(bank);

    logic                 mul_write;
    logic                 lin_write;
    logic                 leg_lin;
    logic                 leg_mul;
    logic [BankAddrW-1:0] leg_address;
    logic [BankAddrW-1:0] mul_raddr;
    logic [BankAddrW-1:0] lin_raddr;

    (* keep *) logic                 we_q;
    (* keep *) logic [BankAddrW-1:0] waddr_q;
    (* keep *) fp_t                  wdata_q;
    (* keep *) logic                 mul_re_q;
    (* keep *) logic [BankAddrW-1:0] mul_raddr_q;
    (* keep *) logic                 lin_re_q;
    (* keep *) logic [BankAddrW-1:0] lin_raddr_q;

    assign mul_write = mul_wb_valid_i && mul_wb_i.wr && (mul_wb_i.dst[BANK_W-1:0] == BankIndex);
    assign lin_write = lin_wb_valid_i && lin_wb_i.wr && (lin_wb_i.dst[BANK_W-1:0] == BankIndex);

    assign leg_lin = leg_read_lin && (leg_bank == BankIndex);
    assign leg_mul = leg_read_mul && (leg_bank == BankIndex);
    assign leg_address = bank_address(leg_ctx, leg_register[REG_W-1:BANK_W]);
    assign mul_raddr = leg_mul ? leg_address : bank_address(
        mul_port_ctx, mul_port_index[bank][REG_W-1:BANK_W]
    );
    assign lin_raddr = leg_lin ? leg_address : bank_address(
        lin_port_ctx, lin_port_index[bank][REG_W-1:BANK_W]
    );

    // TRANSPORT
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        we_q     <= 1'b0;
        mul_re_q <= 1'b0;
        lin_re_q <= 1'b0;
      end else begin
        we_q     <= mul_write || lin_write;
        mul_re_q <= mul_port_re[bank] || leg_mul;
        lin_re_q <= lin_port_re[bank] || leg_lin;
      end
    end

    always_ff @(posedge clk_i) begin
      waddr_q <= mul_write ? bank_address(mul_wb_i.ctx, mul_wb_i.dst[REG_W-1:BANK_W])
          : bank_address(lin_wb_i.ctx, lin_wb_i.dst[REG_W-1:BANK_W]);
      wdata_q <= mul_write ? mul_wb_i.data : lin_wb_i.data;
      mul_raddr_q <= mul_raddr;
      lin_raddr_q <= lin_raddr;
    end

    // Both copies hold the same words. A read in the cycle of a write returns the new word.
    hbv_ram_1r1w #(
        .Width       (FP_W),
        .Depth       (BankDepth),
        .WriteThrough(1'b1)
    ) u_mul_copy (
        .clk_i  (clk_i),
        .we_i   (we_q),
        .waddr_i(waddr_q),
        .wdata_i(wdata_q),
        .re_i   (mul_re_q),
        .raddr_i(mul_raddr_q),
        .rdata_o(mul_port_rdata[bank])
    );

    hbv_ram_1r1w #(
        .Width       (FP_W),
        .Depth       (BankDepth),
        .WriteThrough(1'b1)
    ) u_lin_copy (
        .clk_i  (clk_i),
        .we_i   (we_q),
        .waddr_i(waddr_q),
        .wdata_i(wdata_q),
        .re_i   (lin_re_q),
        .raddr_i(lin_raddr_q),
        .rdata_o(lin_port_rdata[bank])
    );

`ifndef SYNTHESIS
    a_one_write_per_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(mul_write && lin_write));
`endif
  end

  // CONSTANT TABLE
  fp_t [1:0] const_rdata;
  (* keep *) logic [1:0] const_re_q;  // one copy per read port
  (* keep *) logic [1:0][CONST_W-1:0] const_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) const_re_q <= '0;
    else const_re_q <= {lin_port_re[ORF_PORT_CONST], mul_port_re[ORF_PORT_CONST]};
  end

  always_ff @(posedge clk_i) begin
    const_index_q <= {
      lin_port_index[ORF_PORT_CONST][CONST_W-1:0], mul_port_index[ORF_PORT_CONST][CONST_W-1:0]
    };
  end

  hbv_orf_const #(
      .const_wr_t(const_wr_t),
      .ReadPorts (2)
  ) u_const (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_valid_i(const_wr_valid_i),
      .wr_i(const_wr_i),
      .re_i(const_re_q),
      .index_i(const_index_q),
      .rdata_o(const_rdata)
  );

  assign mul_port_rdata[ORF_PORT_CONST] = const_rdata[0];
  assign lin_port_rdata[ORF_PORT_CONST] = const_rdata[1];

  // LOAD BUFFER
  // A flush in the cycle of the issue clears the slot before the read reaches the load buffer,
  // so the read is dropped in the transport register and the lane gets zero. The word would go
  // only to the flushed context, but the load buffer's macro may be writing that slot again.
  logic                 lb_take;
  logic                 lb_side_sign;
  logic                 lb_side_inf;
  logic                 read_flushed;
  fp_t                  lb_rdata;
  logic                 lb_re_q;
  logic                 lb_take_q;
  logic                 lb_dropped_q;
  logic                 lb_zero_q;
  logic [    CTX_W-1:0] lb_ctx_q;
  logic [LB_SLOT_W-1:0] lb_slot_q;

  assign lb_take = lin_issue_valid_i && (lin_issue_i.op == LIN_LOAD)
      && (lin_issue_i.src_a.space == SPACE_LB);
  assign read_flushed = flush_valid_i && (flush_ctx_i == lin_port_ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_re_q      <= 1'b0;
      lb_take_q    <= 1'b0;
      lb_dropped_q <= 1'b0;
      lb_zero_q    <= 1'b0;
    end else begin
      lb_re_q      <= lin_port_re[ORF_PORT_LB] && !read_flushed;
      lb_take_q    <= lb_take && !read_flushed;
      lb_dropped_q <= lin_port_re[ORF_PORT_LB] && read_flushed;
      lb_zero_q    <= lb_dropped_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lb_ctx_q  <= lin_port_ctx;
    lb_slot_q <= lin_port_index[ORF_PORT_LB][LB_SLOT_W-1:0];
  end

  hbv_orf_lb #(
      .Cfg    (Cfg),
      .lb_wr_t(lb_wr_t)
  ) u_lb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (lb_wr_valid_i),
      .wr_ready_o    (lb_wr_ready_o),
      .wr_i          (lb_wr_i),
      .ctx_gen_i     (ctx_gen_i),
      .flush_valid_i (flush_valid_i),
      .flush_ctx_i   (flush_ctx_i),
      .re_i          (lb_re_q),
      .take_i        (lb_take_q),
      .rd_ctx_i      (lb_ctx_q),
      .rd_slot_i     (lb_slot_q),
      .rdata_o       (lb_rdata),
      .rd_side_sign_o(lb_side_sign),
      .rd_side_inf_o (lb_side_inf),
      .valid_o       (lb_valid_o)
  );

  assign lin_port_rdata[ORF_PORT_LB] = lb_zero_q ? '0 : lb_rdata;
  assign mul_port_rdata[ORF_PORT_LB] = '0;

  // PAIR STORE
  // A read issued in the cycle of its context's flush is dropped on the way, as for the load
  // buffer, so that no pair-store read follows the flush.
  if (Cfg.has_pairing) begin : g_pair
    logic pair_dropped_q;
    logic pair_zero_q;
    fp_t  pair_rdata;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_dropped_q <= 1'b0;
        pair_zero_q    <= 1'b0;
      end else begin
        pair_dropped_q <= lin_port_re[ORF_PORT_PAIR] && read_flushed;
        pair_zero_q    <= pair_dropped_q;
      end
    end

    assign lin_port_rdata[ORF_PORT_PAIR] = pair_zero_q ? '0 : pair_rdata;

    hbv_orf_pair #(
        .Cfg    (Cfg),
        .store_t(store_t)
    ) u_pair (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctx_gen_i    (ctx_gen_i),
        .store_valid_i(store_valid_i),
        .store_i      (store_i),
        .page_owner_i (page_owner_i),
        .re_i         (lin_port_re[ORF_PORT_PAIR] && !read_flushed),
        .rd_index_i   (lin_port_index[ORF_PORT_PAIR]),
        .rdata_o      (pair_rdata)
    );
  end else begin : g_no_pair
    assign lin_port_rdata[ORF_PORT_PAIR] = '0;

`ifndef SYNTHESIS
    a_no_pair_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lin_port_re[ORF_PORT_PAIR] && !(store_valid_i && store_i.dst.space == SPACE_PAIR));
`endif
  end

  assign mul_port_rdata[ORF_PORT_PAIR] = '0;

  // LANE REQUESTS
  // The operand register between the read mux and the lanes is the transport of the read data.
  if (XPORT_RD_DATA != 1) begin : g_xport_rd_data_check
    $error("the read data transport is one register");
  end

  logic     lin_load_lb;
  mul_req_t mul_req;
  lin_req_t lin_req;
  logic     mul_valid_q;
  mul_req_t mul_req_q;
  logic     lin_valid_q;
  lin_req_t lin_req_q;

  assign lin_load_lb = (lin_payload.op == LIN_LOAD) && (lin_payload.src_a.space == SPACE_LB);

  always_comb begin
    mul_req          = '0;
    mul_req.ctx      = mul_payload.ctx;
    mul_req.op       = mul_payload.op;
    mul_req.wr       = mul_payload.wr;
    mul_req.dst      = mul_payload.dst;
    mul_req.cond     = mul_payload.cond;
    mul_req.flag_dst = mul_payload.flag_dst;
    mul_req.a        = mul_a;
    mul_req.b        = mul_b;
  end

  always_comb begin
    lin_req           = '0;
    lin_req.ctx       = lin_payload.ctx;
    lin_req.gen       = lin_payload.gen;
    lin_req.op        = lin_payload.op;
    lin_req.dst       = lin_payload.dst;
    lin_req.cond      = lin_payload.cond;
    lin_req.flag_dst  = lin_payload.flag_dst;
    lin_req.flag_and  = lin_payload.flag_and;
    lin_req.sel       = lin_payload.sel;
    lin_req.sel_b     = lin_payload.sel_b;
    lin_req.truth     = lin_payload.truth;
    lin_req.side_sign = lin_load_lb && !lb_zero_q && lb_side_sign;
    lin_req.side_inf  = lin_load_lb && !lb_zero_q && lb_side_inf;
    lin_req.a         = lin_a;
    lin_req.b         = lin_b;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      lin_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= mul_read_valid;
      lin_valid_q <= lin_read_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_req_q <= mul_req;
    lin_req_q <= lin_req;
  end

  assign mul_valid_o = mul_valid_q;
  assign mul_req_o   = mul_req_q;
  assign lin_valid_o = lin_valid_q;
  assign lin_req_o   = lin_req_q;

  // IDLE CONTEXTS
  logic leg_active;

  assign leg_active = leg_wait_q || leg_fetching || leg_out_valid_q;

  always_comb begin
    for (int unsigned ctx = 0; ctx < MAX_CONTEXTS; ctx++) begin
      idle_o[ctx] = !mul_busy[ctx] && !lin_busy[ctx]
          && !(mul_valid_q && (mul_req_q.ctx == CTX_W'(ctx)))
          && !(lin_valid_q && (lin_req_q.ctx == CTX_W'(ctx)))
          && !(leg_active && (leg_issue_q.ctx == CTX_W'(ctx)));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mul_sources :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_issue_valid_i && mul_uses
      |-> mul_issue_i.src_a.space inside {SPACE_REG, SPACE_CONST}
          && mul_issue_i.src_b.space inside {SPACE_REG, SPACE_CONST});
  a_mul_wb_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_wb_valid_i && mul_wb_i.wr |-> 32'(mul_wb_i.ctx) < NumContexts);
  a_lin_wb_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lin_wb_valid_i && lin_wb_i.wr |-> 32'(lin_wb_i.ctx) < NumContexts);
  a_issue_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mul_issue_valid_i -> 32'(mul_issue_i.ctx) < NumContexts)
      && (lin_issue_valid_i -> 32'(lin_issue_i.ctx) < NumContexts));
  a_leg_source_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leg_take |-> leg_issue_i.src_a.space == SPACE_REG);
  property p_held(logic valid, logic ready, leg_req_t data);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_leg_out_stable :
  assert property (p_held(leg_valid_o, leg_ready_i, leg_req_o));
  a_store_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_valid_i |-> store_i.dst.space inside {SPACE_PAIR, SPACE_OUT});
`endif

endmodule

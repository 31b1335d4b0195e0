// Testbench of the operand store against a cycle-level model of its arrays.
module tb_orf;
  import hbv_pkg::*;

`ifdef TB_CFG
  localparam hbv_cfg_t Cfg = `TB_CFG;
`else
  localparam hbv_cfg_t Cfg = HBV_CFG_DEFAULT;
`endif
  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned PrivateSlots = MAX_CONTEXTS * PRIVATE_PAIRS;
  localparam int unsigned FixedConsts = CONST_LOADED_BASE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                                        mul_issue_valid;
  hbv_mul_issue_t                              mul_issue;
  logic                                        lin_issue_valid;
  hbv_lin_issue_t                              lin_issue;
  logic                                        leg_issue_valid;
  hbv_leg_issue_t                              leg_issue;
  logic                                        leg_ready;
  logic                                        mul_valid;
  hbv_mul_req_t                                mul_req;
  logic                                        lin_valid;
  hbv_lin_req_t                                lin_req;
  logic                                        leg_valid;
  logic                                        leg_lane_ready;
  hbv_leg_req_t                                leg_req;
  logic                                        mul_wb_valid;
  hbv_wb_t                                     mul_wb;
  logic                                        lin_wb_valid;
  hbv_wb_t                                     lin_wb;
  logic                                        store_valid;
  hbv_store_t                                  store;
  logic            [         LB_PRODUCERS-1:0] lb_wr_valid;
  logic            [         LB_PRODUCERS-1:0] lb_wr_ready;
  hbv_lb_wr_t      [         LB_PRODUCERS-1:0] lb_wr;
  logic            [MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;
  logic                                        const_wr_valid;
  hbv_const_wr_t                               const_wr;
  logic            [   MAX_CONTEXTS*GEN_W-1:0] ctx_gen;
  logic                                        flush_valid;
  logic            [                CTX_W-1:0] flush_ctx;
  logic            [         MAX_CONTEXTS-1:0] idle;
  hbv_page_owner_t [           POOL_PAGES-1:0] page_owner;

  hbv_orf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mul_issue_valid_i(mul_issue_valid),
      .mul_issue_i      (mul_issue),
      .lin_issue_valid_i(lin_issue_valid),
      .lin_issue_i      (lin_issue),
      .leg_issue_valid_i(leg_issue_valid),
      .leg_issue_i      (leg_issue),
      .leg_ready_o      (leg_ready),
      .mul_valid_o      (mul_valid),
      .mul_req_o        (mul_req),
      .lin_valid_o      (lin_valid),
      .lin_req_o        (lin_req),
      .leg_valid_o      (leg_valid),
      .leg_ready_i      (leg_lane_ready),
      .leg_req_o        (leg_req),
      .mul_wb_valid_i   (mul_wb_valid),
      .mul_wb_i         (mul_wb),
      .lin_wb_valid_i   (lin_wb_valid),
      .lin_wb_i         (lin_wb),
      .store_valid_i    (store_valid),
      .store_i          (store),
      .page_owner_i     (page_owner),
      .lb_wr_valid_i    (lb_wr_valid),
      .lb_wr_ready_o    (lb_wr_ready),
      .lb_wr_i          (lb_wr),
      .lb_valid_o       (lb_valid),
      .const_wr_valid_i (const_wr_valid),
      .const_wr_i       (const_wr),
      .ctx_gen_i        (ctx_gen),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .idle_o           (idle)
  );

  // RAM WRAPPER CHECKS
  logic        ram_done;
  int unsigned ram_passed;
  int unsigned ram_failed;

  tb_orf_ram u_ram (
      .clk_i   (clk),
      .done_o  (ram_done),
      .passed_o(ram_passed),
      .failed_o(ram_failed)
  );

  // MODEL
  fp_t             reg_model  [MAX_CONTEXTS] [  NUM_REGS];
  bit              reg_locked [MAX_CONTEXTS] [  NUM_REGS];  // operand of a Legendre in flight
  fp_t             const_model[  NUM_CONSTS];
  fp_t             lb_data    [MAX_CONTEXTS] [  LB_SLOTS];
  bit              lb_set     [MAX_CONTEXTS] [  LB_SLOTS];
  bit  [      1:0] lb_side    [MAX_CONTEXTS] [  LB_SLOTS];
  bit  [GEN_W-1:0] lb_gen     [MAX_CONTEXTS] [  LB_SLOTS];
  fp_t             pair_model [  PAIR_SLOTS] [PAIR_WORDS];
  bit  [GEN_W-1:0] gen_model  [MAX_CONTEXTS];

  // A register source takes the writes of ORF_FWD cycles after its read from the lane outputs,
  // so its word is settled at the cycle given here.
  typedef struct {
    longint unsigned cycle;
    hbv_mul_req_t    req;
    bit              use_a;
    bit              use_b;
    hbv_opnd_t       src_a;
    hbv_opnd_t       src_b;
    longint unsigned a_due;
    longint unsigned b_due;
  } mul_expect_t;

  typedef struct {
    longint unsigned cycle;
    hbv_lin_req_t    req;
    bit              use_a;
    bit              use_b;
    hbv_opnd_t       src_a;
    hbv_opnd_t       src_b;
    longint unsigned a_due;
    longint unsigned b_due;
  } lin_expect_t;

  mul_expect_t mul_expect[$];
  lin_expect_t lin_expect[$];
  bit mul_second;  // conflicting multiply slot, source b read in this cycle
  mul_expect_t mul_pending;
  hbv_opnd_t mul_pending_b;
  bit lin_second;
  lin_expect_t lin_pending;
  hbv_opnd_t lin_pending_b;

  bit leg_in_flight;  // taken by the operand store, not yet by the lane
  bit leg_presenting;  // offered, held until the operand store is ready
  hbv_leg_issue_t leg_offer;
  hbv_leg_req_t leg_expect;
  logic [REG_W-1:0] leg_register;
  longint unsigned leg_read_cycle;  // the operand's read reaches the banks from this cycle on
  int unsigned leg_count;

  // Contexts with an operation between issue and lane, per cycle, for the idle check.
  bit [MAX_CONTEXTS-1:0] busy_at[longint unsigned];

  // Coverage counters for the closing summary.
  int unsigned mul_conflicts;
  int unsigned lin_conflicts;
  int unsigned same_cycle_reads;
  int unsigned fair_checks;
  int unsigned resets;
  int unsigned pool_stores;
  int unsigned owner_drops;  // current generation, page not held
  int unsigned upper_const_reads[2];  // entries 128..191 on the multiply and linear ports

  task automatic fail(string what);
    failed++;
    if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  `define TB_CHECK(ok, what) \
  if (ok) passed++; \
  else fail(what);

  function automatic fp_t random_fp();
    fp_t value;
    for (int i = 0; i < FP_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bit lb_live(int ctx, int slot);
    return lb_set[ctx][slot] && (lb_gen[ctx][slot] == gen_model[ctx]);
  endfunction

  function automatic fp_t read_value(logic [CTX_W-1:0] ctx, hbv_opnd_t opnd);
    case (opnd.space)
      SPACE_REG: return reg_model[ctx][opnd.index[REG_W-1:0]];
      SPACE_CONST: return const_model[opnd.index[CONST_W-1:0]];
      SPACE_LB: return lb_data[ctx][opnd.index[LB_SLOT_W-1:0]];
      default: return pair_model[opnd.index[PAIR_WORD_W+:PAIR_SLOT_W]][opnd.index[PAIR_WORD_W-1:0]];
    endcase
  endfunction

  // OPERAND CHOICE
  function automatic hbv_opnd_t make_opnd(hbv_space_e space, int unsigned index);
    hbv_opnd_t opnd;
    opnd.space = space;
    opnd.index = OPND_INDEX_W'(index);
    return opnd;
  endfunction

  // Pool words come mostly from pages the context holds.
  function automatic int unsigned random_pair_word(int ctx);
    int unsigned slot;
    int          page;
    int          held [$];
    for (page = 0; page < POOL_PAGES; page++) begin
      if (page_owner[page].valid && int'(page_owner[page].ctx) == ctx) held.push_back(page);
    end
    if ($urandom_range(0, 1) == 0) begin
      slot = ctx * PRIVATE_PAIRS + $urandom_range(0, 1);
    end else if (held.size() != 0 && $urandom_range(0, 3) != 0) begin
      page = held[$urandom_range(0, held.size()-1)];
      slot = PrivateSlots + page * PAGE_PAIRS + $urandom_range(0, PAGE_PAIRS - 1);
    end else begin
      slot = PrivateSlots + $urandom_range(0, POOL_PAIRS - 1);
    end
    return (slot << PAIR_WORD_W) | $urandom_range(0, PAIR_WORDS - 1);
  endfunction

  // A pool STORE lands only in a page held by its context and generation.
  function automatic bit store_owned(hbv_store_t write);
    int slot;
    int page;
    slot = int'(write.dst.index[PAIR_WORD_W+:PAIR_SLOT_W]);
    if (slot < PrivateSlots) return 1'b1;
    page = (slot - PrivateSlots) / PAGE_PAIRS;
    return page_owner[page].valid && page_owner[page].ctx == write.ctx
        && page_owner[page].gen == write.gen;
  endfunction

  // A live load-buffer slot of the context, or -1.
  function automatic int live_slot(int ctx);
    int choices[$];
    for (int slot = 0; slot < LB_SLOTS; slot++)
      if (lb_live(ctx, slot) && !lb_taking(ctx, slot)) choices.push_back(slot);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  function automatic hbv_opnd_t random_source(int ctx, bit linear);
    int unsigned pick;
    int slot;
    pick = $urandom_range(0, 99);
    if (pick < 70) return make_opnd(SPACE_REG, $urandom_range(0, NUM_REGS - 1));
    if (!linear || pick < 82) return make_opnd(SPACE_CONST, $urandom_range(0, NUM_CONSTS - 1));
    if (pick < 92 || !Cfg.has_pairing) begin
      slot = live_slot(ctx);
      if (slot >= 0) return make_opnd(SPACE_LB, slot);
      return make_opnd(SPACE_REG, $urandom_range(0, NUM_REGS - 1));
    end
    return make_opnd(SPACE_PAIR, random_pair_word(ctx));
  endfunction

  // DRIVE DEFAULTS
  task automatic clear_inputs();
    mul_issue_valid = 1'b0;
    mul_issue       = '0;
    lin_issue_valid = 1'b0;
    lin_issue       = '0;
    leg_issue_valid = 1'b0;
    leg_issue       = '0;
    mul_wb_valid    = 1'b0;
    mul_wb          = '0;
    lin_wb_valid    = 1'b0;
    lin_wb          = '0;
    store_valid     = 1'b0;
    store           = '0;
    const_wr_valid  = 1'b0;
    const_wr        = '0;
    flush_valid     = 1'b0;
    flush_ctx       = '0;
  endtask

  // ISSUE BUILDERS
  function automatic hbv_mul_issue_t mul_slot(int ctx, hbv_mul_op_e op, hbv_opnd_t a, hbv_opnd_t b);
    hbv_mul_issue_t issue;
    issue.ctx      = CTX_W'(ctx);
    issue.op       = op;
    issue.wr       = 1'($urandom());
    issue.dst      = REG_W'($urandom());
    issue.cond     = hbv_cond_e'($urandom_range(0, 3));
    issue.flag_dst = FLAG_W'($urandom());
    issue.src_a    = a;
    issue.src_b    = b;
    return issue;
  endfunction

  function automatic hbv_lin_issue_t lin_slot(int ctx, hbv_lin_op_e op, hbv_opnd_t a, hbv_opnd_t b);
    hbv_lin_issue_t issue;
    issue.ctx      = CTX_W'(ctx);
    issue.gen      = gen_model[ctx];
    issue.op       = op;
    issue.dst      = make_opnd(SPACE_REG, $urandom_range(0, NUM_REGS - 1));
    issue.cond     = hbv_cond_e'($urandom_range(0, 6));
    issue.flag_dst = FLAG_W'($urandom());
    issue.flag_and = 1'($urandom());
    issue.sel      = 1'($urandom());
    issue.sel_b    = 1'($urandom());
    issue.truth    = 4'($urandom());
    issue.src_a    = a;
    issue.src_b    = b;
    return issue;
  endfunction

  // TRANSPORT
  // Reads reach the arrays XPORT_RD_ADDR cycles after the issue, and writes XPORT_WR cycles
  // after the lane's output, so the model takes those inputs from that many cycles ago. A
  // load-buffer or pair-store read whose context is flushed in the cycle it is presented is
  // dropped on the way, and the lane gets zero.
  typedef struct {
    logic             mul_valid;
    hbv_mul_issue_t   mul;
    logic             lin_valid;
    hbv_lin_issue_t   lin;
    logic             lin_flushed;
    logic             flush_valid;
    logic [CTX_W-1:0] flush_ctx;
  } read_rec_t;

  function automatic bit read_dropped(hbv_opnd_t opnd, logic [CTX_W-1:0] ctx);
    return opnd.space inside {SPACE_LB, SPACE_PAIR} && rd.flush_valid && rd.flush_ctx == ctx;
  endfunction

  typedef struct {
    logic       mul_valid;
    hbv_wb_t    mul;
    logic       lin_valid;
    hbv_wb_t    lin;
    logic       store_valid;
    hbv_store_t store;
  } write_rec_t;

  read_rec_t  read_line [$];
  write_rec_t write_line[$];
  read_rec_t  rd;
  write_rec_t wr;

  task automatic advance_lines();
    read_line.push_back('{
        mul_issue_valid,
        mul_issue,
        lin_issue_valid,
        lin_issue,
        flush_valid && flush_ctx == lin_issue.ctx,
        flush_valid,
        flush_ctx
    });
    write_line.push_back('{mul_wb_valid, mul_wb, lin_wb_valid, lin_wb, store_valid, store});
    rd = '{default: '0};
    wr = '{default: '0};
    if (read_line.size() > XPORT_RD_ADDR) rd = read_line.pop_front();
    if (write_line.size() > XPORT_WR) wr = write_line.pop_front();
  endtask

  // A LOAD whose read is still on its way has taken its slot.
  function automatic bit lb_taking(int ctx, int slot);
    foreach (read_line[k]) begin
      if (read_line[k].lin_valid && read_line[k].lin.op == LIN_LOAD
          && read_line[k].lin.src_a.space == SPACE_LB && int'(read_line[k].lin.ctx) == ctx
          && int'(read_line[k].lin.src_a.index[LB_SLOT_W-1:0]) == slot)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit lines_busy();
    foreach (read_line[k]) if (read_line[k].mul_valid || read_line[k].lin_valid) return 1'b1;
    foreach (write_line[k])
      if (write_line[k].mul_valid || write_line[k].lin_valid || write_line[k].store_valid)
        return 1'b1;
    return 1'b0;
  endfunction

  // RESULTS OF ONE CYCLE
  // Register and pair writes of a cycle are applied before its reads, because a read
  // returns the word written in the same cycle.
  task automatic apply_writes();
    if (wr.mul_valid && wr.mul.wr) reg_model[wr.mul.ctx][wr.mul.dst] = wr.mul.data;
    if (wr.lin_valid && wr.lin.wr) reg_model[wr.lin.ctx][wr.lin.dst] = wr.lin.data;
    if (wr.store_valid && wr.store.dst.space == SPACE_PAIR && wr.store.gen == gen_model[wr.store.ctx]) begin
      if (store_owned(wr.store)) begin
        pair_model[wr.store.dst.index[PAIR_WORD_W+:PAIR_SLOT_W]][wr.store.dst.index[PAIR_WORD_W-1:0]]
            = wr.store.data;
        if (int'(wr.store.dst.index[PAIR_WORD_W+:PAIR_SLOT_W]) >= PrivateSlots) pool_stores++;
      end else owner_drops++;
    end
  endtask

  task automatic settle_forwards();
    foreach (mul_expect[k]) begin
      if (mul_expect[k].use_a && mul_expect[k].src_a.space == SPACE_REG && mul_expect[k].a_due == cycle)
        mul_expect[k].req.a = reg_model[mul_expect[k].req.ctx][mul_expect[k].src_a.index[REG_W-1:0]];
      if (mul_expect[k].use_b && mul_expect[k].src_b.space == SPACE_REG && mul_expect[k].b_due == cycle)
        mul_expect[k].req.b = reg_model[mul_expect[k].req.ctx][mul_expect[k].src_b.index[REG_W-1:0]];
    end
    foreach (lin_expect[k]) begin
      if (lin_expect[k].use_a && lin_expect[k].src_a.space == SPACE_REG && lin_expect[k].a_due == cycle)
        lin_expect[k].req.a = reg_model[lin_expect[k].req.ctx][lin_expect[k].src_a.index[REG_W-1:0]];
      if (lin_expect[k].use_b && lin_expect[k].src_b.space == SPACE_REG && lin_expect[k].b_due == cycle)
        lin_expect[k].req.b = reg_model[lin_expect[k].req.ctx][lin_expect[k].src_b.index[REG_W-1:0]];
    end
  endtask

  task automatic mark_busy(int ctx, longint unsigned first, longint unsigned last);
    for (longint unsigned c = first; c <= last; c++) busy_at[c][ctx] = 1'b1;
  endtask

  task automatic model_reads();
    bit conflict;
    bit use_a;
    bit use_b;

    // multiply lane
    if (mul_second) begin
      mul_pending.req.b = read_value(mul_pending.req.ctx, mul_pending_b);
      mul_expect.push_back(mul_pending);
      mul_second = 1'b0;
    end
    if (rd.mul_valid) begin
      mul_expect_t entry;
      use_a              = hbv_mul_uses_ab(rd.mul.op);
      use_b              = use_a;
      conflict           = use_a && hbv_src_conflict(rd.mul.src_a, rd.mul.src_b);
      entry.req          = '0;
      entry.req.ctx      = rd.mul.ctx;
      entry.req.op       = rd.mul.op;
      entry.req.wr       = rd.mul.wr;
      entry.req.dst      = rd.mul.dst;
      entry.req.cond     = rd.mul.cond;
      entry.req.flag_dst = rd.mul.flag_dst;
      entry.use_a        = use_a;
      entry.use_b        = use_b;
      if (use_a) entry.req.a = read_value(rd.mul.ctx, rd.mul.src_a);
      if (use_b && !conflict) entry.req.b = read_value(rd.mul.ctx, rd.mul.src_b);
      entry.src_a = rd.mul.src_a;
      entry.src_b = rd.mul.src_b;
      entry.a_due = cycle + ORF_FWD;
      entry.b_due = cycle + ORF_FWD + longint'(conflict);
      entry.cycle = cycle + 1 + XPORT_RD_DATA + longint'(conflict);
      mark_busy(rd.mul.ctx, cycle - XPORT_RD_ADDR + 1, entry.cycle);
      if (conflict) begin
        mul_conflicts++;
        mul_second    = 1'b1;
        mul_pending   = entry;
        mul_pending_b = rd.mul.src_b;
      end else mul_expect.push_back(entry);
    end

    // linear lane
    if (lin_second) begin
      lin_pending.req.b = read_value(lin_pending.req.ctx, lin_pending_b);
      if (read_dropped(lin_pending_b, lin_pending.req.ctx)) lin_pending.req.b = '0;
      lin_expect.push_back(lin_pending);
      lin_second = 1'b0;
    end
    if (rd.lin_valid) begin
      lin_expect_t entry;
      bit load_lb;
      use_a              = rd.lin.op != LIN_FLAG;
      use_b              = hbv_lin_uses_b(rd.lin.op);
      conflict           = use_a && use_b && hbv_src_conflict(rd.lin.src_a, rd.lin.src_b);
      load_lb            = rd.lin.op == LIN_LOAD && rd.lin.src_a.space == SPACE_LB;
      entry.req          = '0;
      entry.req.ctx      = rd.lin.ctx;
      entry.req.gen      = rd.lin.gen;
      entry.req.op       = rd.lin.op;
      entry.req.dst      = rd.lin.dst;
      entry.req.cond     = rd.lin.cond;
      entry.req.flag_dst = rd.lin.flag_dst;
      entry.req.flag_and = rd.lin.flag_and;
      entry.req.sel      = rd.lin.sel;
      entry.req.sel_b    = rd.lin.sel_b;
      entry.req.truth    = rd.lin.truth;
      if (load_lb) begin
        entry.req.side_sign = lb_side[rd.lin.ctx][rd.lin.src_a.index[LB_SLOT_W-1:0]][1];
        entry.req.side_inf  = lb_side[rd.lin.ctx][rd.lin.src_a.index[LB_SLOT_W-1:0]][0];
      end
      entry.use_a = use_a;
      entry.use_b = use_b;
      if (use_a) entry.req.a = read_value(rd.lin.ctx, rd.lin.src_a);
      entry.src_a = rd.lin.src_a;
      entry.src_b = rd.lin.src_b;
      entry.a_due = cycle + ORF_FWD;
      entry.b_due = cycle + ORF_FWD + longint'(conflict);
      if (read_dropped(rd.lin.src_a, rd.lin.ctx)) begin
        entry.req.a = '0;
        entry.req.side_sign = 1'b0;
        entry.req.side_inf = 1'b0;
      end
      if (use_b && !conflict) entry.req.b = read_value(rd.lin.ctx, rd.lin.src_b);
      if (use_b && !conflict && read_dropped(rd.lin.src_b, rd.lin.ctx)) entry.req.b = '0;
      entry.cycle = cycle + 1 + XPORT_RD_DATA + longint'(conflict);
      mark_busy(rd.lin.ctx, cycle - XPORT_RD_ADDR + 1, entry.cycle);
      if (conflict) begin
        lin_conflicts++;
        lin_second    = 1'b1;
        lin_pending   = entry;
        lin_pending_b = rd.lin.src_b;
      end else lin_expect.push_back(entry);
    end

    // Legendre lane: the operand stays unwritten until the request is seen, but a write-back
    // driven in the cycle of the issue still lands before the read reaches the banks.
    if (leg_in_flight && cycle == leg_read_cycle)
      leg_expect.a = reg_model[leg_expect.ctx][leg_register];
    if (leg_issue_valid && leg_ready) begin
      leg_presenting = 1'b0;
      leg_in_flight = 1'b1;
      leg_expect.ctx = leg_issue.ctx;
      leg_expect.gen = leg_issue.gen;
      leg_expect.a = reg_model[leg_issue.ctx][leg_issue.src_a.index[REG_W-1:0]];
      leg_register = leg_issue.src_a.index[REG_W-1:0];
      leg_read_cycle = cycle + XPORT_RD_ADDR;
      reg_locked[leg_issue.ctx][leg_register] = 1'b1;
    end
  endtask

  // CHECKS AT THE FALLING EDGE
  task automatic check_outputs();
    bit mul_expected;
    bit lin_expected;

    logic [MAX_CONTEXTS*LB_SLOTS-1:0] live;
    logic [MAX_CONTEXTS-1:0] idle_expected;
    logic [MAX_CONTEXTS-1:0] idle_mask;

    for (int ctx = 0; ctx < MAX_CONTEXTS; ctx++) begin
      for (int slot = 0; slot < LB_SLOTS; slot++) begin
        live[ctx*LB_SLOTS+slot] = ctx < NumContexts && lb_live(ctx, slot);
      end
      idle_expected[ctx] = !(busy_at.exists(cycle) && busy_at[cycle][ctx]);
      idle_mask[ctx] = !(leg_in_flight && leg_expect.ctx == CTX_W'(ctx));
    end
    if (busy_at.exists(cycle)) busy_at.delete(cycle);
    `TB_CHECK(lb_valid == live, $sformatf("lb_valid_o %h, expected %h", lb_valid, live))
    `TB_CHECK((idle & idle_mask) == (idle_expected & idle_mask),
              $sformatf("idle_o %h, expected %h", idle, idle_expected))

    mul_expected = mul_expect.size() != 0 && mul_expect[0].cycle == cycle;
    `TB_CHECK(mul_valid == mul_expected, $sformatf("mul_valid_o %0b, expected %0b", mul_valid,
                                                   mul_expected))
    if (mul_expected) begin
      mul_expect_t  entry;
      hbv_mul_req_t got;
      entry = mul_expect.pop_front();
      got   = mul_req;
      if (!entry.use_a) got.a = entry.req.a;
      if (!entry.use_b) got.b = entry.req.b;
      `TB_CHECK(got == entry.req, $sformatf("multiply request ctx %0d op %s", entry.req.ctx,
                                            entry.req.op.name()))
    end

    lin_expected = lin_expect.size() != 0 && lin_expect[0].cycle == cycle;
    `TB_CHECK(lin_valid == lin_expected, $sformatf("lin_valid_o %0b, expected %0b", lin_valid,
                                                   lin_expected))
    if (lin_expected) begin
      lin_expect_t  entry;
      hbv_lin_req_t got;
      entry = lin_expect.pop_front();
      got   = lin_req;
      if (!entry.use_a) got.a = entry.req.a;
      if (!entry.use_b) got.b = entry.req.b;
      `TB_CHECK(got == entry.req, $sformatf("linear request ctx %0d op %s", entry.req.ctx,
                                            entry.req.op.name()))
    end

    if (leg_valid && leg_lane_ready) begin
      `TB_CHECK(leg_in_flight && leg_req == leg_expect, "Legendre request")
      leg_in_flight = 1'b0;
      leg_presenting = 1'b0;
      reg_locked[leg_expect.ctx][leg_register] = 1'b0;
      leg_count++;
    end
  endtask

  // LOAD-BUFFER PRODUCERS
  typedef struct {
    bit          active;
    hbv_lb_wr_t  write;
    int unsigned stale_percent;
  } producer_t;

  producer_t   producers            [LB_PRODUCERS];
  bit          producer_granted_last[LB_PRODUCERS];
  bit          both_valid_last;
  int unsigned stale_drops;

  // Parse writes slots 8..15 and xmd slots 0..7, each only into a slot that is not live.
  task automatic start_producer(int producer, int ctx);
    int free [$];
    int base;
    base = (producer == LB_PRODUCER_XMD) ? 0 : LB_SLOTS / 2;
    for (int slot = base; slot < base + LB_SLOTS / 2; slot++) begin
      if (!lb_live(ctx, slot)) free.push_back(slot);
    end
    if (free.size() == 0) return;
    producers[producer].active = 1'b1;
    producers[producer].write.ctx = CTX_W'(ctx);
    producers[producer].write.gen = gen_model[ctx];
    if ($urandom_range(0, 99) < producers[producer].stale_percent) begin
      producers[producer].write.gen = gen_model[ctx] + GEN_W'($urandom_range(1, 15));
    end
    producers[producer].write.slot = LB_SLOT_W'(free[$urandom_range(0, free.size()-1)]);
    producers[producer].write.side_sign = 1'($urandom());
    producers[producer].write.side_inf = 1'($urandom());
    producers[producer].write.data = random_fp();
  endtask

  task automatic drive_producers();
    for (int producer = 0; producer < LB_PRODUCERS; producer++) begin
      lb_wr_valid[producer] = producers[producer].active;
      lb_wr[producer]       = producers[producer].write;
    end
  endtask

  // Called at the falling edge, where the ready outputs of this cycle are settled.
  task automatic accept_producers();
    bit both_valid;
    both_valid = &lb_wr_valid;
    for (int producer = 0; producer < LB_PRODUCERS; producer++) begin
      if (both_valid && both_valid_last && producer_granted_last[producer]) begin
        `TB_CHECK(!lb_wr_ready[producer], "a producer won twice in a row against a waiting one")
        fair_checks++;
      end
      producer_granted_last[producer] = lb_wr_ready[producer];
      if (lb_wr_valid[producer] && lb_wr_ready[producer]) begin
        hbv_lb_wr_t write;
        write = producers[producer].write;
        producers[producer].active = 1'b0;
        if (write.gen == gen_model[write.ctx] && !(flush_valid && flush_ctx == write.ctx)) begin
          lb_set[write.ctx][write.slot]  = 1'b1;
          lb_gen[write.ctx][write.slot]  = write.gen;
          lb_side[write.ctx][write.slot] = {write.side_sign, write.side_inf};
          lb_data[write.ctx][write.slot] = write.data;
        end else stale_drops++;
      end
    end
    both_valid_last = both_valid;
  endtask

  // END OF CYCLE
  task automatic update_after_cycle();
    if (rd.lin_valid && rd.lin.op == LIN_LOAD && rd.lin.src_a.space == SPACE_LB && !rd.lin_flushed)
      lb_set[rd.lin.ctx][rd.lin.src_a.index[LB_SLOT_W-1:0]] = 1'b0;
    if (flush_valid) begin
      for (int slot = 0; slot < LB_SLOTS; slot++) lb_set[flush_ctx][slot] = 1'b0;
    end
    if (const_wr_valid) const_model[const_wr.index] = const_wr.data;
    if (rd.mul_valid && upper_const(rd.mul.src_a, rd.mul.src_b)) upper_const_reads[0]++;
    if (rd.lin_valid && upper_const(rd.lin.src_a, rd.lin.src_b)) upper_const_reads[1]++;
  endtask

  function automatic bit upper_const(hbv_opnd_t a, hbv_opnd_t b);
    return (a.space == SPACE_CONST && a.index >= 128) || (b.space == SPACE_CONST && b.index >= 128);
  endfunction

  // The model and the checks run once per cycle at the falling edge, where the inputs
  // driven after the rising edge and the outputs of the cycle are both settled.
  bit engine_on = 1'b0;

  always @(negedge clk) begin
    if (engine_on) begin
      advance_lines();
      apply_writes();
      model_reads();
      settle_forwards();
      check_outputs();
      accept_producers();
      update_after_cycle();
      cycle++;
    end
  end

  task automatic step();
    drive_producers();
    @(posedge clk);
    #1;
    clear_inputs();
  endtask

  // WRITE-BACK HELPERS
  task automatic write_register(bit linear, int ctx, int register, fp_t value);
    hbv_wb_t wb;
    wb = '0;
    wb.ctx = CTX_W'(ctx);
    wb.wr = 1'b1;
    wb.dst = REG_W'(register);
    wb.data = value;
    wb.flag_wr = 1'($urandom());
    wb.flag_dst = FLAG_W'($urandom());
    wb.flag_value = 1'($urandom());
    if (linear) begin
      lin_wb_valid = 1'b1;
      lin_wb = wb;
    end else begin
      mul_wb_valid = 1'b1;
      mul_wb = wb;
    end
  endtask

  task automatic store_word(int ctx, int unsigned index, fp_t value, bit stale);
    store_valid = 1'b1;
    store.ctx   = CTX_W'(ctx);
    store.gen   = stale ? gen_model[ctx] + 1'b1 : gen_model[ctx];
    store.dst   = make_opnd(SPACE_PAIR, index);
    store.data  = value;
  endtask

  task automatic set_owner(int page, bit valid, int ctx, bit [GEN_W-1:0] gen);
    page_owner[page].valid = valid;
    page_owner[page].ctx   = CTX_W'(ctx);
    page_owner[page].gen   = gen;
  endtask

  task automatic set_gen(int ctx, bit [GEN_W-1:0] value);
    gen_model[ctx] = value;
    ctx_gen[ctx*GEN_W+:GEN_W] = value;
  endtask

  // DIRECTED PHASES
  task automatic fill_registers();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      for (int register = 0; register < NUM_REGS; register += 2) begin
        write_register(1'b0, ctx, register, random_fp());
        write_register(1'b1, ctx, register + 1, random_fp());
        step();
      end
    end
  endtask

  // Every register through both copies of its bank.
  task automatic read_all_registers();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      for (int register = 0; register < NUM_REGS; register++) begin
        mul_issue_valid = 1'b1;
        mul_issue = mul_slot(
            ctx,
            MUL_AB,
            make_opnd(
                SPACE_REG, register
            ),
            make_opnd(
                SPACE_REG, (register + 1) % NUM_REGS)
        );
        lin_issue_valid = 1'b1;
        lin_issue = lin_slot(
            ctx,
            LIN_ADD,
            make_opnd(
                SPACE_REG, (register + 2) % NUM_REGS
            ),
            make_opnd(
                SPACE_REG, (register + 3) % NUM_REGS)
        );
        step();
      end
    end
  endtask

  task automatic fill_loaded_constants();
    for (int index = CONST_LOADED_BASE; index < NUM_CONSTS; index++) begin
      const_wr_valid = 1'b1;
      const_wr.index = CONST_W'(index);
      const_wr.data  = random_fp();
      step();
    end
  endtask

  // The edges of the loaded part and of its upper half are written again and then read on both
  // ports, each next to the fixed entries at either end.
  task automatic loaded_part_edges();
    int loaded[5] = '{CONST_LOADED_BASE, 127, 128, CONST_G1_LAST, NUM_CONSTS - 1};
    int reads[7] = '{0, CONST_LOADED_BASE - 1, CONST_LOADED_BASE, 127, 128, CONST_G1_LAST,
                     NUM_CONSTS - 1};
    foreach (loaded[i]) begin
      const_wr_valid = 1'b1;
      const_wr.index = CONST_W'(loaded[i]);
      const_wr.data  = random_fp();
      step();
    end
    step();
    foreach (reads[i]) begin
      mul_issue_valid = 1'b1;
      mul_issue = mul_slot(2, MUL_AB, make_opnd(SPACE_CONST, reads[i]), make_opnd(SPACE_REG, 7));
      lin_issue_valid = 1'b1;
      lin_issue = lin_slot(3, LIN_ADD, make_opnd(SPACE_CONST, reads[6-i]), make_opnd(SPACE_REG, 8));
      step();
    end
  endtask

  // Every constant through both lanes, fixed entries against the generator's table.
  task automatic read_all_constants();
    for (int index = 0; index < NUM_CONSTS; index++) begin
      mul_issue_valid = 1'b1;
      mul_issue = mul_slot(0, MUL_AB, make_opnd(SPACE_CONST, index), make_opnd(SPACE_REG, 5));
      lin_issue_valid = 1'b1;
      lin_issue = lin_slot(1, LIN_SUB, make_opnd(SPACE_REG, 6), make_opnd(SPACE_CONST, index));
      step();
    end
  endtask

  task automatic fill_pair_store();
    for (int slot = 0; slot < PAIR_SLOTS; slot++) begin
      int owner;
      if (slot < PrivateSlots && slot / PRIVATE_PAIRS >= NumContexts) continue;
      owner = (slot < PrivateSlots) ? slot / PRIVATE_PAIRS
          : int'(page_owner[(slot - PrivateSlots) / PAGE_PAIRS].ctx);
      for (int word = 0; word < PAIR_WORDS; word++) begin
        store_word(owner, (slot << PAIR_WORD_W) | word, random_fp(), 1'b0);
        step();
      end
    end
  endtask

  // Conflicting sources arrive two cycles after issue, the others one cycle after.
  task automatic conflict_timing();
    for (int round = 0; round < 64; round++) begin
      int ctx;
      int a;
      ctx = $urandom_range(0, NumContexts - 1);
      a = $urandom_range(0, NUM_REGS - 1);
      mul_issue_valid = 1'b1;
      mul_issue = mul_slot(
          ctx,
          MUL_SD,
          make_opnd(
              SPACE_REG, a
          ),
          make_opnd(
              SPACE_REG, (a + 4 * $urandom_range(0, 15)) % NUM_REGS)
      );
      lin_issue_valid = 1'b1;
      lin_issue = lin_slot(
          ctx,
          LIN_ADD,
          make_opnd(
              SPACE_CONST, $urandom_range(0, NUM_CONSTS - 1)
          ),
          make_opnd(
              SPACE_CONST, $urandom_range(0, NUM_CONSTS - 1))
      );
      step();
      step();
    end
  endtask

  // Writes in the cycle of a read, and in the cycle between the two reads of a conflict.
  task automatic write_read_turnaround();
    for (int round = 0; round < 64; round++) begin
      int ctx;
      int a;
      int b;
      ctx = $urandom_range(0, NumContexts - 1);
      a   = $urandom_range(0, NUM_REGS - 1);
      b   = (a + 4) % NUM_REGS;
      write_register(round[0], ctx, a, random_fp());
      mul_issue_valid = 1'b1;
      mul_issue = mul_slot(ctx, MUL_AB, make_opnd(SPACE_REG, a), make_opnd(SPACE_REG, b));
      same_cycle_reads++;
      step();
      write_register(1'b0, ctx, a, random_fp());
      write_register(1'b1, ctx, (b + 1) % NUM_REGS, random_fp());
      step();
      write_register(round[1], ctx, b, random_fp());
      lin_issue_valid = 1'b1;
      lin_issue = lin_slot(ctx, LIN_SUB, make_opnd(SPACE_REG, b), make_opnd(SPACE_REG, a));
      same_cycle_reads++;
      step();
      write_register(1'b1, ctx, b, random_fp());
      step();
    end
  endtask

  task automatic pair_store_cases();
    for (int round = 0; round < 64; round++) begin
      int ctx;
      int unsigned index;
      ctx   = $urandom_range(0, NumContexts - 1);
      index = random_pair_word(ctx);
      store_word(ctx, index, random_fp(), round % 5 == 0);
      lin_issue_valid = 1'b1;
      lin_issue = lin_slot(ctx, LIN_LOAD, make_opnd(SPACE_PAIR, index), make_opnd(SPACE_REG, 0));
      step();
      lin_issue_valid = 1'b1;
      lin_issue = lin_slot(ctx, LIN_LOAD, make_opnd(SPACE_PAIR, index), make_opnd(SPACE_REG, 0));
      step();
    end
  endtask

  task automatic load_pair_word(int ctx, int unsigned index);
    lin_issue_valid = 1'b1;
    lin_issue = lin_slot(ctx, LIN_LOAD, make_opnd(SPACE_PAIR, index), make_opnd(SPACE_REG, 0));
    step();
  endtask

  // Pool STOREs to an owned page, from a stale generation, to a page of another context, to
  // a free page and to a page still held by the context's earlier generation.
  task automatic pool_owner_cases();
    int          ctx;
    int          other;
    int          page;
    int unsigned slot;
    int unsigned index;
    fp_t         value;
    fp_t         kept;
    ctx   = 1 % NumContexts;
    other = 2 % NumContexts;
    page  = 5;
    slot  = PrivateSlots + page * PAGE_PAIRS + 3;
    index = (slot << PAIR_WORD_W) | PW_QX;
    set_owner(page, 1'b1, ctx, gen_model[ctx]);

    value = random_fp();
    store_word(ctx, index, value, 1'b0);
    step();
    load_pair_word(ctx, index);
    `TB_CHECK(pair_model[slot][PW_QX] == value, "pool STORE to an owned page lands")
    kept = value;

    // The page is held by the STORE's own generation, so only the generation rule drops it.
    set_owner(page, 1'b1, ctx, gen_model[ctx] + 1'b1);
    store_word(ctx, index, random_fp(), 1'b1);
    step();
    load_pair_word(ctx, index);
    `TB_CHECK(pair_model[slot][PW_QX] == kept, "pool STORE of a stale generation is dropped")

    set_owner(page, 1'b1, other, gen_model[other]);
    store_word(ctx, index, random_fp(), 1'b0);
    step();
    load_pair_word(ctx, index);
    `TB_CHECK(pair_model[slot][PW_QX] == kept, "pool STORE to another context's page is dropped")

    set_owner(page, 1'b0, ctx, gen_model[ctx]);
    store_word(ctx, index, random_fp(), 1'b0);
    step();
    load_pair_word(ctx, index);
    `TB_CHECK(pair_model[slot][PW_QX] == kept, "pool STORE to a free page is dropped")

    set_owner(page, 1'b1, ctx, gen_model[ctx] - 1'b1);
    store_word(ctx, index, random_fp(), 1'b0);
    step();
    load_pair_word(ctx, index);
    `TB_CHECK(pair_model[slot][PW_QX] == kept, "pool STORE to a page of an earlier job is dropped")

    set_owner(page, 1'b1, other, gen_model[other]);
    value = random_fp();
    store_word(other, index, value, 1'b0);
    step();
    load_pair_word(other, index);
    `TB_CHECK(pair_model[slot][PW_QX] == value, "pool STORE of the new owner lands")

    // The page changes hands while a STORE of its holder is in the transport register.
    kept = value;
    store_word(other, index, random_fp(), 1'b0);
    step();
    set_owner(page, 1'b1, ctx, gen_model[ctx]);
    step();
    load_pair_word(ctx, index);
    `TB_CHECK(pair_model[slot][PW_QX] == kept, "pool STORE on its way to a page granted since is dropped")
  endtask

  // Fill, LOAD, flush, new generation and stale writes of the load buffer.
  task automatic load_buffer_cases();
    int loaded_ctx;  // context of a LOAD whose read is on its way
    loaded_ctx = -1;
    producers[LB_PRODUCER_PARSE].stale_percent = 20;
    producers[LB_PRODUCER_XMD].stale_percent   = 20;
    for (int round = 0; round < 400; round++) begin
      int ctx;
      int slot;
      int loaded;
      loaded = -1;
      for (int producer = 0; producer < LB_PRODUCERS; producer++) begin
        if (!producers[producer].active)
          start_producer(producer, $urandom_range(0, NumContexts - 1));
      end
      ctx  = $urandom_range(0, NumContexts - 1);
      slot = live_slot(ctx);
      if (slot >= 0 && $urandom_range(0, 1) == 0) begin
        lin_issue_valid = 1'b1;
        lin_issue = lin_slot(ctx, LIN_LOAD, make_opnd(SPACE_LB, slot), make_opnd(SPACE_REG, 0));
        loaded = ctx;
        // A flush in the cycle of the LOAD drops its read on the way, and the lane gets zero.
        if (round % 11 == 0) begin
          flush_valid = 1'b1;
          flush_ctx   = CTX_W'(ctx);
        end
      end else if (round % 37 == 0) begin
        flush_valid = 1'b1;
        flush_ctx   = CTX_W'(ctx);
      end else if (round % 53 == 0 && ctx != loaded_ctx) begin
        // A context gets a new generation only once its reads have ended.
        set_gen(ctx, gen_model[ctx] + 1'b1);
      end
      loaded_ctx = loaded;
      step();
    end
    producers[LB_PRODUCER_PARSE].stale_percent = 5;
    producers[LB_PRODUCER_XMD].stale_percent   = 5;
  endtask

  task automatic legendre_cases();
    for (int round = 0; round < 40; round++) begin
      int ctx;
      while (!leg_ready) step();
      ctx = $urandom_range(0, NumContexts - 1);
      leg_issue_valid = 1'b1;
      leg_issue.ctx = CTX_W'(ctx);
      leg_issue.gen = gen_model[ctx];
      leg_issue.src_a = make_opnd(SPACE_REG, $urandom_range(0, NUM_REGS - 1));
      // Keep the linear copies busy on every bank now and then, so the operand takes
      // the multiply copy or waits.
      if (round % 3 == 0) begin
        lin_issue_valid = 1'b1;
        lin_issue = lin_slot(ctx, LIN_ADD, make_opnd(SPACE_REG, round % 4),
                             make_opnd(SPACE_REG, (round + 1) % 4));
        mul_issue_valid = 1'b1;
        mul_issue = mul_slot(
            ctx,
            MUL_AB,
            make_opnd(
                SPACE_REG, (round + 2) % 4
            ),
            make_opnd(
                SPACE_REG, (round + 3) % 4)
        );
      end
      step();
    end
    while (leg_in_flight) step();
  endtask

  // RANDOM TRAFFIC
  // Reset in the middle of traffic: every control state clears, the arrays keep their
  // words, and no port takes a transfer until the reset has ended.
  task automatic reset_mid_traffic();
    engine_on = 1'b0;
    clear_inputs();
    drive_producers();
    rst_n = 1'b0;
    #1;
    repeat (3) begin
      `TB_CHECK(
          !mul_valid && !lin_valid && !leg_valid && !leg_ready && lb_wr_ready == '0
                && lb_valid == '0 && idle == '1,
          "outputs in reset")
      @(posedge clk);
      #1;
    end

    mul_expect.delete();
    lin_expect.delete();
    busy_at.delete();
    read_line.delete();
    write_line.delete();
    mul_second = 1'b0;
    lin_second = 1'b0;
    if (leg_presenting || leg_in_flight)
      reg_locked[leg_offer.ctx][leg_offer.src_a.index[REG_W-1:0]] = 1'b0;
    if (leg_in_flight) reg_locked[leg_expect.ctx][leg_register] = 1'b0;
    leg_presenting  = 1'b0;
    leg_in_flight   = 1'b0;
    both_valid_last = 1'b0;
    for (int ctx = 0; ctx < MAX_CONTEXTS; ctx++) begin
      for (int slot = 0; slot < LB_SLOTS; slot++) lb_set[ctx][slot] = 1'b0;
    end
    for (int producer = 0; producer < LB_PRODUCERS; producer++)
      producer_granted_last[producer] = 1'b0;

    rst_n = 1'b1;
    @(posedge clk);
    #1;
    resets++;
    engine_on = 1'b1;
  endtask

  task automatic random_traffic(int cycles, int reset_at = -1);
    bit mul_blocked;
    bit lin_blocked;
    bit lb_read_next;
    bit lb_read_now_q;  // read of the previous cycle, on its way to the load buffer
    bit lb_read_prev;
    mul_blocked   = 1'b0;
    lin_blocked   = 1'b0;
    lb_read_next  = 1'b0;
    lb_read_now_q = 1'b0;
    for (int n = 0; n < cycles; n++) begin
      bit banks_written[NUM_BANKS];
      int ctx;
      bit lb_read_now;

      lb_read_prev = lb_read_now_q;
      lb_read_now  = lb_read_next;
      lb_read_next = 1'b0;
      for (int producer = 0; producer < LB_PRODUCERS; producer++) begin
        if (!producers[producer].active && $urandom_range(0, 3) == 0) begin
          start_producer(producer, $urandom_range(0, NumContexts - 1));
        end
      end

      // write-backs, one per bank
      for (int lane = 0; lane < 2; lane++) begin
        int register;
        ctx = $urandom_range(0, NumContexts - 1);
        register = $urandom_range(0, NUM_REGS - 1);
        if ($urandom_range(
                0, 2
            ) != 0 && !banks_written[register%NUM_BANKS] && !reg_locked[ctx][register]) begin
          banks_written[register%NUM_BANKS] = 1'b1;
          write_register(lane[0], ctx, register, random_fp());
        end
      end

      // issues
      if (!mul_blocked && $urandom_range(0, 4) != 0) begin
        hbv_mul_op_e op;
        ctx = $urandom_range(0, NumContexts - 1);
        op = hbv_mul_op_e'($urandom_range(0, 5));
        mul_issue_valid = 1'b1;
        mul_issue = mul_slot(ctx, op, random_source(ctx, 1'b0), random_source(ctx, 1'b0));
      end
      mul_blocked = mul_issue_valid && hbv_mul_uses_ab(mul_issue.op) &&
          hbv_src_conflict(mul_issue.src_a, mul_issue.src_b);

      if (!lin_blocked && $urandom_range(0, 2) != 0) begin
        hbv_lin_op_e op;
        hbv_opnd_t   a;
        ctx = $urandom_range(0, NumContexts - 1);
        op  = hbv_lin_op_e'($urandom_range(0, 11));
        a   = random_source(ctx, 1'b1);
        if (op == LIN_LOAD && !(a.space inside {SPACE_LB, SPACE_PAIR})) begin
          a = Cfg.has_pairing ? make_opnd(SPACE_PAIR, random_pair_word(ctx)) : a;
        end
        lin_issue_valid = 1'b1;
        lin_issue = lin_slot(ctx, op, a, random_source(ctx, 1'b1));
        if (lin_issue.src_a.space == SPACE_LB || lin_issue.src_b.space == SPACE_LB) begin
          lb_read_now  = 1'b1;
          lb_read_next = hbv_lin_uses_b(op) && lin_issue.src_b.space == SPACE_LB;
        end
      end
      lin_blocked = lin_issue_valid && (lin_issue.op != LIN_FLAG) && hbv_lin_uses_b(lin_issue.op) &&
          hbv_src_conflict(lin_issue.src_a, lin_issue.src_b);

      // A Legendre is offered whether or not the operand store is ready, and its operand
      // stays unwritten from the offer on.
      if (!leg_presenting && !leg_in_flight && $urandom_range(0, 9) == 0) begin
        int register;
        ctx = $urandom_range(0, NumContexts - 1);
        register = $urandom_range(0, NUM_REGS - 1);
        leg_presenting = 1'b1;
        leg_offer.ctx = CTX_W'(ctx);
        leg_offer.gen = gen_model[ctx];
        leg_offer.src_a = make_opnd(SPACE_REG, register);
        reg_locked[ctx][register] = 1'b1;
      end
      if (leg_presenting) begin
        leg_issue_valid = 1'b1;
        leg_issue = leg_offer;
      end

      // Pages change hands now and then, some to no one or to an earlier generation.
      if (Cfg.has_pairing && $urandom_range(0, 63) == 0) begin
        int page;
        int pick;
        page = $urandom_range(0, POOL_PAGES - 1);
        pick = $urandom_range(0, 9);
        ctx  = $urandom_range(0, NumContexts - 1);
        set_owner(page, pick != 0, ctx, gen_model[ctx] - GEN_W'(pick == 1));
      end

      if (Cfg.has_pairing && $urandom_range(0, 3) == 0) begin
        ctx = $urandom_range(0, NumContexts - 1);
        store_word(ctx, random_pair_word(ctx), random_fp(), $urandom_range(0, 9) == 0);
      end else if ($urandom_range(0, 9) == 0) begin
        store_valid = 1'b1;
        store.ctx   = CTX_W'($urandom_range(0, NumContexts - 1));
        store.dst   = make_opnd(SPACE_OUT, $urandom_range(0, 3));
        store.data  = random_fp();
      end

      // Flushes and new generations stay clear of a load-buffer read in flight.
      if (!lb_read_prev && !lb_read_now && !lb_read_next && $urandom_range(0, 99) == 0) begin
        ctx = $urandom_range(0, NumContexts - 1);
        if ($urandom_range(0, 1) == 0) begin
          flush_valid = 1'b1;
          flush_ctx   = CTX_W'(ctx);
        end else set_gen(ctx, gen_model[ctx] + 1'b1);
      end

      leg_lane_ready = $urandom_range(0, 2) != 0;
      lb_read_now_q = lb_read_now;
      step();
      if (n == reset_at) begin
        reset_mid_traffic();
        mul_blocked  = 1'b0;
        lin_blocked  = 1'b0;
        lb_read_next = 1'b0;
      end
    end
    leg_lane_ready = 1'b1;
    while (leg_presenting || leg_in_flight || mul_expect.size() != 0 || lin_expect.size() != 0
        || lines_busy()) begin
      if (leg_presenting) begin
        leg_issue_valid = 1'b1;
        leg_issue = leg_offer;
      end
      step();
    end
  endtask

  // MAIN
  initial begin
    string memh;
    fp_t   fixed_table[FixedConsts];

    if (!$value$plusargs("const_memh=%s", memh)) $fatal(1, "+const_memh= is required");
    $readmemh(memh, fixed_table);
    for (int index = 0; index < FixedConsts; index++) const_model[index] = fixed_table[index];

    for (int ctx = 0; ctx < MAX_CONTEXTS; ctx++) begin
      gen_model[ctx] = GEN_W'(ctx * 3);
      ctx_gen[ctx*GEN_W+:GEN_W] = GEN_W'(ctx * 3);
      for (int slot = 0; slot < LB_SLOTS; slot++) lb_set[ctx][slot] = 1'b0;
      for (int register = 0; register < NUM_REGS; register++) reg_locked[ctx][register] = 1'b0;
    end
    for (int page = 0; page < POOL_PAGES; page++) begin
      set_owner(page, 1'b1, page % NumContexts, gen_model[page%NumContexts]);
    end
    for (int producer = 0; producer < LB_PRODUCERS; producer++) begin
      producers[producer].active = 1'b0;
      producers[producer].stale_percent = 5;
      producer_granted_last[producer] = 1'b0;
    end
    both_valid_last = 1'b0;
    leg_lane_ready = 1'b1;
    leg_in_flight = 1'b0;
    leg_presenting = 1'b0;
    mul_second = 1'b0;
    lin_second = 1'b0;
    lb_wr_valid = '0;
    lb_wr = '0;
    clear_inputs();

    // No port takes a transfer in reset.
    lb_wr_valid = '1;
    repeat (3) @(posedge clk);
    #1;
    `TB_CHECK(
        !mul_valid && !lin_valid && !leg_valid && !leg_ready && lb_wr_ready == '0
              && lb_valid == '0 && idle == '1,
        "outputs in reset")
    lb_wr_valid = '0;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    engine_on = 1'b1;

    fill_registers();
    read_all_registers();
    fill_loaded_constants();
    read_all_constants();
    loaded_part_edges();
    if (Cfg.has_pairing) fill_pair_store();
    conflict_timing();
    write_read_turnaround();
    if (Cfg.has_pairing) pair_store_cases();
    if (Cfg.has_pairing) pool_owner_cases();
    load_buffer_cases();
    legendre_cases();
    random_traffic(20000, 12000);

    `TB_CHECK(leg_count > 40 && resets == 1, "Legendre requests and the reset were exercised")
    `TB_CHECK(stale_drops > 0 && fair_checks > 0, "stale writes and contention were exercised")
    `TB_CHECK(upper_const_reads[0] > 64 && upper_const_reads[1] > 64,
              "entries 128..191 were read on both ports")
    `TB_CHECK(!Cfg.has_pairing || (pool_stores > 0 && owner_drops > 0),
              "pool STOREs landed and were dropped for ownership")
    $display("multiply conflicts %0d, linear conflicts %0d, Legendre %0d, stale drops %0d",
             mul_conflicts, lin_conflicts, leg_count, stale_drops);
    $display("pool STOREs landed %0d, dropped for ownership %0d", pool_stores, owner_drops);
    $display("reads of entries 128..191: multiply port %0d, linear port %0d", upper_const_reads[0],
             upper_const_reads[1]);
    wait (ram_done);
    $display("RAM wrapper: %0d checks passed, %0d failed", ram_passed, ram_failed);
    passed += ram_passed;
    failed += ram_failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "operand store mismatches");
    $finish;
  end

  // WATCHDOG
  // The longest variant ends at about 247,000 time units, so a hang stops at ten times that.
  initial begin
    #2_500_000;
    $fatal(1, "watchdog");
  end

  `undef TB_CHECK

endmodule

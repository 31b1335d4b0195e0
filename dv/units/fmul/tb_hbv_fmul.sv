// Self-checking testbench of the field unit against generated vectors.
module tb_hbv_fmul;

  import hbv_pkg::*;

  localparam int MaxSlots = 16384;
  localparam int MaxSymbols = 256;
  localparam int SymbolBudget = 30000;
  localparam int ThroughputRuns = 2;  // 128 symbols, then every symbol of the vectors
  localparam int Watchdog = 100000;
  localparam int FlushCtx = 3;
  localparam int KeepCtx = 5;
  localparam int FlushRequests = 8;
  localparam int FlushFirst = 10;  // symbols 0 to 9 are directed values
  localparam int EdgeDropCtx = 9;
  localparam int EdgeKeepCtx = 10;
  localparam int EdgeSymbol = 2;  // p - 1, a non-residue
  localparam int PairFirst = 8;  // four times the next symbol, so both runs end together
  localparam int PairCtx = 12;

  // VECTOR LAYOUT
  typedef struct packed {
    logic        valid;
    hbv_mul_op_e op;
    logic        wr;
    logic [5:0]  dst;
    hbv_cond_e   cond;
    logic [2:0]  flag_dst;
    logic [3:0]  ctx;
    logic        a_reg;
    logic [5:0]  a_index;
    logic        b_reg;
    logic [5:0]  b_index;
    fp_t         a;
    fp_t         b;
  } mul_vector_t;

  typedef struct packed {
    logic [3:0] ctx;
    logic       wr;
    logic [5:0] dst;
    logic       flag_wr;
    logic [2:0] flag_dst;
    logic       flag_value;
    fp_t        data;
  } mul_expect_t;

  typedef struct packed {
    logic        valid;
    hbv_lin_op_e op;
    logic [3:0]  ctx;
    logic [3:0]  gen;
    hbv_space_e  dst_space;
    logic [11:0] dst_index;
    hbv_cond_e   cond;
    logic [2:0]  flag_dst;
    logic        flag_and;
    logic        sel;
    logic        sel_b;
    logic [3:0]  truth;
    logic        side_sign;
    logic        side_inf;
    logic        a_reg;
    logic [5:0]  a_index;
    logic        b_reg;
    logic [5:0]  b_index;
    fp_t         a;
    fp_t         b;
  } lin_vector_t;

  typedef struct packed {
    logic [3:0]  ctx;
    logic [3:0]  gen;
    logic        wr;
    logic        store;
    hbv_space_e  dst_space;
    logic [11:0] dst_index;
    logic        flag_wr;
    logic [2:0]  flag_dst;
    logic        flag_value;
    fp_t         data;
  } lin_expect_t;

  // DEVICE UNDER TEST
  logic                            clk;
  logic                            rst_n;
  logic                            mul_valid;
  hbv_mul_req_t                    mul_req;
  logic                            lin_valid;
  hbv_lin_req_t                    lin_req;
  logic                            leg_valid;
  hbv_leg_req_t                    leg_req;
  logic                            leg_ready;
  logic                            flush_valid;
  logic         [       CTX_W-1:0] flush_ctx;
  logic                            mul_wb_valid;
  hbv_wb_t                         mul_wb;
  logic                            lin_wb_valid;
  hbv_wb_t                         lin_wb;
  logic                            store_valid;
  hbv_store_t                      store;
  logic                            leg_rsp_valid;
  hbv_leg_rsp_t                    leg_rsp;
  logic                            leg_fail_valid;
  hbv_fail_t                       leg_fail;
  logic         [MAX_CONTEXTS-1:0] idle;

  hbv_fmul u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mul_valid_i     (mul_valid),
      .mul_req_i       (mul_req),
      .lin_valid_i     (lin_valid),
      .lin_req_i       (lin_req),
      .leg_valid_i     (leg_valid),
      .leg_req_i       (leg_req),
      .leg_ready_o     (leg_ready),
      .flush_valid_i   (flush_valid),
      .flush_ctx_i     (flush_ctx),
      .mul_wb_valid_o  (mul_wb_valid),
      .mul_wb_o        (mul_wb),
      .lin_wb_valid_o  (lin_wb_valid),
      .lin_wb_o        (lin_wb),
      .store_valid_o   (store_valid),
      .store_o         (store),
      .leg_rsp_valid_o (leg_rsp_valid),
      .leg_rsp_o       (leg_rsp),
      .leg_fail_valid_o(leg_fail_valid),
      .leg_fail_o      (leg_fail),
      .idle_o          (idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // VECTORS
  logic  [$bits(mul_vector_t)-1:0] mul_in  [  MaxSlots];
  logic  [$bits(mul_expect_t)-1:0] mul_exp [  MaxSlots];
  logic  [$bits(lin_vector_t)-1:0] lin_in  [  MaxSlots];
  logic  [$bits(lin_expect_t)-1:0] lin_exp [  MaxSlots];
  logic  [                  384:0] leg_in  [MaxSymbols];
  fp_t                             mul_regs[  NUM_REGS];
  fp_t                             lin_regs[  NUM_REGS];
  logic  [                   31:0] counts  [         5];
  string                           vectors;

  int mul_cycles, mul_slots, lin_cycles, lin_slots, symbols;

  // SCOREBOARD
  int passed = 0;
  int failed = 0;
  int cycle = 0;  // rising edges so far

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // MULTIPLY LANE
  int mul_next = 0;
  int mul_issued = 0;
  int mul_checked = 0;
  int mul_issue_cycle[$];
  int mul_cross_count = 0;

  task automatic check_mul();
    mul_expect_t expect_wb;
    int          issue;
    bit          control_ok;
    bit          flag_ok;
    string       message;
    if (!mul_wb_valid) return;
    if (mul_issue_cycle.size() == 0) begin
      check(0, "multiply write-back without a slot");
      return;
    end
    issue = mul_issue_cycle.pop_front();
    expect_wb = mul_exp[mul_checked];
    check(issue + MUL_LAT == cycle + 1, $sformatf("multiply slot %0d latency", mul_checked));
    check(mul_wb.data < P, $sformatf("multiply slot %0d result not below p", mul_checked));
    control_ok = mul_wb.ctx == expect_wb.ctx && mul_wb.wr == expect_wb.wr &&
        (!expect_wb.wr || mul_wb.dst == expect_wb.dst);
    flag_ok = mul_wb.flag_wr == expect_wb.flag_wr && (!expect_wb.flag_wr ||
        (mul_wb.flag_dst == expect_wb.flag_dst && mul_wb.flag_value == expect_wb.flag_value));
    message = $sformatf(
        "multiply slot %0d: got %h flag %b, expected %h flag %b",
        mul_checked,
        mul_wb.data,
        mul_wb.flag_value,
        expect_wb.data,
        expect_wb.flag_value
    );
    check(mul_wb.data == expect_wb.data && control_ok && flag_ok, message);
    if (mul_wb.wr) mul_regs[mul_wb.dst] = mul_wb.data;
    mul_checked++;
  endtask

  task automatic drive_mul();
    mul_vector_t vector;
    mul_valid = 1'b0;
    mul_req   = hbv_mul_req_t'({$urandom, $urandom, $urandom});
    if (mul_next >= mul_cycles) return;
    vector = mul_in[mul_next];
    mul_next++;
    if (!vector.valid) return;
    mul_valid        = 1'b1;
    mul_req.ctx      = vector.ctx;
    mul_req.op       = vector.op;
    mul_req.wr       = vector.wr;
    mul_req.dst      = vector.dst;
    mul_req.cond     = vector.cond;
    mul_req.flag_dst = vector.flag_dst;
    mul_req.a        = vector.a_reg ? mul_regs[vector.a_index] : vector.a;
    mul_req.b        = vector.b_reg ? mul_regs[vector.b_index] : vector.b;
    if (vector.op == MUL_FP2_CROSS) mul_cross_count++;
    mul_issue_cycle.push_back(cycle + 1);
    mul_issued++;
  endtask

  // LINEAR LANE
  int lin_next = 0;
  int lin_issued = 0;
  int lin_checked = 0;
  int lin_issue_cycle[$];
  int lin_flag_and_count = 0;

  task automatic check_lin();
    lin_expect_t expect_wb;
    int          issue;
    bit          control_ok;
    bit          flag_ok;
    bit          store_ok;
    string       message;
    if (store_valid && !lin_wb_valid) check(0, "store without a linear slot");
    if (!lin_wb_valid) return;
    if (lin_issue_cycle.size() == 0) begin
      check(0, "linear write-back without a slot");
      return;
    end
    issue = lin_issue_cycle.pop_front();
    expect_wb = lin_exp[lin_checked];
    check(issue + LIN_LAT == cycle + 1, $sformatf("linear slot %0d latency", lin_checked));
    check(lin_wb.data < P, $sformatf("linear slot %0d result not below p", lin_checked));
    control_ok = lin_wb.ctx == expect_wb.ctx && lin_wb.wr == expect_wb.wr &&
        (!expect_wb.wr || lin_wb.dst == expect_wb.dst_index[REG_W-1:0]);
    flag_ok = lin_wb.flag_wr == expect_wb.flag_wr && (!expect_wb.flag_wr ||
        (lin_wb.flag_dst == expect_wb.flag_dst && lin_wb.flag_value == expect_wb.flag_value));
    store_ok = store.ctx == expect_wb.ctx && store.gen == expect_wb.gen &&
        store.dst.space == expect_wb.dst_space && store.dst.index == expect_wb.dst_index &&
        store.data == expect_wb.data;
    message = $sformatf(
        "linear slot %0d: got %h flag %b, expected %h flag %b",
        lin_checked,
        lin_wb.data,
        lin_wb.flag_value,
        expect_wb.data,
        expect_wb.flag_value
    );
    check(lin_wb.data == expect_wb.data && control_ok && flag_ok, message);
    check(store_valid == expect_wb.store && (!expect_wb.store || store_ok), $sformatf(
          "linear slot %0d store", lin_checked));
    if (lin_wb.wr) lin_regs[lin_wb.dst] = lin_wb.data;
    lin_checked++;
  endtask

  task automatic drive_lin();
    lin_vector_t vector;
    lin_valid = 1'b0;
    lin_req   = hbv_lin_req_t'({$urandom, $urandom, $urandom, $urandom});
    if (lin_next >= lin_cycles) return;
    vector = lin_in[lin_next];
    lin_next++;
    if (!vector.valid) return;
    lin_valid         = 1'b1;
    lin_req.ctx       = vector.ctx;
    lin_req.gen       = vector.gen;
    lin_req.op        = vector.op;
    lin_req.dst.space = vector.dst_space;
    lin_req.dst.index = vector.dst_index;
    lin_req.cond      = vector.cond;
    lin_req.flag_dst  = vector.flag_dst;
    lin_req.flag_and  = vector.flag_and;
    lin_req.sel       = vector.sel;
    lin_req.sel_b     = vector.sel_b;
    lin_req.truth     = vector.truth;
    lin_req.side_sign = vector.side_sign;
    lin_req.side_inf  = vector.side_inf;
    lin_req.a         = vector.a_reg ? lin_regs[vector.a_index] : vector.a;
    lin_req.b         = vector.b_reg ? lin_regs[vector.b_index] : vector.b;
    if (vector.flag_and) lin_flag_and_count++;
    lin_issue_cycle.push_back(cycle + 1);
    lin_issued++;
  endtask

  // LEGENDRE LANE
  typedef enum {
    LEG_THROUGHPUT,
    LEG_FLUSH_FILL,
    LEG_FLUSH_WAIT,
    LEG_FLUSH_DRAIN,
    LEG_EDGE,
    LEG_PAIR,
    LEG_FINISHED
  } leg_phase_e;

  leg_phase_e leg_phase = LEG_THROUGHPUT;
  int         leg_next = 0;
  int         leg_answered = 0;
  int         leg_start = -1;
  int         leg_cycles = 0;
  int         leg_phase_cycle = 0;
  int         leg_kept = 0;
  int         leg_run = 0;
  int         leg_target = 0;  // symbols of the current throughput run
  bit         leg_seen                   [256];

  function automatic bit expected_residue(int index);
    return leg_in[index][384];
  endfunction

  task automatic check_leg();
    int tag;
    int index;
    bit expect_residue;
    bit fail_ok;
    check(!leg_fail_valid || leg_rsp_valid, "Legendre failure without a response");
    if (!leg_rsp_valid) return;
    tag = int'({leg_rsp.gen, leg_rsp.ctx});
    case (leg_phase)
      LEG_THROUGHPUT: begin
        index = tag;
        check(!leg_seen[tag], $sformatf("Legendre request %0d answered twice", index));
        leg_seen[tag] = 1'b1;
        leg_answered++;
      end
      LEG_EDGE: begin
        check(leg_rsp.ctx == CTX_W'(EdgeKeepCtx), "response of a dropped request");
        index = EdgeSymbol;
        leg_kept++;
      end
      LEG_PAIR: begin
        check(leg_rsp.ctx == CTX_W'(PairCtx), "response outside the pair");
        index = PairFirst + int'(leg_rsp.gen);
        leg_kept++;
      end
      default: begin
        check(leg_rsp.ctx == CTX_W'(KeepCtx), "response of a flushed context");
        index = FlushFirst + int'(leg_rsp.gen);
        leg_kept++;
      end
    endcase
    expect_residue = expected_residue(index);
    check(leg_rsp.residue == expect_residue, $sformatf("Legendre request %0d residue", index));
    fail_ok = leg_fail.ctx == leg_rsp.ctx && leg_fail.gen == leg_rsp.gen &&
        leg_fail.status == ST_NOT_ON_CURVE;
    check(leg_fail_valid == !expect_residue && (!leg_fail_valid || fail_ok), $sformatf(
          "Legendre request %0d failure report", index));
  endtask

  // Throughput: every symbol as soon as the lane takes it, first 128 and then 256 of them. Flush:
  // requests of two contexts fill the engines and the queue, then one context is flushed
  // mid-symbol.
  task automatic drive_leg();
    leg_valid   = 1'b0;
    leg_req     = hbv_leg_req_t'({$urandom, $urandom});
    flush_valid = 1'b0;
    flush_ctx   = CTX_W'($urandom);
    leg_phase_cycle++;
    case (leg_phase)
      LEG_THROUGHPUT: begin
        if (leg_target == 0) leg_target = (leg_run == 0 && symbols > 128) ? 128 : symbols;
        if (leg_next < leg_target && leg_ready && leg_phase_cycle > 2) begin
          leg_valid   = 1'b1;
          leg_req.ctx = CTX_W'(leg_next % 16);
          leg_req.gen = GEN_W'(leg_next / 16);
          leg_req.a   = leg_in[leg_next][383:0];
          if (leg_start < 0) leg_start = cycle + 1;
          leg_next++;
        end
        if (leg_answered == leg_target) begin
          leg_cycles = cycle - leg_start;
          $display("Legendre lane: %0d symbols in %0d cycles (budget %0d)", leg_target,
                   leg_cycles, SymbolBudget);
          check(leg_cycles <= SymbolBudget, $sformatf("Legendre throughput of %0d symbols",
                                                      leg_target));
          leg_run++;
          if (leg_run == ThroughputRuns) leg_phase = LEG_FLUSH_FILL;
          foreach (leg_seen[i]) leg_seen[i] = 1'b0;
          leg_next = 0;
          leg_answered = 0;
          leg_start = -1;
          leg_target = 0;
          leg_phase_cycle = 0;
        end
      end
      LEG_FLUSH_FILL: begin
        if (leg_phase_cycle == 2) check(&idle, "idle after the throughput run");
        if (leg_phase_cycle > 2 && leg_next < FlushRequests && leg_ready) begin
          leg_valid   = 1'b1;
          leg_req.ctx = CTX_W'(leg_next % 2 == 0 ? FlushCtx : KeepCtx);
          leg_req.gen = GEN_W'(leg_next);
          leg_req.a   = leg_in[FlushFirst+leg_next][383:0];
          leg_next++;
        end else if (leg_next == FlushRequests) begin
          check(!idle[FlushCtx] && !idle[KeepCtx], "busy contexts report work");
          leg_phase = LEG_FLUSH_WAIT;
          leg_phase_cycle = 0;
        end
      end
      LEG_FLUSH_WAIT: begin
        if (leg_phase_cycle == 50) begin
          flush_valid = 1'b1;
          flush_ctx   = CTX_W'(FlushCtx);
        end else if (leg_phase_cycle == 51) begin
          check(idle[FlushCtx], "flushed context idle the cycle after the flush");
          leg_phase = LEG_FLUSH_DRAIN;
          leg_phase_cycle = 0;
        end
      end
      LEG_FLUSH_DRAIN: begin
        if (leg_phase_cycle == 3000) begin
          check(leg_kept == FlushRequests / 2, $sformatf("%0d responses kept", leg_kept));
          check(&idle, "idle after the flush run");
          leg_phase = LEG_EDGE;
          leg_phase_cycle = 0;
          leg_kept = 0;
        end
      end
      // A request that meets the flush of its context is dropped, and the symbol of
      // another context right behind it is still answered.
      LEG_EDGE: begin
        if (leg_phase_cycle == 1) begin
          check(leg_ready, "Legendre lane ready when empty");
          leg_valid   = 1'b1;
          leg_req.ctx = CTX_W'(EdgeDropCtx);
          leg_req.gen = '0;
          leg_req.a   = '0;
          flush_valid = 1'b1;
          flush_ctx   = CTX_W'(EdgeDropCtx);
        end else if (leg_phase_cycle == 2) begin
          leg_valid   = 1'b1;
          leg_req.ctx = CTX_W'(EdgeKeepCtx);
          leg_req.gen = '0;
          leg_req.a   = leg_in[EdgeSymbol][383:0];
        end else if (leg_phase_cycle == 3) begin
          check(idle[EdgeDropCtx] && !idle[EdgeKeepCtx], "idle bits after a dropped request");
        end else if (leg_phase_cycle == 1500) begin
          check(leg_kept == 1, $sformatf("%0d responses after a dropped request", leg_kept));
          check(&idle, "idle after the dropped request");
          leg_phase = LEG_PAIR;
          leg_phase_cycle = 0;
          leg_kept = 0;
        end
      end
      // Two runs that end in the same cycle share the response port.
      LEG_PAIR: begin
        if (leg_phase_cycle == 1 || leg_phase_cycle == 2) begin
          check(leg_ready, "Legendre lane ready for the pair");
          leg_valid   = 1'b1;
          leg_req.ctx = CTX_W'(PairCtx);
          leg_req.gen = GEN_W'(leg_phase_cycle - 1);
          leg_req.a   = leg_in[PairFirst+leg_phase_cycle-1][383:0];
        end else if (leg_phase_cycle == 1500) begin
          check(leg_kept == 2, $sformatf("%0d responses to the pair", leg_kept));
          check(&idle, "idle after the pair");
          leg_phase = LEG_FINISHED;
        end
      end
      default: ;
    endcase
  endtask

  // MAIN LOOP
  // Outputs are taken on the falling edge, so a write-back reaches the register model
  // before the sources of the slot issued at the next rising edge are read.
  bit running = 0;

  always @(negedge clk) begin
    if (running) begin
      check_mul();
      check_lin();
      check_leg();
      drive_mul();
      drive_lin();
      drive_leg();
    end
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/fmul/vectors";
    $readmemh({vectors, "/counts.hex"}, counts);
    mul_cycles = int'(counts[0]);
    mul_slots  = int'(counts[1]);
    lin_cycles = int'(counts[2]);
    lin_slots  = int'(counts[3]);
    symbols    = int'(counts[4]);
    $readmemh({vectors, "/mul_in.hex"}, mul_in, 0, mul_cycles - 1);
    $readmemh({vectors, "/mul_exp.hex"}, mul_exp, 0, mul_slots - 1);
    $readmemh({vectors, "/mul_regs.hex"}, mul_regs);
    $readmemh({vectors, "/lin_in.hex"}, lin_in, 0, lin_cycles - 1);
    $readmemh({vectors, "/lin_exp.hex"}, lin_exp, 0, lin_slots - 1);
    $readmemh({vectors, "/lin_regs.hex"}, lin_regs);
    $readmemh({vectors, "/leg_in.hex"}, leg_in, 0, symbols - 1);

    rst_n       = 1'b0;
    mul_valid   = 1'b0;
    lin_valid   = 1'b0;
    leg_valid   = 1'b0;
    flush_valid = 1'b0;
    mul_req     = '0;
    lin_req     = '0;
    leg_req     = '0;
    flush_ctx   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(&idle, "idle after reset");
    running = 1;

    wait ((mul_checked == mul_slots && lin_checked == lin_slots &&
           leg_phase == LEG_FINISHED) || cycle > Watchdog);
    repeat (30) @(negedge clk);
    running = 0;
    check(cycle <= Watchdog, "watchdog");
    check(mul_issued == mul_slots && mul_checked == mul_slots, "every product written back");
    check(lin_issued == lin_slots && lin_checked == lin_slots, "every linear slot written back");
    $display(
        "multiply lane: %0d slots (%0d Fp2 multiplies), linear lane: %0d slots (%0d with flag_and)",
        mul_checked, mul_cross_count, lin_checked, lin_flag_and_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "field unit test failed");
    $finish;
  end

endmodule

// Ideal field engine for microcode tests: in-order macro-operations per context with exact arithmetic.
module tb_field_exec
  import hbv_pkg::*;
#(
    parameter int unsigned Ports      = 2,
    parameter int unsigned MinLatency = 2,
    parameter int unsigned MaxLatency = 40,
    parameter int unsigned StallPct   = 20   // percent of cycles a ready head waits anyway
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic          [                 Ports-1:0] mop_valid_i,
    input  hbv_mop_push_t                              mop_i        [Ports],
    output logic          [          MAX_CONTEXTS-1:0] mop_space_o,
    output logic          [MAX_CONTEXTS*NUM_FLAGS-1:0] flags_o,
    output logic          [          MAX_CONTEXTS-1:0] flag_busy_o,
    output logic          [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid_o,
    input  logic                                       flush_valid_i,
    input  logic          [                 CTX_W-1:0] flush_ctx_i
);

  // STATE
  fp_t                             regs          [MAX_CONTEXTS] [NUM_REGS];
  fp_t                             lb            [MAX_CONTEXTS] [LB_SLOTS];
  logic                            lb_valid      [MAX_CONTEXTS] [LB_SLOTS];
  logic                            lb_sign       [MAX_CONTEXTS] [LB_SLOTS];
  logic                            lb_inf        [MAX_CONTEXTS] [LB_SLOTS];
  fp_t                             out_words     [MAX_CONTEXTS] [      16];
  fp_t                             pair_store    [  PAIR_SLOTS] [PAIR_WORDS];  // physical slots
  logic            [NUM_FLAGS-1:0] flags         [MAX_CONTEXTS];
  fp_t                             const_table   [  NUM_CONSTS];

  hbv_mop_t                        queue         [MAX_CONTEXTS] [       $];
  longint unsigned                 due           [MAX_CONTEXTS] [       $];
  longint unsigned                 cycle;

  // barrier and statistics, read by the testbench
  int unsigned                     barriers      [MAX_CONTEXTS];
  logic                            barrier_fail  [MAX_CONTEXTS];
  hbv_status_e                     barrier_status[MAX_CONTEXTS];
  int unsigned                     products      [MAX_CONTEXTS];
  int unsigned                     linear        [MAX_CONTEXTS];
  int unsigned                     mops          [MAX_CONTEXTS];
  int unsigned                     symbols       [MAX_CONTEXTS];
  logic                            non_residue   [MAX_CONTEXTS];
  int unsigned                     full_cycles;
  int unsigned                     errors;

  // FIELD ARITHMETIC
  // Kept out of line, so that the compiler does not face one huge function.
  function automatic fp_t add_mod(fp_t a, fp_t b);
    /* verilator no_inline_task */
    logic [FP_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    if (sum >= {1'b0, P}) sum = sum - {1'b0, P};
    return sum[FP_W-1:0];
  endfunction

  function automatic fp_t sub_mod(fp_t a, fp_t b);
    /* verilator no_inline_task */
    return (a >= b) ? a - b : a + (P - b);
  endfunction

  function automatic fp_t neg_mod(fp_t a);
    return (a == '0) ? '0 : P - a;
  endfunction

  // Montgomery reduction of a full product, R = 2^384.
  function automatic fp_t mont(fp_t a, fp_t b);
    /* verilator no_inline_task */
    logic [2*FP_W-1:0] t;
    logic [2*FP_W-1:0] m;
    logic [2*FP_W+1:0] u;
    t = {{FP_W{1'b0}}, a} * {{FP_W{1'b0}}, b};
    m = {{FP_W{1'b0}}, t[FP_W-1:0]} * {{FP_W{1'b0}}, P_NEG_INV};
    m = {{FP_W{1'b0}}, m[FP_W-1:0]} * {{FP_W{1'b0}}, P};
    u = ({2'b00, t} + {2'b00, m}) >> FP_W;
    if (u >= {{(FP_W + 2) {1'b0}}, P}) u = u - {{(FP_W + 2) {1'b0}}, P};
    return u[FP_W-1:0];
  endfunction

  // Legendre symbol of a Montgomery value, by Euler's criterion in Montgomery form.
  function automatic logic is_residue(fp_t value);
    /* verilator no_inline_task */
    fp_t acc;
    fp_t exponent;
    acc = MONT_ONE;
    exponent = HALF_P;
    for (int k = FP_BITS - 1; k >= 0; k--) begin
      acc = mont(acc, acc);
      if (exponent[k]) acc = mont(acc, value);
    end
    return acc != P - MONT_ONE;
  endfunction

  // OPERANDS
  function automatic fp_t read_opnd(int unsigned ctx, hbv_opnd_t opnd, int unsigned half);
    int unsigned index;
    index = int'(opnd.index) + half;
    case (opnd.space)
      SPACE_REG: return regs[ctx][index];
      SPACE_CONST: return const_table[index];
      SPACE_LB: return lb[ctx][index];
      SPACE_PAIR: return pair_store[index/16][index%16];
      default: begin
        $display("ERROR read from operand space %0d", opnd.space);
        errors++;
        return '0;
      end
    endcase
  endfunction

  function automatic logic is_fp2(hbv_mop_e op);
    return hbv_mop_slots(op) != 2'd1 || op == MOP_FP2_MUL;
  endfunction

  function automatic logic writes_flag(hbv_mop_t mop);
    return mop.cond != COND_NONE || mop.op == MOP_FLAG;
  endfunction

  function automatic logic cond_true(hbv_cond_e cond, fp_t value, fp_t a, fp_t b);
    case (cond)
      COND_ZERO: return value == '0;
      COND_ODD:  return value[0];
      COND_HIGH: return value > HALF_P;
      COND_EQ:   return a == b;
      default:   return 1'b0;
    endcase
  endfunction

  // EXECUTION OF ONE MACRO-OPERATION
  task automatic execute(int unsigned ctx, hbv_mop_t mop);
    fp_t a[2];
    fp_t b[2];
    fp_t r[2];
    logic side[2];
    logic wr;
    logic two;
    logic sel;
    two = is_fp2(mop.op);
    wr  = 1'b1;
    for (int unsigned h = 0; h < 2; h++) begin
      a[h] = (h == 0 || two) ? read_opnd(ctx, mop.src_a, h) : '0;
      b[h] = '0;
    end
    if (mop.op inside {MOP_MUL, MOP_MUL_SD, MOP_MUL_DBL, MOP_FP2_MUL, MOP_FP2_MUL_FP, MOP_ADD,
                       MOP_SUB, MOP_SEL, MOP_FP2_ADD, MOP_FP2_SUB, MOP_FP2_SEL}) begin
      b[0] = read_opnd(ctx, mop.src_b, 0);
      if (two && mop.op != MOP_FP2_MUL_FP) b[1] = read_opnd(ctx, mop.src_b, 1);
    end
    sel = flags[ctx][mop.flag_a];
    r[0] = '0;
    r[1] = '0;
    side[0] = 1'b0;
    side[1] = 1'b0;
    case (mop.op)
      MOP_MUL: r[0] = mont(a[0], b[0]);
      MOP_MUL_SD: r[0] = mont(add_mod(a[0], b[0]), sub_mod(a[0], b[0]));
      MOP_MUL_DBL: r[0] = mont(add_mod(a[0], a[0]), b[0]);
      MOP_FP2_MUL: begin
        r[0] = sub_mod(mont(a[0], b[0]), mont(a[1], b[1]));
        r[1] = add_mod(mont(a[0], b[1]), mont(a[1], b[0]));
      end
      MOP_FP2_SQR: begin
        r[0] = mont(add_mod(a[0], a[1]), sub_mod(a[0], a[1]));
        r[1] = mont(add_mod(a[0], a[0]), a[1]);
      end
      MOP_FP2_MUL_FP: begin
        r[0] = mont(a[0], b[0]);
        r[1] = mont(a[1], b[0]);
      end
      MOP_ADD, MOP_FP2_ADD: for (int h = 0; h < 2; h++) r[h] = add_mod(a[h], b[h]);
      MOP_SUB, MOP_FP2_SUB: for (int h = 0; h < 2; h++) r[h] = sub_mod(a[h], b[h]);
      MOP_NEG, MOP_FP2_NEG: for (int h = 0; h < 2; h++) r[h] = neg_mod(a[h]);
      MOP_X2, MOP_FP2_X2: for (int h = 0; h < 2; h++) r[h] = add_mod(a[h], a[h]);
      MOP_X3, MOP_FP2_X3: begin
        for (int h = 0; h < 2; h++) r[h] = add_mod(add_mod(a[h], a[h]), a[h]);
      end
      MOP_X4, MOP_FP2_X4: begin
        for (int h = 0; h < 2; h++) r[h] = add_mod(add_mod(a[h], a[h]), add_mod(a[h], a[h]));
      end
      MOP_X8, MOP_FP2_X8: begin
        for (int h = 0; h < 2; h++) begin
          r[h] = add_mod(a[h], a[h]);
          r[h] = add_mod(r[h], r[h]);
          r[h] = add_mod(r[h], r[h]);
        end
      end
      MOP_SEL, MOP_FP2_SEL: for (int h = 0; h < 2; h++) r[h] = sel ? a[h] : b[h];
      MOP_MOV, MOP_FP2_MOV: for (int h = 0; h < 2; h++) r[h] = a[h];
      MOP_FP2_CONJ: begin
        r[0] = a[0];
        r[1] = neg_mod(a[1]);
      end
      MOP_FP2_MUL_XI: begin
        r[0] = sub_mod(a[0], a[1]);
        r[1] = add_mod(a[0], a[1]);
      end
      MOP_LOAD, MOP_FP2_LOAD: begin
        for (int unsigned h = 0; h < (two ? 2 : 1); h++) begin
          if (mop.src_a.space == SPACE_PAIR) begin
            side[h] = 1'b0;
            r[h] = a[h];
            continue;
          end
          if (!lb_valid[ctx][int'(mop.src_a.index)+h]) begin
            $display("ERROR context %0d loads invalid slot %0d", ctx, int'(mop.src_a.index) + h);
            errors++;
          end
          lb_valid[ctx][int'(mop.src_a.index)+h] = 1'b0;
          side[h] = (mop.cond == COND_SIGN) ? lb_sign[ctx][int'(mop.src_a.index)+h] :
              lb_inf[ctx][int'(mop.src_a.index)+h];
          r[h] = a[h];
        end
      end
      MOP_STORE, MOP_FP2_STORE: begin
        wr = 1'b0;
        if (!(mop.dst.space inside {SPACE_OUT, SPACE_PAIR})) begin
          $display("ERROR store to space %0d", mop.dst.space);
          errors++;
        end
        for (int unsigned h = 0; h < (two ? 2 : 1); h++) begin
          int unsigned index;
          index = int'(mop.dst.index) + h;
          if (mop.dst.space == SPACE_PAIR) begin
            if (index / 16 >= PAIR_SLOTS || index % 16 >= PAIR_WORDS) begin
              $display("ERROR store to pair word %0d:%0d", index / 16, index % 16);
              errors++;
            end else begin
              pair_store[index/16][index%16] = a[h];
            end
          end else begin
            out_words[ctx][index] = a[h];
          end
        end
      end
      MOP_FLAG: begin
        wr = 1'b0;
        flags[ctx][mop.flag_dst] = mop.truth[{flags[ctx][mop.flag_a], flags[ctx][mop.flag_b]}];
      end
      MOP_LEGENDRE: begin
        wr = 1'b0;
        symbols[ctx]++;
        if (!is_residue(a[0])) non_residue[ctx] = 1'b1;
      end
      MOP_DONE, MOP_FAIL: begin
        wr = 1'b0;
        barriers[ctx]++;
        barrier_fail[ctx]   = mop.op == MOP_FAIL;
        barrier_status[ctx] = mop.status;
      end
      default: begin
        $display("ERROR unsupported macro-operation %s", mop.op.name());
        errors++;
      end
    endcase

    // flag of the result, both halves for Fp2
    if (mop.cond != COND_NONE && mop.op != MOP_FLAG) begin
      logic value;
      if (mop.cond inside {COND_SIGN, COND_INF}) begin
        value = side[0] && (!two || side[1]);
      end else begin
        value = cond_true(mop.cond, r[0], a[0], b[0]);
        if (two) value = value && cond_true(mop.cond, r[1], a[1], b[1]);
      end
      flags[ctx][mop.flag_dst] = value;
    end

    if (wr) begin
      if (mop.dst.space != SPACE_REG) begin
        $display("ERROR write to operand space %0d", mop.dst.space);
        errors++;
      end
      regs[ctx][mop.dst.index] = r[0];
      if (two) regs[ctx][int'(mop.dst.index)+1] = r[1];
    end

    // issue slots
    mops[ctx]++;
    case (hbv_mop_lane(
        mop.op
    ))
      LANE_MUL: products[ctx] += (mop.op == MOP_FP2_MUL) ? 3 : (two ? 2 : 1);
      LANE_LIN: linear[ctx] += two ? 2 : 1;
      default:  ;
    endcase
  endtask

  // ENGINE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle = 0;
      errors = 0;
      full_cycles = 0;
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        queue[c].delete();
        due[c].delete();
        flags[c] = '0;
        barriers[c] = 0;
        barrier_fail[c] = 1'b0;
        barrier_status[c] = ST_OK;
      end
      mop_space_o <= '1;
      flag_busy_o <= '0;
    end else begin
      cycle++;

      // execute the heads
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (queue[c].size() != 0 && due[c][0] <= cycle && ($urandom % 100) >= StallPct) begin
          hbv_mop_t head;
          head = queue[c][0];
          if (!(head.op inside {MOP_LOAD, MOP_FP2_LOAD}) || head.src_a.space != SPACE_LB ||
              lb_valid[c][head.src_a.index]) begin
            void'(queue[c].pop_front());
            void'(due[c].pop_front());
            execute(c, head);
          end
        end
      end

      // pushes
      for (int unsigned port = 0; port < Ports; port++) begin
        if (mop_valid_i[port]) begin
          int unsigned c;
          c = int'(mop_i[port].ctx);
          if (!mop_space_o[c]) begin
            $display("ERROR push to context %0d without space", c);
            errors++;
          end
          queue[c].push_back(mop_i[port].mop);
          due[c].push_back(cycle + MinLatency + ($urandom % (MaxLatency - MinLatency + 1)));
        end
      end

      if (flush_valid_i) begin
        queue[flush_ctx_i].delete();
        due[flush_ctx_i].delete();
        flags[flush_ctx_i] = '0;
      end

      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (queue[c].size() >= MOP_QUEUE_DEPTH) full_cycles++;
      end
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        logic busy;
        busy = 1'b0;
        foreach (queue[c][k]) busy |= writes_flag(queue[c][k]);
        mop_space_o[c] <= queue[c].size() < MOP_QUEUE_DEPTH;
        flag_busy_o[c] <= busy;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      flags_o[c*NUM_FLAGS+:NUM_FLAGS] = flags[c];
      for (int unsigned s = 0; s < LB_SLOTS; s++) lb_valid_o[c*LB_SLOTS+s] = lb_valid[c][s];
    end
  end

  // TESTBENCH ACCESS
  task automatic write_lb(int unsigned ctx, int unsigned slot, fp_t value, logic sign,
                          logic infinity);
    lb[ctx][slot] = value;
    lb_sign[ctx][slot] = sign;
    lb_inf[ctx][slot] = infinity;
    lb_valid[ctx][slot] = 1'b1;
  endtask

  task automatic clear_context(int unsigned ctx);
    for (int unsigned s = 0; s < LB_SLOTS; s++) lb_valid[ctx][s] = 1'b0;
    for (int unsigned w = 0; w < 16; w++) out_words[ctx][w] = '0;
    products[ctx] = 0;
    linear[ctx] = 0;
    mops[ctx] = 0;
    symbols[ctx] = 0;
    non_residue[ctx] = 1'b0;
  endtask

endmodule

module tb_sched;
  import hbv_pkg::*;

  typedef logic [63:0] val_t;

  localparam int unsigned NumCtx = 16;
`ifdef SCHED_OLD_READ
  localparam bit WriteThrough = 1'b0;
`else
  localparam bit WriteThrough = 1'b1;
`endif
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ReadToLane = 1 + XPORT_RD_DATA;  // macro read to lane input
  // Product-to-dependent limit, raised by the transport registers on that path.
  localparam int unsigned TurnLimit = 28 + XPORT_RD_DATA + XPORT_WR;
  // A dependent read meets the product's bank write at the macros, or one cycle after it.
  localparam int unsigned Forward = WriteThrough ? ORF_FWD : 0;  // write-backs after the read
  localparam int unsigned TurnFp = MUL_WB_LAT - XPORT_RD_ADDR - Forward + (WriteThrough ? 0 : 1);
  localparam int unsigned TurnFp2 = TurnFp + 2;  // the last of three slots writes
  localparam int unsigned PairIndexSpace = 4096;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                                        mop_valid       [4];
  hbv_mop_push_t                               mop_push        [4];
  logic           [          MAX_CONTEXTS-1:0] mop_space;
  logic                                        mul_issue_valid;
  hbv_mul_issue_t                              mul_issue;
  logic                                        lin_issue_valid;
  hbv_lin_issue_t                              lin_issue;
  logic                                        leg_issue_valid;
  logic                                        leg_ready;
  hbv_leg_issue_t                              leg_issue;
  logic                                        mul_wb_valid;
  hbv_wb_t                                     mul_wb;
  logic                                        lin_wb_valid;
  hbv_wb_t                                     lin_wb;
  logic                                        leg_rsp_valid;
  hbv_leg_rsp_t                                leg_rsp;
  logic           [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;
  logic           [    MAX_CONTEXTS*GEN_W-1:0] ctx_gen;
  logic           [MAX_CONTEXTS*NUM_FLAGS-1:0] flags;
  logic           [          MAX_CONTEXTS-1:0] flag_busy;
  logic                                        barrier_valid;
  logic                                        barrier_ready;
  hbv_barrier_t                                barrier;
  logic                                        flush_valid;
  logic           [                 CTX_W-1:0] flush_ctx;
  logic           [          MAX_CONTEXTS-1:0] idle;
  logic                                        perf_mul;
  logic                                        perf_lin;

  hbv_sched #(
      .WriteThrough(WriteThrough)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .map_mop_valid_i  (mop_valid[0]),
      .map_mop_i        (mop_push[0]),
      .g2_mop_valid_i   (mop_valid[1]),
      .g2_mop_i         (mop_push[1]),
      .g1_mop_valid_i   (mop_valid[2]),
      .g1_mop_i         (mop_push[2]),
      .pair_mop_valid_i (mop_valid[3]),
      .pair_mop_i       (mop_push[3]),
      .mop_space_o      (mop_space),
      .mul_issue_valid_o(mul_issue_valid),
      .mul_issue_o      (mul_issue),
      .lin_issue_valid_o(lin_issue_valid),
      .lin_issue_o      (lin_issue),
      .leg_issue_valid_o(leg_issue_valid),
      .leg_ready_i      (leg_ready),
      .leg_issue_o      (leg_issue),
      .mul_wb_valid_i   (mul_wb_valid),
      .mul_wb_i         (mul_wb),
      .lin_wb_valid_i   (lin_wb_valid),
      .lin_wb_i         (lin_wb),
      .leg_rsp_valid_i  (leg_rsp_valid),
      .leg_rsp_i        (leg_rsp),
      .lb_valid_i       (lb_valid),
      .ctx_gen_i        (ctx_gen),
      .flags_o          (flags),
      .flag_busy_o      (flag_busy),
      .barrier_valid_o  (barrier_valid),
      .barrier_ready_i  (barrier_ready),
      .barrier_o        (barrier),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .idle_o           (idle),
      .perf_mul_issue_o (perf_mul),
      .perf_lin_issue_o (perf_lin)
  );

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // ABSTRACT FIELD ARITHMETIC
  // Values are 64-bit stand-ins for field elements. Products are hashes of their inputs, and
  // the linear operations are plain 64-bit arithmetic, so every wrong operand shows up.
  function automatic val_t mix(val_t x);
    val_t z;
    z = x + 64'h9e3779b97f4a7c15;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic val_t f_mul(hbv_mul_op_e op, val_t a, val_t b);
    case (op)
      MUL_SD:  return mix(a + 3 * b ^ 64'h51);
      MUL_DBL: return mix(5 * a + b + 64'h77);
      default: return mix(a ^ mix(b + 1));
    endcase
  endfunction

  function automatic val_t f_fp2_re(val_t a0, val_t b0, val_t a1, val_t b1);
    return mix(mix(a0) ^ mix(b0 + 7) ^ mix(a1 * 3) ^ mix(b1 + 11) ^ 64'h1234);
  endfunction

  function automatic val_t f_fp2_im(val_t a0, val_t b0, val_t a1, val_t b1);
    return mix(mix(a0 + 5) ^ mix(b0 * 9) ^ mix(a1 + 13) ^ mix(b1 * 17) ^ 64'h4321);
  endfunction

  function automatic val_t f_lin(hbv_lin_op_e op, val_t a, val_t b, logic sel);
    case (op)
      LIN_ADD: return a + b;
      LIN_SUB: return a - b;
      LIN_NEG: return -a;
      LIN_X2:  return a * 2;
      LIN_X3:  return a * 3;
      LIN_X4:  return a * 4;
      LIN_X8:  return a * 8;
      LIN_SEL: return sel ? a : b;
      default: return a;
    endcase
  endfunction

  function automatic logic f_cond(hbv_cond_e cond, val_t r, val_t a, val_t b, logic sign,
                                  logic infinity);
    case (cond)
      COND_ZERO: return !r[0];
      COND_ODD:  return r[1];
      COND_HIGH: return r[2];
      COND_EQ:   return !(a[3] ^ b[3]);
      COND_SIGN: return sign;
      COND_INF:  return infinity;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic val_t lb_value(int c, int s, int k);
    return mix({8'(c), 8'(s), 16'hb0f0, 32'(k)});
  endfunction

  function automatic logic lb_sign(int c, int s, int k);
    val_t h;
    h = mix(lb_value(c, s, k));
    return h[5];
  endfunction

  function automatic logic lb_inf(int c, int s, int k);
    val_t h;
    h = mix(lb_value(c, s, k));
    return h[9];
  endfunction

  // OPERAND STORE MODEL
  val_t       regs     [    NumCtx] [      NUM_REGS];
  val_t       consts   [NUM_CONSTS];
  val_t       pair_mem [    NumCtx] [PairIndexSpace];
  val_t       out_mem  [    NumCtx] [            16];
  logic       lb_full  [    NumCtx] [      LB_SLOTS];
  int         lb_loads [    NumCtx] [      LB_SLOTS];

  // REFERENCE EXECUTOR STATE
  val_t       ref_regs [    NumCtx] [      NUM_REGS];
  logic [7:0] ref_flags[    NumCtx];
  val_t       ref_pair [    NumCtx] [PairIndexSpace];
  val_t       ref_out  [    NumCtx] [            16];
  int         ref_loads[    NumCtx] [      LB_SLOTS];

  typedef struct {
    val_t        regs[NUM_REGS];
    logic [7:0]  flags;
    val_t        out[16];
    logic        fail;
    hbv_status_e status;
    int          legs;
  } snapshot_t;

  int        legs_pushed[NumCtx];
  int        legs_issued[NumCtx];

  snapshot_t snapshots  [NumCtx] [$];
  val_t      leg_expect [NumCtx] [$];

  function automatic val_t ref_read(int c, hbv_opnd_t o);
    case (o.space)
      SPACE_REG:   return ref_regs[c][o.index[REG_W-1:0]];
      SPACE_CONST: return consts[o.index[CONST_W-1:0]];
      SPACE_PAIR:  return ref_pair[c][o.index];
      default:     return '0;
    endcase
  endfunction

  function automatic hbv_opnd_t upper_word(hbv_opnd_t o);
    hbv_opnd_t r;
    r = o;
    r.index = o.index + 1;
    return r;
  endfunction

  function automatic hbv_lin_op_e lin_of(hbv_mop_e op);
    case (op)
      MOP_ADD, MOP_FP2_ADD: return LIN_ADD;
      MOP_SUB, MOP_FP2_SUB: return LIN_SUB;
      MOP_NEG, MOP_FP2_NEG: return LIN_NEG;
      MOP_X2, MOP_FP2_X2:   return LIN_X2;
      MOP_X3, MOP_FP2_X3:   return LIN_X3;
      MOP_X4, MOP_FP2_X4:   return LIN_X4;
      MOP_X8, MOP_FP2_X8:   return LIN_X8;
      MOP_SEL, MOP_FP2_SEL: return LIN_SEL;
      default:              return LIN_MOV;
    endcase
  endfunction

  // One macro-operation in program order, with every source read before any result is written.
  task automatic ref_exec(int c, hbv_mop_t m);
    val_t a0, a1, b0, b1, d0, d1;
    logic f0, f1, sel, sign0, infinity0, sign1, infinity1;
    logic fp2;
    int   s;
    fp2 = hbv_mop_slots(m.op) != 2'd1;
    a0 = ref_read(c, m.src_a);
    a1 = ref_read(c, upper_word(m.src_a));
    b0 = ref_read(c, m.src_b);
    b1 = ref_read(c, upper_word(m.src_b));
    sel = ref_flags[c][m.flag_a];
    sign0 = 0;
    infinity0 = 0;
    sign1 = 0;
    infinity1 = 0;
    case (m.op)
      MOP_MUL, MOP_MUL_SD, MOP_MUL_DBL: begin
        d0 = f_mul(m.op == MOP_MUL ? MUL_AB : (m.op == MOP_MUL_SD ? MUL_SD : MUL_DBL), a0, b0);
        ref_regs[c][m.dst.index[5:0]] = d0;
        if (m.cond != COND_NONE) ref_flags[c][m.flag_dst] = f_cond(m.cond, d0, a0, b0, 0, 0);
      end
      MOP_FP2_MUL, MOP_FP2_SQR, MOP_FP2_MUL_FP: begin
        if (m.op == MOP_FP2_MUL) begin
          d0 = f_fp2_re(a0, b0, a1, b1);
          d1 = f_fp2_im(a0, b0, a1, b1);
        end else if (m.op == MOP_FP2_SQR) begin
          d0 = f_mul(MUL_SD, a0, a1);
          d1 = f_mul(MUL_DBL, a0, a1);
        end else begin
          d0 = f_mul(MUL_AB, a0, b0);
          d1 = f_mul(MUL_AB, a1, b0);
        end
        ref_regs[c][m.dst.index[5:0]]   = d0;
        ref_regs[c][m.dst.index[5:0]+1] = d1;
        // The condition of an Fp2 product tests its second half.
        if (m.cond != COND_NONE) ref_flags[c][m.flag_dst] = f_cond(m.cond, d1, 0, 0, 0, 0);
      end
      MOP_LOAD, MOP_FP2_LOAD: begin
        if (m.src_a.space == SPACE_LB) begin
          s = m.src_a.index[3:0];
          d0 = lb_value(c, s, ref_loads[c][s]);
          sign0 = lb_sign(c, s, ref_loads[c][s]);
          infinity0 = lb_inf(c, s, ref_loads[c][s]);
          ref_loads[c][s]++;
          if (fp2) begin
            d1 = lb_value(c, s + 1, ref_loads[c][s+1]);
            sign1 = lb_sign(c, s + 1, ref_loads[c][s+1]);
            infinity1 = lb_inf(c, s + 1, ref_loads[c][s+1]);
            ref_loads[c][s+1]++;
          end
        end else begin
          d0 = a0;
          d1 = a1;
        end
        ref_regs[c][m.dst.index[5:0]] = d0;
        if (fp2) ref_regs[c][m.dst.index[5:0]+1] = d1;
        if (m.cond != COND_NONE) begin
          f0 = f_cond(m.cond, d0, d0, '0, sign0, infinity0);
          f1 = f_cond(m.cond, d1, d1, '0, sign1, infinity1);
          ref_flags[c][m.flag_dst] = fp2 ? (f0 && f1) : f0;
        end
      end
      MOP_STORE, MOP_FP2_STORE: begin
        if (m.dst.space == SPACE_OUT) begin
          ref_out[c][m.dst.index[3:0]] = a0;
          if (fp2) ref_out[c][m.dst.index[3:0]+1] = a1;
        end else begin
          ref_pair[c][m.dst.index] = a0;
          if (fp2) ref_pair[c][m.dst.index+1] = a1;
        end
        if (m.cond != COND_NONE) begin
          f0 = f_cond(m.cond, a0, a0, '0, 0, 0);
          f1 = f_cond(m.cond, a1, a1, '0, 0, 0);
          ref_flags[c][m.flag_dst] = fp2 ? (f0 && f1) : f0;
        end
      end
      MOP_FLAG: begin
        ref_flags[c][m.flag_dst] = m.truth[{ref_flags[c][m.flag_a], ref_flags[c][m.flag_b]}];
      end
      MOP_LEGENDRE: begin
        leg_expect[c].push_back(a0);
        legs_pushed[c]++;
      end
      MOP_DONE, MOP_FAIL: begin
        snapshot_t snap;
        snap.regs = ref_regs[c];
        snap.flags = ref_flags[c];
        snap.out = ref_out[c];
        snap.fail = (m.op == MOP_FAIL);
        snap.status = m.status;
        snap.legs = legs_pushed[c];
        snapshots[c].push_back(snap);
      end
      default: begin
        // linear lane, Fp and Fp2
        if (m.op == MOP_FP2_CONJ) begin
          d0 = a0;
          d1 = -a1;
          f0 = f_cond(m.cond, d0, a0, '0, 0, 0);
          f1 = f_cond(m.cond, d1, a1, '0, 0, 0);
        end else if (m.op == MOP_FP2_MUL_XI) begin
          d0 = a0 - a1;
          d1 = a0 + a1;
          f0 = f_cond(m.cond, d0, a0, a1, 0, 0);
          f1 = f_cond(m.cond, d1, a0, a1, 0, 0);
        end else begin
          if (!(m.op inside {MOP_ADD, MOP_SUB, MOP_SEL, MOP_FP2_ADD, MOP_FP2_SUB, MOP_FP2_SEL})) begin
            b0 = '0;
            b1 = '0;
          end
          d0 = f_lin(lin_of(m.op), a0, b0, sel);
          d1 = f_lin(lin_of(m.op), a1, b1, sel);
          f0 = f_cond(m.cond, d0, a0, b0, 0, 0);
          f1 = f_cond(m.cond, d1, a1, b1, 0, 0);
        end
        ref_regs[c][m.dst.index[5:0]] = d0;
        if (fp2) ref_regs[c][m.dst.index[5:0]+1] = d1;
        if (m.cond != COND_NONE) ref_flags[c][m.flag_dst] = fp2 ? (f0 && f1) : f0;
      end
    endcase
  endtask

  // PROGRAM GENERATION
  string              mode;
  longint             cycle = 0;
  int                 ops_target;
  int                 ops_made    [NumCtx];
  logic               finished    [NumCtx];
  longint             finish_cycle[NumCtx];
  logic               draining    [NumCtx];
  longint             flush_cycle [NumCtx];
  logic   [GEN_W-1:0] gen_of      [NumCtx];

  string              chain_kind;

  function automatic int target_of(int c);
    if (mode == "hold" && c == 0) return 1;
    if (mode == "turn" && c != 0) return 0;
    return ops_target;
  endfunction

  function automatic hbv_opnd_t reg_opnd(int index);
    hbv_opnd_t o;
    o.space = SPACE_REG;
    o.index = OPND_INDEX_W'(index);
    return o;
  endfunction

  function automatic hbv_opnd_t const_opnd(int index);
    hbv_opnd_t o;
    o.space = SPACE_CONST;
    o.index = OPND_INDEX_W'(index);
    return o;
  endfunction

  // Sources draw on a small register window so that dependencies and aliasing are common.
  function automatic hbv_opnd_t rand_src(logic pair);
    int r;
    if ($urandom_range(0, 5) == 0) begin
      r = $urandom_range(0, NUM_CONSTS - 1);
      return const_opnd(pair ? (r & ~1) : r);
    end
    r = $urandom_range(0, 19);
    return reg_opnd(pair ? (r & ~1) : r);
  endfunction

  function automatic hbv_opnd_t rand_dst(logic pair);
    int r;
    r = $urandom_range(0, 19);
    if ($urandom_range(0, 9) == 0) r = $urandom_range(0, 63);
    return reg_opnd(pair ? (r & ~1) : r);
  endfunction

  function automatic hbv_cond_e rand_cond(logic lin);
    int r;
    r = $urandom_range(0, 9);
    if (r < 6) return COND_NONE;
    if (r == 6) return COND_ZERO;
    if (r == 7) return COND_ODD;
    if (r == 8) return COND_HIGH;
    return lin ? COND_EQ : COND_ZERO;
  endfunction

  function automatic hbv_mop_t random_op(int c);
    hbv_mop_t m;
    int pick;
    hbv_mop_e ops_mul[6] = '{
        MOP_MUL,
        MOP_MUL_SD,
        MOP_MUL_DBL,
        MOP_FP2_MUL,
        MOP_FP2_SQR,
        MOP_FP2_MUL_FP
    };
    hbv_mop_e ops_lin[17] = '{
        MOP_ADD,
        MOP_SUB,
        MOP_NEG,
        MOP_X2,
        MOP_X3,
        MOP_X4,
        MOP_X8,
        MOP_SEL,
        MOP_MOV,
        MOP_FP2_ADD,
        MOP_FP2_SUB,
        MOP_FP2_NEG,
        MOP_FP2_X3,
        MOP_FP2_X8,
        MOP_FP2_SEL,
        MOP_FP2_CONJ,
        MOP_FP2_MUL_XI
    };
    logic fp2;
    m = '0;
    m.flag_dst = FLAG_W'($urandom_range(0, 7));
    m.flag_a = FLAG_W'($urandom_range(0, 7));
    m.flag_b = FLAG_W'($urandom_range(0, 7));
    m.truth = 4'($urandom_range(0, 15));
    pick = $urandom_range(0, 99);
    if (pick < 40) begin
      m.op = ops_mul[$urandom_range(0, 5)];
      fp2 = hbv_mop_slots(m.op) != 2'd1;
      m.src_a = rand_src(fp2);
      m.src_b = rand_src(m.op == MOP_FP2_MUL);
      m.dst = rand_dst(fp2);
      m.cond = rand_cond(0);
    end else if (pick < 75) begin
      m.op = ops_lin[$urandom_range(0, 16)];
      fp2 = hbv_mop_slots(m.op) != 2'd1;
      m.src_a = rand_src(fp2);
      m.src_b = rand_src(fp2);
      m.dst = rand_dst(fp2);
      m.cond = rand_cond(1);
    end else if (pick < 83) begin
      m.op  = $urandom_range(0, 2) == 0 ? MOP_FP2_LOAD : MOP_LOAD;
      fp2   = (m.op == MOP_FP2_LOAD);
      m.dst = rand_dst(fp2);
      if ($urandom_range(0, 2) != 0) begin
        m.src_a.space = SPACE_LB;
        m.src_a.index = OPND_INDEX_W'(fp2 ? 2 * $urandom_range(0, 7) : $urandom_range(0, 15));
        m.cond = $urandom_range(0, 2) == 0 ?
            COND_SIGN : ($urandom_range(0, 1) ? COND_INF : COND_NONE);
      end else begin
        m.src_a.space = SPACE_PAIR;
        m.src_a.index = OPND_INDEX_W'({
          8'(2 * c + $urandom_range(0, 1)), 4'($urandom_range(0, 10))
        });
      end
    end else if (pick < 90) begin
      m.op = $urandom_range(0, 2) == 0 ? MOP_FP2_STORE : MOP_STORE;
      fp2 = (m.op == MOP_FP2_STORE);
      m.src_a = rand_src(fp2);
      m.src_a.space = SPACE_REG;
      if ($urandom_range(0, 1) == 0) begin
        m.dst.space = SPACE_OUT;
        m.dst.index = OPND_INDEX_W'(fp2 ? 2 * $urandom_range(0, 1) : $urandom_range(0, 3));
      end else begin
        m.dst.space = SPACE_PAIR;
        m.dst.index = OPND_INDEX_W'({8'(2 * c + $urandom_range(0, 1)), 4'($urandom_range(0, 10))});
      end
    end else if (pick < 95) begin
      m.op = MOP_FLAG;
    end else if (pick < 98) begin
      m.op = MOP_LEGENDRE;
      m.src_a = reg_opnd($urandom_range(0, 19));
    end else begin
      m.op = $urandom_range(0, 1) ? MOP_DONE : MOP_FAIL;
      m.status = hbv_status_e'($urandom_range(0, 11));
    end
    return m;
  endfunction

  // Directed streams: dependent product chains, and products that fill one bank with writes.
  // In hold mode context 0 waits on that bank. With kind fp2 it runs an Fp2 addition into
  // r0/r1 while the products write bank 1, so only the upper half of the addition is blocked.
  function automatic hbv_mop_t directed_op(int c);
    hbv_mop_t m;
    m = '0;
    if (mode == "chain" || mode == "turn") begin
      if (mode == "turn" ? ops_made[c] < ops_target / 2 : chain_kind == "fp") begin
        m.op = MOP_MUL;
        m.src_a = reg_opnd(ops_made[c] % 2 == 0 ? 4 : 5);
        m.src_b = const_opnd(9);
        m.dst = reg_opnd(ops_made[c] % 2 == 0 ? 5 : 4);
      end else begin
        m.op = MOP_FP2_MUL;
        m.src_a = reg_opnd(ops_made[c] % 2 == 0 ? 8 : 10);
        m.src_b = const_opnd(12);
        m.dst = reg_opnd(ops_made[c] % 2 == 0 ? 10 : 8);
      end
    end else begin
      if (c == 0 && chain_kind == "fp2") begin
        m.op = MOP_FP2_ADD;
        m.src_a = reg_opnd(2);
        m.src_b = reg_opnd(4);
        m.dst = reg_opnd(0);
      end else if (c == 0) begin
        m.op = MOP_ADD;
        m.src_a = reg_opnd(1);
        m.src_b = reg_opnd(2);
        m.dst = reg_opnd(0);
      end else if (chain_kind == "fp2") begin
        m.op = MOP_MUL;
        m.src_a = const_opnd(3);
        m.src_b = reg_opnd(2);
        m.dst = reg_opnd(4 * (ops_made[c] % 16) + 1);
      end else begin
        m.op = MOP_MUL;
        m.src_a = const_opnd(3);
        m.src_b = reg_opnd(1);
        m.dst = reg_opnd(4 * (ops_made[c] % 16));
      end
    end
    return m;
  endfunction

  // LANE MODELS
  typedef struct {
    logic       lin;
    int         ctx;
    logic [3:0] op;
    logic       wr;
    int         dst;
    hbv_opnd_t  dst_opnd;
    logic [2:0] cond;
    logic [2:0] flag_dst;
    logic       flag_and;
    logic       sel;
    logic       sel_b;
    logic [3:0] truth;
    val_t       a;
    val_t       b;
    logic       sign;
    logic       infinity;
    hbv_opnd_t  src_b;
    logic       b_late;
    logic [GEN_W-1:0] gen;
  } slot_rec_t;

  typedef struct {
    logic      valid;
    hbv_wb_t   wb;
    logic      store;
    int        ctx;
    hbv_opnd_t dst;
    val_t      data;
    logic [GEN_W-1:0] gen;
  } event_t;

  event_t    mul_events         [longint];
  event_t    lin_events         [longint];
  slot_rec_t mul_late;
  slot_rec_t lin_late;
  logic      mul_late_valid = 0;
  logic      lin_late_valid = 0;
  hbv_opnd_t mul_late_src_a;
  hbv_opnd_t lin_late_src_a;
  val_t fp2_a0, fp2_b0, fp2_a1, fp2_b1;
  logic lin_prev_cond;

  typedef struct {
    longint           due;
    int               ctx;
    logic [GEN_W-1:0] gen;
  } leg_job_t;
  leg_job_t leg_jobs[$];

  function automatic logic issue_conflict(hbv_opnd_t a, hbv_opnd_t b, logic use_a, logic use_b);
    if (!use_a || !use_b || a.space != b.space) return 1'b0;
    if (a.space == SPACE_REG) return a.index[1:0] == b.index[1:0];
    return 1'b1;
  endfunction

  function automatic val_t model_read(int c, hbv_opnd_t o, inout logic sign, inout logic infinity);
    int s;
    case (o.space)
      SPACE_REG: return regs[c][o.index[REG_W-1:0]];
      SPACE_CONST: return consts[o.index[CONST_W-1:0]];
      SPACE_PAIR: return pair_mem[c][o.index];
      SPACE_LB: begin
        s = o.index[3:0];
        // A flush in the cycle of the issue drops the read on its way, and the lane gets zero.
        if (draining[c] && flush_cycle[c] >= cycle - XPORT_RD_ADDR) return '0;
        check(lb_full[c][s], $sformatf("LOAD of empty load-buffer slot %0d ctx %0d", s, c));
        sign = lb_sign(c, s, lb_loads[c][s]);
        infinity = lb_inf(c, s, lb_loads[c][s]);
        lb_full[c][s] = 0;
        lb_loads[c][s]++;
        return lb_value(c, s, lb_loads[c][s] - 1);
      end
      default: return '0;
    endcase
  endfunction

  task automatic schedule(logic lin, longint when, event_t ev);
    if (lin) begin
      check(!lin_events.exists(when), "two linear write-backs in one cycle");
      lin_events[when] = ev;
    end else begin
      check(!mul_events.exists(when), "two multiply write-backs in one cycle");
      mul_events[when] = ev;
    end
  endtask

  // The lane computes once both operands are read; b of a conflicting slot is read a cycle late.
  task automatic lane_compute(slot_rec_t s, longint input_cycle);
    event_t ev;
    val_t   r;
    logic   f;
    ev = '{default: '0};
    ev.wb.ctx = CTX_W'(s.ctx);
    ev.wb.dst = REG_W'(s.dst);
    ev.wb.flag_dst = s.flag_dst;
    if (!s.lin) begin
      case (hbv_mul_op_e'(s.op[2:0]))
        MUL_FP2_LO: begin
          fp2_a0 = s.a;
          fp2_b0 = s.b;
          return;
        end
        MUL_FP2_HI: begin
          fp2_a1 = s.a;
          fp2_b1 = s.b;
          r = f_fp2_re(fp2_a0, fp2_b0, fp2_a1, fp2_b1);
        end
        MUL_FP2_CROSS: r = f_fp2_im(fp2_a0, fp2_b0, fp2_a1, fp2_b1);
        default: r = f_mul(hbv_mul_op_e'(s.op[2:0]), s.a, s.b);
      endcase
      ev.valid = 1;
      ev.wb.wr = s.wr;
      ev.wb.data = FP_W'(r);
      ev.wb.flag_wr = (s.cond != COND_NONE);
      ev.wb.flag_value = f_cond(hbv_cond_e'(s.cond), r, s.a, s.b, 0, 0);
      schedule(0, input_cycle + MUL_LAT + XPORT_WR, ev);
    end else begin
      r = f_lin(hbv_lin_op_e'(s.op), s.a, s.b, s.sel);
      f = f_cond(hbv_cond_e'(s.cond), r, s.a, s.b, s.sign, s.infinity);
      if (s.flag_and) f = f && lin_prev_cond;
      lin_prev_cond = f;
      if (hbv_lin_op_e'(s.op) == LIN_FLAG) begin
        f = s.truth[{s.sel, s.sel_b}];
        ev.wb.flag_wr = 1;
      end else begin
        ev.wb.flag_wr = (s.cond != COND_NONE);
      end
      ev.wb.flag_value = f;
      ev.wb.data = FP_W'(r);
      if (hbv_lin_op_e'(s.op) == LIN_STORE) begin
        ev.store = 1;
        ev.ctx   = s.ctx;
        ev.dst   = s.dst_opnd;
        ev.data  = s.a;
        ev.gen   = s.gen;
      end else begin
        ev.wb.wr = (hbv_lin_op_e'(s.op) != LIN_FLAG);
      end
      ev.valid = ev.wb.wr || ev.wb.flag_wr;
      if (ev.valid || ev.store) schedule(1, input_cycle + LIN_LAT + XPORT_WR, ev);
    end
  endtask

  // ISSUE CHECKS AND OPERAND READS
  longint last_conflict_mul = -10;
  longint last_conflict_lin = -10;
  int     mul_issues = 0;
  int     pair_issue_ctx = -1;  // context of this cycle's pair-store issue
  longint window_start = 0;
  int     window_issues = 0;
  longint first_issue             [NumCtx][$];
  longint push_cycle_add = -1;
  longint issue_cycle_add = -1;

  // The operand store reads XPORT_RD_ADDR cycles after the issue, so the model reads the issues
  // of that many cycles ago.
  typedef struct {
    logic           mul_valid;
    hbv_mul_issue_t mul;
    logic           lin_valid;
    hbv_lin_issue_t lin;
  } issue_rec_t;
  issue_rec_t issue_line[$];

  // A register source takes the write-backs of Forward cycles after its read, so the model
  // settles its word then and only then computes the slot.
  typedef struct {
    slot_rec_t s;
    hbv_opnd_t src_a;
    hbv_opnd_t src_b;
    logic      use_a;
    logic      use_b;
    longint    a_due;
    longint    b_due;
    longint    input_cycle;
  } settle_rec_t;
  settle_rec_t settling[$];

  task automatic settle(slot_rec_t s, hbv_opnd_t src_a, hbv_opnd_t src_b, logic use_a,
                        logic use_b, longint a_due, longint b_due, longint input_cycle);
    settling.push_back('{s, src_a, src_b, use_a, use_b, a_due, b_due, input_cycle});
  endtask

  task automatic settle_reads();
    foreach (settling[k]) begin
      if (settling[k].use_a && settling[k].src_a.space == SPACE_REG && settling[k].a_due == cycle)
        settling[k].s.a = regs[settling[k].s.ctx][settling[k].src_a.index[REG_W-1:0]];
      if (settling[k].use_b && settling[k].src_b.space == SPACE_REG && settling[k].b_due == cycle)
        settling[k].s.b = regs[settling[k].s.ctx][settling[k].src_b.index[REG_W-1:0]];
    end
    while (settling.size() != 0 && settling[0].a_due <= cycle && settling[0].b_due <= cycle) begin
      settle_rec_t r;
      r = settling.pop_front();
      lane_compute(r.s, r.input_cycle);
    end
  endtask

  task automatic read_issues();
    issue_rec_t     seen;
    logic           mul_read_valid;
    hbv_mul_issue_t mul_read;
    logic           lin_read_valid;
    hbv_lin_issue_t lin_read;
    longint         issued;
    slot_rec_t s;
    logic      sign;
    logic      infinity;
    logic      conflict;
    int        c;

    issue_line.push_back('{mul_issue_valid, mul_issue, lin_issue_valid, lin_issue});
    seen = '{default: '0};
    if (issue_line.size() > XPORT_RD_ADDR) seen = issue_line.pop_front();
    mul_read_valid = seen.mul_valid;
    mul_read = seen.mul;
    lin_read_valid = seen.lin_valid;
    lin_read = seen.lin;
    issued = cycle - XPORT_RD_ADDR;

    if (mul_late_valid) begin
      mul_late.b = model_read(mul_late.ctx, mul_late.src_b, sign, infinity);
      settle(mul_late, mul_late_src_a, mul_late.src_b, 1, 1, cycle - 1 + Forward, cycle + Forward,
             cycle + ReadToLane);
      mul_late_valid = 0;
    end
    if (lin_late_valid) begin
      lin_late.b = model_read(lin_late.ctx, lin_late.src_b, sign, infinity);
      settle(lin_late, lin_late_src_a, lin_late.src_b, 1, 1, cycle - 1 + Forward, cycle + Forward,
             cycle + ReadToLane);
      lin_late_valid = 0;
    end

    if (mul_read_valid) begin
      c = mul_read.ctx;
      mul_issues++;
      if (first_done < 0) window_issues++;
      check(last_conflict_mul != cycle - 1, "multiply slot issued in the cycle after a conflict");
      check(!draining[c] || issued <= flush_cycle[c] + 6, "multiply issue long after a flush");
      if (mul_read.op inside {MUL_AB, MUL_SD, MUL_DBL, MUL_FP2_LO})
        first_issue[c].push_back(issued);
      s = '{default: '0};
      s.ctx = c;
      s.op = 4'(mul_read.op);
      s.wr = mul_read.wr;
      s.dst = mul_read.dst;
      s.cond = mul_read.cond;
      s.flag_dst = mul_read.flag_dst;
      conflict = (mul_read.op != MUL_FP2_CROSS) &&
          issue_conflict(mul_read.src_a, mul_read.src_b, 1, 1);
      if (mul_read.op != MUL_FP2_CROSS) s.a = model_read(c, mul_read.src_a, sign, infinity);
      if (conflict) begin
        last_conflict_mul = cycle;
        s.src_b = mul_read.src_b;
        mul_late = s;
        mul_late_src_a = mul_read.src_a;
        mul_late_valid = 1;
      end else begin
        if (mul_read.op != MUL_FP2_CROSS) s.b = model_read(c, mul_read.src_b, sign, infinity);
        settle(s, mul_read.src_a, mul_read.src_b, mul_read.op != MUL_FP2_CROSS,
               mul_read.op != MUL_FP2_CROSS, cycle + Forward, cycle + Forward, cycle + ReadToLane);
      end
    end

    // Flushes are aimed at the cycle of the pair-store issue itself, not of its read.
    pair_issue_ctx = -1;
    if (lin_issue_valid && ((lin_issue.op == LIN_LOAD && lin_issue.src_a.space == SPACE_PAIR)
        || (lin_issue.op == LIN_STORE && lin_issue.dst.space == SPACE_PAIR)))
      pair_issue_ctx = lin_issue.ctx;
    if (lin_read_valid) begin
      logic use_b;
      logic pair_read;
      logic pair_write;
      logic after_flush;
      hbv_lin_op_e op;
      c  = lin_read.ctx;
      op = lin_read.op;
      check(last_conflict_lin != cycle - 1, "linear slot issued in the cycle after a conflict");
      check(!draining[c] || issued <= flush_cycle[c] + 6, "linear issue long after a flush");
      if (mode == "hold" && c == 0 && issue_cycle_add < 0) issue_cycle_add = issued;
      s = '{default: '0};
      s.lin = 1;
      s.ctx = c;
      s.op = 4'(op);
      s.dst = lin_read.dst.index[5:0];
      s.dst_opnd = lin_read.dst;
      s.cond = lin_read.cond;
      s.flag_dst = lin_read.flag_dst;
      s.flag_and = lin_read.flag_and;
      s.sel = lin_read.sel;
      s.sel_b = lin_read.sel_b;
      s.truth = lin_read.truth;
      s.gen = lin_read.gen;
      // Issues are seen XPORT_RD_ADDR cycles late, so a flush counts only before the issue.
      after_flush = draining[c] && flush_cycle[c] < issued;
      pair_read = op == LIN_LOAD && lin_read.src_a.space == SPACE_PAIR;
      pair_write = op == LIN_STORE && lin_read.dst.space == SPACE_PAIR && lin_read.gen == gen_of[c];
      check(!(after_flush && pair_read), $sformatf("pair-store read of ctx %0d after its flush", c));
      check(!(after_flush && pair_write), $sformatf("pair-store write of ctx %0d after its flush", c));
      use_b = op inside {LIN_ADD, LIN_SUB, LIN_SEL};
      conflict = op != LIN_FLAG && issue_conflict(lin_read.src_a, lin_read.src_b, 1, use_b);
      sign = 0;
      infinity = 0;
      if (op != LIN_FLAG) s.a = model_read(c, lin_read.src_a, sign, infinity);
      s.sign = sign;
      s.infinity = infinity;
      if (conflict) begin
        last_conflict_lin = cycle;
        s.src_b = lin_read.src_b;
        lin_late = s;
        lin_late_src_a = lin_read.src_a;
        lin_late_valid = 1;
      end else begin
        if (use_b) s.b = model_read(c, lin_read.src_b, sign, infinity);
        settle(s, lin_read.src_a, lin_read.src_b, op != LIN_FLAG, use_b, cycle + Forward,
               cycle + Forward, cycle + ReadToLane);
      end
    end

    settle_reads();
  endtask

  // WRITE-BACKS OF THIS CYCLE
  task automatic drive_writebacks();
    event_t m;
    event_t l;
    m = '{default: '0};
    l = '{default: '0};
    if (mul_events.exists(cycle)) begin
      m = mul_events[cycle];
      mul_events.delete(cycle);
    end
    if (lin_events.exists(cycle)) begin
      l = lin_events[cycle];
      lin_events.delete(cycle);
    end
    check(!(m.valid && l.valid && m.wb.wr && l.wb.wr && m.wb.dst[1:0] == l.wb.dst[1:0]),
          "two register writes to one bank in a cycle");
    mul_wb_valid = m.valid;
    mul_wb = m.wb;
    lin_wb_valid = l.valid;
    lin_wb = l.wb;
    if (m.valid && m.wb.wr) regs[m.wb.ctx][m.wb.dst] = m.wb.data[63:0];
    if (l.valid && l.wb.wr) regs[l.wb.ctx][l.wb.dst] = l.wb.data[63:0];
    // As in the operand store, a pair-store STORE of an older generation is dropped.
    if (l.store) begin
      if (l.dst.space == SPACE_OUT) out_mem[l.ctx][l.dst.index[3:0]] = l.data;
      else if (l.gen == gen_of[l.ctx]) pair_mem[l.ctx][l.dst.index] = l.data;
    end
  endtask

  // BARRIER, LEGENDRE AND FLAG CHECKS
  task automatic compare_state(int c, snapshot_t snap, string where);
    int bad;
    bad = 0;
    for (int r = 0; r < NUM_REGS; r++)
      if (regs[c][r] !== snap.regs[r]) begin
        bad++;
        if ($test$plusargs("trace"))
          $display("  r%0d is %h, expected %h", r, regs[c][r], snap.regs[r]);
      end
    check(bad == 0, $sformatf("%s: ctx %0d has %0d wrong registers", where, c, bad));
    check(flags[c*NUM_FLAGS+:NUM_FLAGS] == snap.flags, $sformatf(
          "%s: ctx %0d flags %b, expected %b", where, c, flags[c*NUM_FLAGS+:NUM_FLAGS], snap.flags
          ));
    bad = 0;
    for (int r = 0; r < 16; r++) if (out_mem[c][r] !== snap.out[r]) bad++;
    check(bad == 0, $sformatf("%s: ctx %0d has %0d wrong result words", where, c, bad));
  endtask

  task automatic handle_barrier();
    int c;
    snapshot_t snap;
    barrier_ready = ($urandom_range(0, 3) != 0);
    if (!(barrier_valid && barrier_ready)) return;
    c = barrier.ctx;
    check(!draining[c], $sformatf("barrier of ctx %0d after its flush", c));
    if (draining[c]) return;
    if (snapshots[c].size() == 0) begin
      check(0, $sformatf("unexpected barrier of ctx %0d", c));
      return;
    end
    snap = snapshots[c].pop_front();
    check(barrier.fail == snap.fail && (!snap.fail || barrier.status == snap.status), $sformatf(
          "barrier kind of ctx %0d", c));
    check(legs_issued[c] == snap.legs, $sformatf("barrier of ctx %0d before its Legendre issue", c
          ));
    foreach (leg_jobs[i])
      check(leg_jobs[i].ctx != c, $sformatf("barrier of ctx %0d with a Legendre result pending", c
            ));
    compare_state(c, snap, "barrier");
    if (snapshots[c].size() == 0 && ops_made[c] > target_of(c)) begin
      finished[c] = 1;
      finish_cycle[c] = cycle;
    end
  endtask

  // The operand store takes a Legendre issue and reads its operand up to a few cycles later,
  // holding leg_ready low until the read.
  logic      leg_fetch_busy = 0;
  longint    leg_fetch_due;
  int        leg_fetch_ctx;
  hbv_opnd_t leg_fetch_src;

  task automatic leg_fetch(int c, hbv_opnd_t src);
    val_t a;
    logic sign, infinity;
    a = model_read(c, src, sign, infinity);
    if (draining[c]) return;
    if (leg_expect[c].size() == 0) check(0, "unexpected Legendre issue");
    else check(leg_expect[c].pop_front() == a, $sformatf("Legendre operand of ctx %0d", c));
    legs_issued[c]++;
    leg_jobs.push_back('{due: cycle + $urandom_range(5, 60), ctx: c, gen: gen_of[c]});
  endtask

  task automatic handle_legendre();
    int c;
    if (leg_fetch_busy) begin
      leg_ready = 0;
      if (leg_fetch_due == cycle) begin
        leg_fetch(leg_fetch_ctx, leg_fetch_src);
        leg_fetch_busy = 0;
      end
    end else begin
      leg_ready = ($urandom_range(0, 2) != 0);
      if (leg_issue_valid && leg_ready) begin
        c = leg_issue.ctx;
        check(!draining[c] || cycle <= flush_cycle[c], "Legendre issue after a flush");
        leg_fetch_ctx = c;
        leg_fetch_src = leg_issue.src_a;
        leg_fetch_due = cycle + XPORT_RD_ADDR + $urandom_range(0, 4);
        if (leg_fetch_due == cycle) leg_fetch(c, leg_issue.src_a);
        else leg_fetch_busy = 1;
      end
    end
  endtask

  task automatic leg_respond();
    leg_rsp_valid = 0;
    leg_rsp = '0;
    foreach (leg_jobs[i]) begin
      if (leg_jobs[i].due <= cycle) begin
        leg_rsp_valid = 1;
        leg_rsp.ctx = CTX_W'(leg_jobs[i].ctx);
        leg_rsp.gen = leg_jobs[i].gen;
        leg_rsp.residue = 1;
        leg_jobs.delete(i);
        break;
      end
    end
  endtask

  task automatic check_flags();
    for (int c = 0; c < NumCtx; c++) begin
      if (!flag_busy[c] && !draining[c] && rst_n)
        check(flags[c*NUM_FLAGS+:NUM_FLAGS] == ref_flags[c], $sformatf(
              "ctx %0d flags %b with no writer pending, expected %b",
              c,
              flags[c*NUM_FLAGS+:NUM_FLAGS],
              ref_flags[c]
              ));
    end
  endtask

  // IDLE REPORTS
  // A context that was never pushed to holds nothing. Once its last barrier is taken, idle_o
  // is allowed two cycles to rise, one for the pop and one for the output register.
  task automatic check_idle();
    for (int c = 0; c < NumCtx; c++) begin
      if (draining[c]) continue;
      if (ops_made[c] == 0 || (finished[c] && cycle > finish_cycle[c] + 2))
        check(idle[c], $sformatf("ctx %0d not idle with nothing queued or in flight", c));
    end
  endtask

  // PUSHES, LOAD-BUFFER FILLS AND FLUSHES
  int flush_period;
  int pair_flush_period;

  task automatic trace_cycle();
    if (!$test$plusargs("trace")) return;
    if (mul_issue_valid)
      $display(
          "%0d MUL ctx %0d op %0d wr %0d dst %0d a %0d/%0d b %0d/%0d",
          cycle,
          mul_issue.ctx,
          mul_issue.op,
          mul_issue.wr,
          mul_issue.dst,
          mul_issue.src_a.space,
          mul_issue.src_a.index,
          mul_issue.src_b.space,
          mul_issue.src_b.index
      );
    if (lin_issue_valid)
      $display(
          "%0d LIN ctx %0d op %0d dst %0d/%0d a %0d/%0d b %0d/%0d cond %0d",
          cycle,
          lin_issue.ctx,
          lin_issue.op,
          lin_issue.dst.space,
          lin_issue.dst.index,
          lin_issue.src_a.space,
          lin_issue.src_a.index,
          lin_issue.src_b.space,
          lin_issue.src_b.index,
          lin_issue.cond
      );
  endtask

  task automatic trace_push(int c, hbv_mop_t m);
    if ($test$plusargs("trace"))
      $display(
          "%0d PUSH ctx %0d op %h dst %0d/%0d a %0d/%0d b %0d/%0d cond %0d fa %0d fb %0d fd %0d",
          cycle,
          c,
          m.op,
          m.dst.space,
          m.dst.index,
          m.src_a.space,
          m.src_a.index,
          m.src_b.space,
          m.src_b.index,
          m.cond,
          m.flag_a,
          m.flag_b,
          m.flag_dst
      );
  endtask

  task automatic drive_pushes();
    hbv_mop_t m;
    int       c;
    int       start;
    for (int p = 0; p < 4; p++) begin
      mop_valid[p] = 0;
      mop_push[p]  = '0;
      if ($urandom_range(0, 3) == 0 && mode == "random") continue;
      start = $urandom_range(0, 3);
      for (int i = 0; i < NumCtx / 4; i++) begin
        c = 4 * ((start + i) % 4) + p;
        if (!mop_space[c] || draining[c] || ops_made[c] > target_of(c)) continue;
        if (mode == "hold" && c == 0 && cycle < 300) continue;
        if (mode == "turn" && c != 0) continue;
        if (ops_made[c] == target_of(c)) begin
          m = '0;
          m.op = MOP_DONE;
        end else if (mode == "random") begin
          m = random_op(c);
        end else begin
          m = directed_op(c);
        end
        if (mode == "hold" && c == 0 && m.op inside {MOP_ADD, MOP_FP2_ADD}) push_cycle_add = cycle;
        ops_made[c]++;
        trace_push(c, m);
        ref_exec(c, m);
        mop_valid[p] = 1;
        mop_push[p].ctx = CTX_W'(c);
        mop_push[p].mop = m;
        break;
      end
    end
  endtask

  task automatic fill_load_buffer();
    for (int c = 0; c < NumCtx; c++) begin
      for (int s = 0; s < LB_SLOTS; s++) begin
        // A producer writes a slot only after its valid bit has been seen low.
        if (!lb_full[c][s] && !lb_valid[c*LB_SLOTS+s] && $urandom_range(0, 7) == 0) begin
          lb_full[c][s] = 1;
        end
        lb_valid[c*LB_SLOTS+s] = lb_full[c][s];
      end
    end
  endtask

  task automatic drive_flush();
    int c;
    logic aimed;
    flush_valid = 0;
    flush_ctx   = '0;
    aimed = mode == "random" && pair_flush_period != 0 && pair_issue_ctx >= 0
        && $urandom_range(0, pair_flush_period - 1) == 0;
    if (aimed || (mode == "random" && flush_period != 0
                  && $urandom_range(0, flush_period - 1) == 0)) begin
      c = aimed ? pair_issue_ctx : $urandom_range(0, NumCtx - 1);
      if (!draining[c] && !finished[c] && ops_made[c] > 0 && ops_made[c] < target_of(c)) begin
        flush_valid = 1;
        flush_ctx = CTX_W'(c);
        draining[c] = 1;
        // The load buffer clears every slot of the context with the flush.
        for (int s = 0; s < LB_SLOTS; s++) begin
          lb_full[c][s] = 0;
          lb_valid[c*LB_SLOTS+s] = 0;
        end
        flush_cycle[c] = cycle;
        snapshots[c].delete();
        leg_expect[c].delete();
        legs_pushed[c] = 0;
        legs_issued[c] = 0;
        for (int i = leg_jobs.size() - 1; i >= 0; i--) if (leg_jobs[i].ctx == c) leg_jobs.delete(i);
      end
    end
    // A flushed context restarts from the state its in-flight work left behind.
    for (int k = 0; k < NumCtx; k++) begin
      if (draining[k] && cycle > flush_cycle[k] + 3 && idle[k]) begin
        ref_regs[k] = regs[k];
        ref_flags[k] = flags[k*NUM_FLAGS+:NUM_FLAGS];
        ref_out[k] = out_mem[k];
        ref_pair[k] = pair_mem[k];
        ref_loads[k] = lb_loads[k];
        draining[k] = 0;
        gen_of[k] = gen_of[k] + 1'b1;
        ctx_gen[k*GEN_W+:GEN_W] = gen_of[k];
      end
    end
  endtask

  // MAIN LOOP
  int unsigned seed;
  int          max_cycles;
  longint      first_done;

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("ops=%d", ops_target)) ops_target = 400;
    if (!$value$plusargs("flush=%d", flush_period)) flush_period = 1500;
    if (!$value$plusargs("flush_pair=%d", pair_flush_period)) pair_flush_period = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("kind=%s", chain_kind)) chain_kind = "fp";
    void'($urandom(seed));
    max_cycles = 30_000;  // about twice the longest run of make test (chain-fp2, 14,438 cycles)
    for (int c = 0; c < NumCtx; c++) begin
      ops_made[c] = 0;
      finished[c] = 0;
      finish_cycle[c] = 0;
      draining[c] = 0;
      flush_cycle[c] = 0;
      gen_of[c] = '0;
      ref_flags[c] = '0;
      legs_pushed[c] = 0;
      legs_issued[c] = 0;
      for (int r = 0; r < NUM_REGS; r++) begin
        regs[c][r] = mix(64'(c * 64 + r));
        ref_regs[c][r] = regs[c][r];
      end
      for (int r = 0; r < 16; r++) begin
        out_mem[c][r] = '0;
        ref_out[c][r] = '0;
      end
      for (int r = 0; r < PairIndexSpace; r++) begin
        pair_mem[c][r] = mix(64'(r) ^ 64'hfeed);
        ref_pair[c][r] = pair_mem[c][r];
      end
      for (int s = 0; s < LB_SLOTS; s++) begin
        lb_full[c][s]   = 0;
        lb_loads[c][s]  = 0;
        ref_loads[c][s] = 0;
      end
    end
    for (int k = 0; k < NUM_CONSTS; k++) consts[k] = mix(64'(k) ^ 64'hc0de);
    for (int p = 0; p < 4; p++) begin
      mop_valid[p] = 0;
      mop_push[p]  = '0;
    end
    leg_ready = 0;
    barrier_ready = 0;
    mul_wb_valid = 0;
    mul_wb = '0;
    lin_wb_valid = 0;
    lin_wb = '0;
    leg_rsp_valid = 0;
    leg_rsp = '0;
    lb_valid = '0;
    ctx_gen = '0;
    flush_valid = 0;
    flush_ctx = '0;
    if (mode == "turn") ops_target = 40;
    first_done = -1;

    repeat (3) @(negedge clk);
    rst_n = 1;
    check(idle == '1, $sformatf("idle %h right after reset, expected every context idle", idle));

    forever begin
      @(negedge clk);
      cycle++;
      trace_cycle();
      check_flags();
      check_idle();
      // Reads see the write-backs of their own cycle only with a write-through operand store.
      if (WriteThrough) drive_writebacks();
      read_issues();
      handle_legendre();
      if (!WriteThrough) drive_writebacks();
      leg_respond();
      handle_barrier();
      fill_load_buffer();
      drive_pushes();
      drive_flush();
      if (cycle == 400) begin
        window_start  = cycle;
        window_issues = 0;
      end
      if (first_done < 0)
        for (int c = 0; c < NumCtx; c++)
        if (finished[c] && !(mode == "hold" && c == 0)) first_done = cycle;
      if (all_finished() || cycle > max_cycles) break;
    end
    finish_test();
  end

  function automatic bit all_finished();
    for (int c = 0; c < NumCtx; c++) begin
      if (mode == "turn" && c != 0) continue;
      if (!finished[c] || !idle[c]) return 0;
    end
    return 1;
  endfunction

  task automatic finish_test();
    snapshot_t snap;
    longint turn_min;
    longint turn_max;
    check(cycle <= max_cycles, "watchdog: streams did not finish");
    for (int c = 0; c < NumCtx; c++)
      if (!idle[c])
        $display(
            "stuck ctx %0d head op %h src_a %0d/%0d src_b %0d/%0d dst %0d/%0d cond %0d flags a %0d b %0d d %0d busy %h inflight %h lb %h consumed %h legs %0d rmul %0d rlin %0d dep %0d rleg %0d rbar %0d quiet %0d hv %0d",
            c,
            u_dut.head[c].op,
            u_dut.head[c].src_a.space,
            u_dut.head[c].src_a.index,
            u_dut.head[c].src_b.space,
            u_dut.head[c].src_b.index,
            u_dut.head[c].dst.space,
            u_dut.head[c].dst.index,
            u_dut.head[c].cond,
            u_dut.head[c].flag_a,
            u_dut.head[c].flag_b,
            u_dut.head[c].flag_dst,
            u_dut.busy_q[c],
            u_dut.inflight_q[c],
            lb_valid[c*16+:16],
            u_dut.consumed_q[c],
            u_dut.leg_count_q[c],
            u_dut.ready_mul_q[c],
            u_dut.ready_lin_q[c],
            u_dut.depend_lin_q[c],
            u_dut.ready_leg_q[c],
            u_dut.ready_barrier_q[c],
            u_dut.quiet[c],
            u_dut.head_valid[c]
        );
    for (int c = 0; c < NumCtx; c++) begin
      if (mode == "turn" && c != 0) continue;
      snap.regs  = ref_regs[c];
      snap.flags = ref_flags[c];
      snap.out   = ref_out[c];
      compare_state(c, snap, "final");
      check(idle[c], $sformatf("ctx %0d not idle at the end", c));
    end
    $display(
        "mode %s: %0d cycles, %0d multiply slots, multiply-lane use %0.1f%% (cycles 400 to %0d)",
        mode, cycle, mul_issues, 100.0 * window_issues / real'(first_done - window_start),
        first_done);
    if (mode == "turn") begin
      // Issue-to-issue distance of dependent products, for Fp then Fp2 chains.
      turn_min = 1000;
      turn_max = 0;
      for (int i = 1; i < first_issue[0].size(); i++) begin
        longint d;
        d = first_issue[0][i] - first_issue[0][i-1];
        if (i == ops_target / 2) begin
          $display("Fp product turnaround: %0d to %0d cycles", turn_min, turn_max);
          check(turn_max <= TurnLimit, $sformatf("Fp product turnaround above %0d cycles", TurnLimit));
          check(turn_min == TurnFp && turn_max == TurnFp,
                $sformatf("Fp product turnaround other than %0d cycles", TurnFp));
          turn_min = 1000;
          turn_max = 0;
          continue;
        end
        if (d < turn_min) turn_min = d;
        if (d > turn_max) turn_max = d;
      end
      $display("Fp2 product turnaround: %0d to %0d cycles", turn_min, turn_max);
      check(turn_max <= TurnLimit, $sformatf("Fp2 product turnaround above %0d cycles", TurnLimit));
      check(turn_min == TurnFp2 && turn_max == TurnFp2,
            $sformatf("Fp2 product turnaround other than %0d cycles", TurnFp2));
    end
    if (mode == "hold") begin
      $display("held addition: pushed in cycle %0d, issued in cycle %0d, wait %0d cycles",
               push_cycle_add, issue_cycle_add, issue_cycle_add - push_cycle_add);
      check(issue_cycle_add > 0 && issue_cycle_add - push_cycle_add <= u_dut.LinHoldBound + 2,
            "held addition waited past the hold bound");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sched test failed");
    $finish;
  endtask

endmodule

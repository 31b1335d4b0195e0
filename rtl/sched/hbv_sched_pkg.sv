// Macro-operation decode and lane slot expansion for the scheduler.
package hbv_sched_pkg;

  // The decode functions take whole macro-operations and each reads only some of the fields.
  /* verilator lint_off UNUSEDSIGNAL */

  import hbv_pkg::*;

  localparam int unsigned MAX_SLOTS = 3;
  localparam int unsigned SLOT_W = 2;

  // DECODED MACRO-OPERATION
  typedef struct packed {
    hbv_lane_e lane;
    logic      uses_a;
    logic      uses_b;
    logic      a_pair;        // source a is an Fp2 register or constant pair
    logic      b_pair;
    logic      dst_pair;
    logic      writes_reg;
    logic      reads_flag_a;
    logic      reads_flag_b;
    logic      barrier;
  } hbv_mop_info_t;

  // ONE LANE SLOT
  typedef struct packed {
    logic [3:0] op;        // hbv_mul_op_e or hbv_lin_op_e
    logic       uses_a;
    logic       uses_b;
    hbv_opnd_t  src_a;
    hbv_opnd_t  src_b;
    hbv_opnd_t  dst;
    logic       wr;
    logic       flag_wr;
    logic       flag_and;
    logic       conflict;  // source b is read one cycle after source a
    logic       last;
  } hbv_sched_slot_t;

  function automatic logic mop_is_fp2(hbv_mop_e op);
    return hbv_mop_slots(op) != 2'd1;
  endfunction

  function automatic hbv_mop_info_t mop_info(hbv_mop_e op);
    hbv_mop_info_t info;
    info = '0;
    info.lane = hbv_mop_lane(op);
    case (info.lane)
      LANE_MUL: begin
        info.uses_a     = 1'b1;
        info.uses_b     = (op != MOP_FP2_SQR);
        info.a_pair     = mop_is_fp2(op);
        info.b_pair     = (op == MOP_FP2_MUL);
        info.dst_pair   = mop_is_fp2(op);
        info.writes_reg = 1'b1;
      end
      LANE_LIN: begin
        info.uses_a = (op != MOP_FLAG);
        info.uses_b = op inside {MOP_ADD, MOP_SUB, MOP_SEL, MOP_FP2_ADD, MOP_FP2_SUB, MOP_FP2_SEL};
        info.a_pair = mop_is_fp2(op);
        info.b_pair = mop_is_fp2(op);
        info.dst_pair = mop_is_fp2(op);
        info.writes_reg = !(op inside {MOP_STORE, MOP_FP2_STORE, MOP_FLAG});
        info.reads_flag_a = op inside {MOP_SEL, MOP_FP2_SEL, MOP_FLAG};
        info.reads_flag_b = (op == MOP_FLAG);
      end
      LANE_LEG: info.uses_a = 1'b1;
      default:  info.barrier = 1'b1;
    endcase
    return info;
  endfunction

  // A FLAG operation writes its flag whatever its condition field says.
  function automatic logic mop_writes_flag(hbv_mop_t mop);
    hbv_lane_e lane;
    lane = hbv_mop_lane(mop.op);
    return (mop.op == MOP_FLAG) || ((mop.cond != COND_NONE) && (lane inside {LANE_MUL, LANE_LIN}));
  endfunction

  // Flag write-backs of one macro-operation. A linear Fp2 operation writes the flag twice.
  function automatic logic [1:0] mop_flag_writes(hbv_mop_t mop);
    if (!mop_writes_flag(mop)) return 2'd0;
    if (hbv_mop_lane(mop.op) == LANE_LIN && mop_is_fp2(mop.op)) return 2'd2;
    return 2'd1;
  endfunction

  function automatic hbv_opnd_t next_word(hbv_opnd_t opnd);
    hbv_opnd_t result;
    result = opnd;
    result.index = opnd.index + 1'b1;
    return result;
  endfunction

  function automatic hbv_opnd_t half(hbv_opnd_t opnd, logic upper);
    return upper ? next_word(opnd) : opnd;
  endfunction

  function automatic hbv_lin_op_e lin_op_of(hbv_mop_e op, logic upper);
    case (op)
      MOP_ADD, MOP_FP2_ADD: return LIN_ADD;
      MOP_SUB, MOP_FP2_SUB: return LIN_SUB;
      MOP_NEG, MOP_FP2_NEG: return LIN_NEG;
      MOP_X2, MOP_FP2_X2: return LIN_X2;
      MOP_X3, MOP_FP2_X3: return LIN_X3;
      MOP_X4, MOP_FP2_X4: return LIN_X4;
      MOP_X8, MOP_FP2_X8: return LIN_X8;
      MOP_SEL, MOP_FP2_SEL: return LIN_SEL;
      MOP_LOAD, MOP_FP2_LOAD: return LIN_LOAD;
      MOP_STORE, MOP_FP2_STORE: return LIN_STORE;
      MOP_FLAG: return LIN_FLAG;
      MOP_FP2_CONJ: return upper ? LIN_NEG : LIN_MOV;
      MOP_FP2_MUL_XI: return upper ? LIN_ADD : LIN_SUB;
      default: return LIN_MOV;
    endcase
  endfunction

  // SLOT EXPANSION
  function automatic hbv_sched_slot_t mul_slot(hbv_mop_t mop, logic [SLOT_W-1:0] slot);
    hbv_sched_slot_t result;
    logic            upper;
    result = '0;
    upper = slot[0];
    result.uses_a = 1'b1;
    result.uses_b = 1'b1;
    result.wr = 1'b1;
    case (mop.op)
      MOP_FP2_MUL: begin
        if (slot == 2'd0) result.op = 4'(MUL_FP2_LO);
        else if (slot == 2'd1) result.op = 4'(MUL_FP2_HI);
        else result.op = 4'(MUL_FP2_CROSS);
        result.src_a = half(mop.src_a, upper);
        result.src_b = half(mop.src_b, upper);
        result.dst = (slot == 2'd2) ? next_word(mop.dst) : mop.dst;
        result.uses_a = (slot != 2'd2);
        result.uses_b = (slot != 2'd2);
        result.wr = (slot != 2'd0);
        result.last = (slot == 2'd2);
      end
      MOP_FP2_SQR: begin
        result.op = upper ? 4'(MUL_DBL) : 4'(MUL_SD);
        result.src_a = mop.src_a;
        result.src_b = next_word(mop.src_a);
        result.dst = half(mop.dst, upper);
        result.last = upper;
      end
      MOP_FP2_MUL_FP: begin
        result.op = 4'(MUL_AB);
        result.src_a = half(mop.src_a, upper);
        result.src_b = mop.src_b;
        result.dst = half(mop.dst, upper);
        result.last = upper;
      end
      default: begin
        if (mop.op == MOP_MUL_SD) result.op = 4'(MUL_SD);
        else if (mop.op == MOP_MUL_DBL) result.op = 4'(MUL_DBL);
        else result.op = 4'(MUL_AB);
        result.src_a = mop.src_a;
        result.src_b = mop.src_b;
        result.dst   = mop.dst;
        result.last  = 1'b1;
      end
    endcase
    result.flag_wr = result.last && (mop.cond != COND_NONE);
    result.conflict = result.uses_a && result.uses_b &&
        hbv_src_conflict(result.src_a, result.src_b);
    return result;
  endfunction

  function automatic hbv_sched_slot_t lin_slot(hbv_mop_t mop, logic [SLOT_W-1:0] slot);
    hbv_sched_slot_t result;
    hbv_lin_op_e     op;
    hbv_mop_info_t   info;
    logic            upper;
    result = '0;
    info = mop_info(mop.op);
    upper = slot[0];
    op = lin_op_of(mop.op, upper);
    result.op = 4'(op);
    result.uses_a = (op != LIN_FLAG);
    result.uses_b = hbv_lin_uses_b(op);
    result.src_a = half(mop.src_a, upper);
    result.src_b = half(mop.src_b, upper);
    if (mop.op == MOP_FP2_MUL_XI) begin
      result.src_a = mop.src_a;
      result.src_b = next_word(mop.src_a);
    end
    result.dst = half(mop.dst, upper);
    result.wr = info.writes_reg;
    result.flag_wr = mop_writes_flag(mop);
    result.flag_and = upper;
    result.last = !mop_is_fp2(mop.op) || upper;
    result.conflict = result.uses_a && result.uses_b &&
        hbv_src_conflict(result.src_a, result.src_b);
    return result;
  endfunction

  function automatic hbv_sched_slot_t lane_slot(hbv_mop_t mop, logic [SLOT_W-1:0] slot);
    return (hbv_mop_lane(mop.op) == LANE_MUL) ? mul_slot(mop, slot) : lin_slot(mop, slot);
  endfunction

  // REGISTER MASKS
  // Register queries decode a pair index to one-hot and widen it, so every query is one
  // decoder and an AND-OR, never a compare chain.
  function automatic logic [NUM_REGS-1:0] reg_mask(hbv_opnd_t opnd, logic used, logic pair);
    logic [NUM_REGS/2-1:0] pair_hot;
    logic [  NUM_REGS-1:0] result;
    pair_hot = '0;
    result   = '0;
    if (used && opnd.space == SPACE_REG) begin
      pair_hot[opnd.index[REG_W-1:1]] = 1'b1;
      for (int unsigned i = 0; i < NUM_REGS / 2; i++) begin
        result[2*i]   = pair_hot[i] && (pair || !opnd.index[0]);
        result[2*i+1] = pair_hot[i] && (pair || opnd.index[0]);
      end
    end
    return result;
  endfunction

  function automatic logic [NUM_REGS-1:0] mop_src_mask(hbv_mop_t mop);
    hbv_mop_info_t info;
    info = mop_info(mop.op);
    return reg_mask(
        mop.src_a, info.uses_a, info.a_pair
    ) | reg_mask(
        mop.src_b, info.uses_b, info.b_pair
    );
  endfunction

  function automatic logic [NUM_REGS-1:0] mop_dst_mask(hbv_mop_t mop);
    hbv_mop_info_t info;
    info = mop_info(mop.op);
    return reg_mask(mop.dst, info.writes_reg, info.dst_pair);
  endfunction

  function automatic logic [NUM_REGS-1:0] reg_onehot(logic [REG_W-1:0] index);
    logic [NUM_REGS-1:0] result;
    result = '0;
    result[index] = 1'b1;
    return result;
  endfunction

  function automatic logic [MAX_CONTEXTS-1:0] ctx_decode(logic [CTX_W-1:0] index, logic enable);
    logic [MAX_CONTEXTS-1:0] result;
    result = '0;
    result[index] = enable;
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

// Microinstruction format of the shared microsequencer and helpers for writing its ROMs.
package hbv_seq_pkg;

  import hbv_pkg::*;

  // SIZES
  localparam int unsigned PC_W = 10;
  localparam int unsigned NUM_LOOPS = 2;
  localparam int unsigned LOOP_W = 8;
  localparam int unsigned EXP_ADDR_W = 11;
  localparam int unsigned DIGIT_W = 3;
  localparam int unsigned IMM_W = 16;

  // CONTROL OPERATIONS
  typedef enum logic [3:0] {
    SEQ_NOP      = 4'd0,  // sequencing field only
    SEQ_MOP      = 4'd1,  // emit the macro-operation
    SEQ_CALL     = 4'd2,  // push pc+1, go to target
    SEQ_RET      = 4'd3,
    SEQ_SET      = 4'd4,  // loop counter = imm
    SEQ_EXP_INIT = 4'd5,  // digit position = imm
    SEQ_EXP_STEP = 4'd6,  // fetch the next digit entry, or go to target at the end mark
    SEQ_BRANCH   = 4'd7,  // go to target when flag a equals imm[0]
    SEQ_WAIT_LB  = 4'd8,  // wait until every slot of the imm mask is valid
    SEQ_PAIR     = 4'd9,  // pair index = imm, or pair index + 1 when imm[15]
    SEQ_WAIT_SCALAR = 4'd10,  // wait until the context's scalar register is valid
    SEQ_SCALAR_STEP = 4'd11   // digit = next window of the scalar, or go to target after the last
  } hbv_seq_op_e;

  // Applied once the operation has taken effect (NOP, MOP, SET, EXP_INIT, WAIT_LB, PAIR).
  typedef enum logic [1:0] {
    NEXT_PC   = 2'd0,
    NEXT_JUMP = 2'd1,  // go to target
    NEXT_LOOP = 2'd2   // counter nonzero: decrement it and go to target
  } hbv_seq_next_e;

  // Operand index offsets, taken from the context state. A table of odd powers sits in every
  // other register (Fp) or register pair (Fp2), so that all of it shares the banks opposite the
  // accumulator and a window multiply never pays for a read-port conflict.
  typedef enum logic [2:0] {
    OFS_NONE      = 3'd0,
    OFS_DIGIT_FP  = 3'd1,  // + 2 (digit/2)
    OFS_DIGIT_FP2 = 3'd2,  // + 4 (digit/2)
    OFS_PAIR      = 3'd3,  // + pair index in the pair-slot field
    OFS_SCALAR    = 3'd4   // + digit times the core's scalar table stride
  } hbv_seq_ofs_e;

  typedef struct packed {
    hbv_seq_op_e      op;
    hbv_seq_next_e    next;
    logic             loop_sel;   // counter of SET and NEXT_LOOP
    logic             dual;       // emit twice, the second time on the second map
    logic             skip_zero;  // MOP and CALL do nothing while the digit is zero
    hbv_seq_ofs_e     ofs_dst;
    hbv_seq_ofs_e     ofs_a;
    hbv_seq_ofs_e     ofs_b;
    logic [PC_W-1:0]  target;
    logic [IMM_W-1:0] imm;
    hbv_mop_t         mop;
  } hbv_seq_instr_t;

  // Microcode ROMs are tables of every program-counter value, filled at elaboration.
  localparam int unsigned ROM_WORDS = 2 ** PC_W;
  typedef logic [$bits(hbv_seq_instr_t)-1:0] hbv_seq_word_t;
  typedef hbv_seq_word_t hbv_seq_rom_t[ROM_WORDS];

  // Digit ROM entry: squarings before the window, then the odd window value (zero for none).
  typedef struct packed {
    logic               stop;
    logic [LOOP_W-1:0]  squarings;
    logic [DIGIT_W-1:0] digit;
  } hbv_exp_entry_t;

  // The helpers below take plain integers, so that ROM tables read well, and keep the low bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // OPERANDS
  function automatic hbv_opnd_t reg_opnd(int unsigned index);
    return '{space: SPACE_REG, index: OPND_INDEX_W'(index)};
  endfunction

  function automatic hbv_opnd_t const_opnd(logic [CONST_W-1:0] index);
    return '{space: SPACE_CONST, index: OPND_INDEX_W'(index)};
  endfunction

  function automatic hbv_opnd_t lb_opnd(int unsigned slot);
    return '{space: SPACE_LB, index: OPND_INDEX_W'(slot)};
  endfunction

  function automatic hbv_opnd_t out_opnd(int unsigned word);
    return '{space: SPACE_OUT, index: OPND_INDEX_W'(word)};
  endfunction

  function automatic hbv_opnd_t pair_opnd(int unsigned word);
    return '{space: SPACE_PAIR, index: OPND_INDEX_W'(word)};
  endfunction

  // second half of an Fp2 operand
  function automatic hbv_opnd_t hi(hbv_opnd_t opnd);
    return '{space: opnd.space, index: opnd.index + 1'b1};
  endfunction

  localparam hbv_opnd_t NO_OPND = '{space: SPACE_REG, index: '0};

  // INSTRUCTIONS
  function automatic hbv_seq_instr_t ctrl(hbv_seq_op_e op, int unsigned target, int unsigned imm);
    hbv_seq_instr_t instr;
    instr = '0;
    instr.op = op;
    instr.target = PC_W'(target);
    instr.imm = IMM_W'(imm);
    instr.mop.op = MOP_MOV;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t mop3(hbv_mop_e op, hbv_opnd_t dst, hbv_opnd_t src_a,
                                          hbv_opnd_t src_b);
    hbv_seq_instr_t instr;
    instr = '0;
    instr.op = SEQ_MOP;
    instr.mop.op = op;
    instr.mop.dst = dst;
    instr.mop.src_a = src_a;
    instr.mop.src_b = src_b;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t mop2(hbv_mop_e op, hbv_opnd_t dst, hbv_opnd_t src_a);
    return mop3(op, dst, src_a, NO_OPND);
  endfunction

  function automatic hbv_seq_instr_t jump(int unsigned target);
    hbv_seq_instr_t instr;
    instr = ctrl(SEQ_NOP, target, 0);
    instr.next = NEXT_JUMP;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t call(int unsigned target);
    return ctrl(SEQ_CALL, target, 0);
  endfunction

  function automatic hbv_seq_instr_t ret();
    return ctrl(SEQ_RET, 0, 0);
  endfunction

  function automatic hbv_seq_instr_t set_loop(logic counter, int unsigned value);
    hbv_seq_instr_t instr;
    instr = ctrl(SEQ_SET, 0, value);
    instr.loop_sel = counter;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t set_loop_count(logic counter);
    return set_loop(counter, 'h8000);
  endfunction

  function automatic hbv_seq_instr_t set_pair(int unsigned value);
    return ctrl(SEQ_PAIR, 0, value);
  endfunction

  function automatic hbv_seq_instr_t next_pair();
    return ctrl(SEQ_PAIR, 0, 'h8000);
  endfunction

  function automatic hbv_seq_instr_t exp_init(int unsigned start);
    return ctrl(SEQ_EXP_INIT, 0, start);
  endfunction

  function automatic hbv_seq_instr_t exp_step(int unsigned end_target);
    return ctrl(SEQ_EXP_STEP, end_target, 0);
  endfunction

  function automatic hbv_seq_instr_t wait_lb(int unsigned mask);
    return ctrl(SEQ_WAIT_LB, 0, mask);
  endfunction

  // Scalar ladders: exp_init(0), wait_scalar(), then one scalar_step per fixed window, most
  // significant first. The step that reads the last window clears the scalar's valid bit.
  function automatic hbv_seq_instr_t wait_scalar();
    return ctrl(SEQ_WAIT_SCALAR, 0, 0);
  endfunction

  function automatic hbv_seq_instr_t scalar_step(int unsigned end_target);
    return ctrl(SEQ_SCALAR_STEP, end_target, 0);
  endfunction

  function automatic hbv_seq_instr_t done();
    return mop2(MOP_DONE, NO_OPND, NO_OPND);
  endfunction

  function automatic hbv_seq_instr_t fail(hbv_status_e status);
    hbv_seq_instr_t instr;
    instr = mop2(MOP_FAIL, NO_OPND, NO_OPND);
    instr.mop.status = status;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t branch(logic [FLAG_W-1:0] flag, logic value,
                                            int unsigned target);
    hbv_seq_instr_t instr;
    instr = ctrl(SEQ_BRANCH, target, {31'b0, value});
    instr.mop.flag_a = flag;
    return instr;
  endfunction

  // MODIFIERS
  // Each modifier changes a copy of its argument. Verilator's constant evaluation returns the word
  // of the first call again for every later call of a function that assigns to its argument.
  function automatic hbv_seq_instr_t cond(hbv_seq_instr_t base, hbv_cond_e condition,
                                          logic [FLAG_W-1:0] flag);
    hbv_seq_instr_t instr;
    instr = base;
    instr.mop.cond = condition;
    instr.mop.flag_dst = flag;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t sel(hbv_seq_instr_t base, logic [FLAG_W-1:0] flag);
    hbv_seq_instr_t instr;
    instr = base;
    instr.mop.flag_a = flag;
    return instr;
  endfunction

  // flag_dst = truth[{flag a, flag b}]
  function automatic hbv_seq_instr_t flag_op(logic [FLAG_W-1:0] dst, logic [FLAG_W-1:0] flag_a,
                                             logic [FLAG_W-1:0] flag_b, logic [3:0] truth);
    hbv_seq_instr_t instr;
    instr = mop2(MOP_FLAG, NO_OPND, NO_OPND);
    instr.mop.flag_dst = dst;
    instr.mop.flag_a = flag_a;
    instr.mop.flag_b = flag_b;
    instr.mop.truth = truth;
    return instr;
  endfunction

  localparam logic [3:0] TRUTH_AND = 4'b1000;
  localparam logic [3:0] TRUTH_OR = 4'b1110;
  localparam logic [3:0] TRUTH_XNOR = 4'b1001;
  localparam logic [3:0] TRUTH_XOR = 4'b0110;
  localparam logic [3:0] TRUTH_AND_NOT = 4'b0100;  // a and not b

  function automatic hbv_seq_instr_t dual(hbv_seq_instr_t base);
    hbv_seq_instr_t instr;
    instr = base;
    instr.dual = 1'b1;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t loop(hbv_seq_instr_t base, logic counter, int unsigned target);
    hbv_seq_instr_t instr;
    instr = base;
    instr.next = NEXT_LOOP;
    instr.loop_sel = counter;
    instr.target = PC_W'(target);
    return instr;
  endfunction

  function automatic hbv_seq_instr_t then_jump(hbv_seq_instr_t base, int unsigned target);
    hbv_seq_instr_t instr;
    instr = base;
    instr.next = NEXT_JUMP;
    instr.target = PC_W'(target);
    return instr;
  endfunction

  function automatic hbv_seq_instr_t skip_zero(hbv_seq_instr_t base);
    hbv_seq_instr_t instr;
    instr = base;
    instr.skip_zero = 1'b1;
    return instr;
  endfunction

  function automatic hbv_seq_instr_t offset(hbv_seq_instr_t base, hbv_seq_ofs_e ofs_dst,
                                            hbv_seq_ofs_e ofs_a, hbv_seq_ofs_e ofs_b);
    hbv_seq_instr_t instr;
    instr = base;
    instr.ofs_dst = ofs_dst;
    instr.ofs_a = ofs_a;
    instr.ofs_b = ofs_b;
    return instr;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

// Microcode of the G1 unit, read as a table filled at elaboration.
package hbv_g1_microcode_pkg;

  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;

  // REGISTERS
  // Results kept for later routines of the job:
  // - DECOMP leaves (x, y, 1) in PX, PY, PZ, and SUBGROUP reads them there unchanged.
  // - AGGREGATE leaves the sum in AGX, AGY, AGZ, homogeneous projective.
  // - AFFINE, PAIR_KEY and BATCH_KEY leave the stored affine point in PX, PY.

  // complete addition, homogeneous projective, A3 = A1 + A2
  localparam hbv_opnd_t AX1 = reg_opnd(0);
  localparam hbv_opnd_t AY1 = reg_opnd(1);
  localparam hbv_opnd_t AZ1 = reg_opnd(2);
  localparam hbv_opnd_t AX2 = reg_opnd(5);  // also the ladder base and the aggregation carry
  localparam hbv_opnd_t AY2 = reg_opnd(6);
  localparam hbv_opnd_t AZ2 = reg_opnd(7);
  localparam hbv_opnd_t AX3 = reg_opnd(8);
  localparam hbv_opnd_t AY3 = reg_opnd(9);
  localparam hbv_opnd_t AZ3 = reg_opnd(10);
  localparam hbv_opnd_t S0 = reg_opnd(11);
  localparam hbv_opnd_t S1 = reg_opnd(12);
  localparam hbv_opnd_t S2 = reg_opnd(13);
  localparam hbv_opnd_t S3 = reg_opnd(14);
  localparam hbv_opnd_t S4 = reg_opnd(15);

  // ladder accumulator, Jacobian
  localparam hbv_opnd_t JX = reg_opnd(16);
  localparam hbv_opnd_t JY = reg_opnd(17);
  localparam hbv_opnd_t JZ = reg_opnd(18);

  // doubling temporaries
  localparam hbv_opnd_t DA = S0;
  localparam hbv_opnd_t DB = S1;
  localparam hbv_opnd_t DC = S2;
  localparam hbv_opnd_t DD = S3;
  localparam hbv_opnd_t DE = S4;
  localparam hbv_opnd_t DF = AX3;
  localparam hbv_opnd_t DT = AY3;

  // -sigma(P)
  localparam hbv_opnd_t TX = reg_opnd(20);
  localparam hbv_opnd_t TY = reg_opnd(21);

  // Partial sums of the aggregation, level i at LevelBase + 3i, (0 : 1 : 0) when empty.
  localparam int unsigned LevelBase = 22;
  localparam int unsigned Levels = 7;

  // aggregate, homogeneous projective
  localparam hbv_opnd_t AGX = reg_opnd(43);
  localparam hbv_opnd_t AGY = reg_opnd(44);
  localparam hbv_opnd_t AGZ = reg_opnd(45);

  // key, homogeneous projective with Z = 1
  localparam hbv_opnd_t PX = reg_opnd(48);
  localparam hbv_opnd_t PY = reg_opnd(49);
  localparam hbv_opnd_t PZ = reg_opnd(50);

  // exponentiation: odd powers in every other register, accumulator in an odd one
  localparam hbv_opnd_t W1 = reg_opnd(52);
  localparam hbv_opnd_t ACC = reg_opnd(53);
  localparam hbv_opnd_t W3 = reg_opnd(54);
  localparam hbv_opnd_t WSQ = reg_opnd(55);
  localparam hbv_opnd_t W5 = reg_opnd(56);
  localparam hbv_opnd_t W7 = reg_opnd(58);
  localparam hbv_opnd_t TMP = reg_opnd(59);
  localparam hbv_opnd_t CAN = reg_opnd(61);

  // screen
  localparam hbv_opnd_t SX = reg_opnd(3);
  localparam hbv_opnd_t SR = reg_opnd(4);  // right side, x^3 + 4
  localparam hbv_opnd_t SY = S0;
  localparam hbv_opnd_t SB = S2;  // b scaled for raw keys
  localparam hbv_opnd_t SL = S3;  // left side, y^2

  // Homogeneous doubling of A1 in place. ZX8 and V are prepared from Z before each doubling.
  // Here and in the addition below, the two sources of every operation sit in different banks.
  localparam hbv_opnd_t HU = reg_opnd(3);  // Y^2
  localparam hbv_opnd_t HW = reg_opnd(4);  // 8 Y Z
  localparam hbv_opnd_t HM = reg_opnd(12);  // X Y
  localparam hbv_opnd_t HT = reg_opnd(13);  // Y^2 - 36 Z^2
  localparam hbv_opnd_t HS = reg_opnd(14);  // Y^2 + 12 Z^2
  localparam hbv_opnd_t HYA = reg_opnd(16);
  localparam hbv_opnd_t HYB = reg_opnd(17);
  localparam hbv_opnd_t V = reg_opnd(8);  // 12 Z^2
  localparam hbv_opnd_t VX3 = reg_opnd(9);
  localparam hbv_opnd_t VX8 = reg_opnd(10);
  localparam hbv_opnd_t ZX4 = reg_opnd(18);
  localparam hbv_opnd_t ZX3 = reg_opnd(19);
  localparam hbv_opnd_t ZX8 = reg_opnd(20);

  // Complete addition A1 = A1 + A2 in place. It serves the hash output alone, so it may take the
  // aggregate and key registers. The six input sums are dead once their products issue, and their
  // registers take later values.
  localparam hbv_opnd_t QT0 = reg_opnd(8);  // X1 X2
  localparam hbv_opnd_t QT1 = reg_opnd(9);  // Y1 Y2
  localparam hbv_opnd_t QT2 = reg_opnd(10);  // Z1 Z2
  localparam hbv_opnd_t QXZ1 = reg_opnd(12);
  localparam hbv_opnd_t QXZ2 = reg_opnd(13);
  localparam hbv_opnd_t QXY1 = reg_opnd(14);
  localparam hbv_opnd_t QXY2 = reg_opnd(15);
  localparam hbv_opnd_t QYZ1 = reg_opnd(16);
  localparam hbv_opnd_t QYZ2 = reg_opnd(17);
  localparam hbv_opnd_t QPXZ = reg_opnd(18);
  localparam hbv_opnd_t QPXY = reg_opnd(19);
  localparam hbv_opnd_t QPYZ = reg_opnd(20);
  localparam hbv_opnd_t QT02 = reg_opnd(21);
  localparam hbv_opnd_t QT0X3 = reg_opnd(3);
  localparam hbv_opnd_t QT2X4 = reg_opnd(4);
  localparam hbv_opnd_t QT01 = QXZ1;
  localparam hbv_opnd_t QT12 = QXZ2;
  localparam hbv_opnd_t QY3 = QXY1;  // X1 Z2 + X2 Z1
  localparam hbv_opnd_t QT2X12 = reg_opnd(11);
  localparam hbv_opnd_t QT3 = QYZ1;  // X1 Y2 + X2 Y1
  localparam hbv_opnd_t QY3X4 = QXY2;
  localparam hbv_opnd_t QT4 = reg_opnd(46);  // Y1 Z2 + Y2 Z1
  localparam hbv_opnd_t QZ3 = reg_opnd(47);  // Y1 Y2 + 12 Z1 Z2
  localparam hbv_opnd_t QT1M = reg_opnd(45);  // Y1 Y2 - 12 Z1 Z2
  localparam hbv_opnd_t QY3X12 = QYZ2;
  localparam hbv_opnd_t QZB = reg_opnd(44);
  localparam hbv_opnd_t QXA = reg_opnd(43);
  localparam hbv_opnd_t QZA = reg_opnd(50);
  localparam hbv_opnd_t QYB = reg_opnd(48);
  localparam hbv_opnd_t QXB = reg_opnd(49);
  localparam hbv_opnd_t QYA = reg_opnd(51);

  // hash output: image 0 arrives in A1, image 1 here
  localparam hbv_opnd_t IMAGE1_X = reg_opnd(HASH_G1_IMAGE1);
  localparam hbv_opnd_t IMAGE1_Y = reg_opnd(HASH_G1_IMAGE1 + 1);
  localparam hbv_opnd_t IMAGE1_Z = reg_opnd(HASH_G1_IMAGE1 + 2);
  localparam hbv_opnd_t ZINV = TMP;  // 1/Z out of Montgomery form
  localparam hbv_opnd_t OX = S0;
  localparam hbv_opnd_t OY = S1;

  // Small multiples of the batch key, entry d of the window table at ScalarTable + d ScalarStride.
  // The stride of 4 keeps every entry in the banks of A2, opposite the accumulator in A1. Entry 0
  // is never read, because zero windows are skipped.
  localparam int unsigned ScalarWindow = 2;
  localparam int unsigned ScalarStride = 4;
  localparam int unsigned ScalarTable = 25;
  localparam hbv_opnd_t MX = reg_opnd(ScalarTable);
  localparam hbv_opnd_t MY = reg_opnd(ScalarTable + 1);
  localparam hbv_opnd_t MZ = reg_opnd(ScalarTable + 2);

  // Compressed keys use slots 8 to 15 in turn, affine keys take x and y from slot 8 up.
  localparam int unsigned KeySlot = 8;

  // FLAGS
  localparam logic [FLAG_W-1:0] F_INF = 3'd0;
  localparam logic [FLAG_W-1:0] F_SIGN = 3'd1;
  localparam logic [FLAG_W-1:0] F_OK = 3'd3;  // on the curve
  localparam logic [FLAG_W-1:0] F_HIGH = 3'd4;
  localparam logic [FLAG_W-1:0] F_REJECTED = 3'd5;  // an affine key of the aggregation failed
  localparam logic [FLAG_W-1:0] F_FIRST_INF = 3'd6;  // the first such key was infinity
  localparam logic [FLAG_W-1:0] F_EQX = 3'd2;
  localparam logic [FLAG_W-1:0] F_EQY = 3'd3;
  localparam logic [FLAG_W-1:0] F_ZINF = 3'd4;
  localparam logic [3:0] TruthOrNot = 4'b1101;  // a or not b

  // CONSTANTS
  localparam hbv_opnd_t K_ZERO = const_opnd(C_ZERO);
  localparam hbv_opnd_t K_ONE = const_opnd(C_MONT_ONE);
  localparam hbv_opnd_t K_RAW_ONE = const_opnd(C_RAW_ONE);
  localparam hbv_opnd_t K_R2 = const_opnd(C_R2);
  localparam hbv_opnd_t K_B = const_opnd(C_B_G1);

  // C_BETA is the cube root of unity for which (beta x, y) = -[x^2](x, y) on G1, the model's
  // 2^((p-1)/3). The testbench checks the ROM entry against the model.
  localparam hbv_opnd_t K_BETA = const_opnd(C_BETA);

  // ROUTINE LAYOUT
  localparam int unsigned L_ADD = 0;
  localparam int unsigned L_DBL = L_ADD + 35;
  localparam int unsigned L_LADDER = L_DBL + 19;
  localparam int unsigned L_POW = L_LADDER + 24;
  localparam int unsigned L_DECOMPRESS = L_POW + 10;
  localparam int unsigned L_CHECK_AFFINE = L_DECOMPRESS + 15;
  localparam int unsigned L_SIGMA = L_CHECK_AFFINE + 11;
  localparam int unsigned L_FAIL = L_SIGMA + 24;
  localparam int unsigned L_SCREEN = L_FAIL + 3;
  localparam int unsigned L_SCREEN_SLOTS = L_SCREEN + 3;  // 5 per slot
  localparam int unsigned L_SCREEN_KEY = L_SCREEN_SLOTS + 40;
  localparam int unsigned L_SCREEN_A = L_SCREEN_KEY + 7;
  localparam int unsigned L_SCREEN_PAIRS = L_SCREEN_A + 6;  // 13 per slot pair
  localparam int unsigned L_SCREEN_REJECT = L_SCREEN_PAIRS + 52;
  localparam int unsigned L_DECOMP = L_SCREEN_REJECT + 2;
  localparam int unsigned L_SUBGROUP = L_DECOMP + 4;
  localparam int unsigned L_PAIR_KEY_C = L_SUBGROUP + 2;
  localparam int unsigned L_PAIR_KEY_A = L_PAIR_KEY_C + 5;
  localparam int unsigned L_STORE_P = L_PAIR_KEY_A + 4;
  localparam int unsigned L_AFFINE = L_STORE_P + 3;
  localparam int unsigned L_AGG_A = L_AFFINE + 6;
  localparam int unsigned L_AGG_C = L_AGG_A + 2;
  localparam int unsigned L_AGG_INIT = L_AGG_C + 2;
  localparam int unsigned L_TREE_C = L_AGG_INIT + 25;  // 7 per level, levels 3 to 6
  localparam int unsigned L_TREE_A = L_TREE_C + 28;
  localparam int unsigned L_EXIT = L_TREE_A + 28;
  localparam int unsigned L_FINISH = L_EXIT + 3;
  localparam int unsigned L_RESULT = L_FINISH + 7;
  localparam int unsigned L_ADD_LEVEL = L_RESULT + 7;  // 7 per level
  localparam int unsigned L_ADD_CARRY = L_ADD_LEVEL + 7 * Levels;
  localparam int unsigned L_BLOCK_C = L_ADD_CARRY + 5;
  localparam int unsigned L_BLOCK_A = L_BLOCK_C + 37;
  localparam int unsigned L_KEY_C = L_BLOCK_A + 37;  // 5 per slot
  localparam int unsigned L_KEY_A = L_KEY_C + 40;  // 5 per slot pair
  localparam int unsigned L_TAIL_C = L_KEY_A + 20;
  localparam int unsigned L_TAIL_A = L_TAIL_C + 6;
  localparam int unsigned L_HADD = L_TAIL_A + 13;
  localparam int unsigned L_HDBL = L_HADD + 35;
  localparam int unsigned L_HPREP = L_HDBL + 17;
  localparam int unsigned L_HLADDER = L_HPREP + 5;
  localparam int unsigned L_HASH_OUT = L_HLADDER + 13;
  localparam int unsigned L_BATCH_KEY = L_HASH_OUT + 18;
  localparam int unsigned L_BATCH_WINDOW = L_BATCH_KEY + 25;
  localparam int unsigned L_BATCH_AFFINE = L_BATCH_KEY + 34;
  localparam int unsigned L_END = L_BATCH_KEY + 41;

  localparam int unsigned L_FAIL_INF = L_FAIL;
  localparam int unsigned L_FAIL_CURVE = L_FAIL + 1;
  localparam int unsigned L_FAIL_SUB = L_FAIL + 2;

  // Coordinate k of entry d of the window table.
  function automatic hbv_opnd_t multiple(int unsigned digit, int unsigned k);
    return reg_opnd(ScalarTable + ScalarStride * digit + k);
  endfunction

  // LEVEL REGISTERS
  function automatic hbv_opnd_t level_x(int unsigned level);
    return reg_opnd(LevelBase + 3 * level);
  endfunction

  function automatic hbv_opnd_t level_y(int unsigned level);
    return reg_opnd(LevelBase + 3 * level + 1);
  endfunction

  function automatic hbv_opnd_t level_z(int unsigned level);
    return reg_opnd(LevelBase + 3 * level + 2);
  endfunction

  // Copy of the carry into an empty level.
  function automatic hbv_seq_instr_t put_level(int unsigned level, int unsigned step);
    case (step)
      0: return mop2(MOP_MOV, level_x(level), AX2);
      1: return mop2(MOP_MOV, level_y(level), AY2);
      default: return mop2(MOP_MOV, level_z(level), AZ2);
    endcase
  endfunction

  // Carry = level + carry, and the level is emptied.
  function automatic hbv_seq_instr_t add_level(int unsigned level, int unsigned step);
    case (step)
      0: return mop2(MOP_MOV, AX1, level_x(level));
      1: return mop2(MOP_MOV, AY1, level_y(level));
      2: return mop2(MOP_MOV, AZ1, level_z(level));
      3: return mop2(MOP_MOV, level_x(level), K_ZERO);
      4: return mop2(MOP_MOV, level_y(level), K_ONE);
      5: return mop2(MOP_MOV, level_z(level), K_ZERO);
      default: return jump(L_ADD_CARRY);
    endcase
  endfunction

  // Entry of the n-th key of a block. Affine keys take two slots each, so their block goes round
  // the four slot pairs twice.
  function automatic hbv_seq_instr_t block_key(int unsigned key_base, int unsigned key_size,
                                               int unsigned key_slots, int unsigned key);
    return call(key_base + key_size * ((key < key_slots) ? key : key - key_slots));
  endfunction

  // Eight keys into a binary counter of levels 0 to 2, their sum left in the carry.
  function automatic hbv_seq_instr_t block(int unsigned step, int unsigned key_base,
                                           int unsigned key_size, int unsigned key_slots);
    case (step)
      0: return block_key(key_base, key_size, key_slots, 0);
      1: return put_level(0, 0);
      2: return put_level(0, 1);
      3: return put_level(0, 2);

      4: return block_key(key_base, key_size, key_slots, 1);
      5: return call(L_ADD_LEVEL);
      6: return put_level(1, 0);
      7: return put_level(1, 1);
      8: return put_level(1, 2);

      9:  return block_key(key_base, key_size, key_slots, 2);
      10: return put_level(0, 0);
      11: return put_level(0, 1);
      12: return put_level(0, 2);

      13: return block_key(key_base, key_size, key_slots, 3);
      14: return call(L_ADD_LEVEL);
      15: return call(L_ADD_LEVEL + 7);
      16: return put_level(2, 0);
      17: return put_level(2, 1);
      18: return put_level(2, 2);

      19: return block_key(key_base, key_size, key_slots, 4);
      20: return put_level(0, 0);
      21: return put_level(0, 1);
      22: return put_level(0, 2);

      23: return block_key(key_base, key_size, key_slots, 5);
      24: return call(L_ADD_LEVEL);
      25: return put_level(1, 0);
      26: return put_level(1, 1);
      27: return put_level(1, 2);

      28: return block_key(key_base, key_size, key_slots, 6);
      29: return put_level(0, 0);
      30: return put_level(0, 1);
      31: return put_level(0, 2);

      32: return block_key(key_base, key_size, key_slots, 7);
      33: return call(L_ADD_LEVEL);
      34: return call(L_ADD_LEVEL + 7);
      35: return call(L_ADD_LEVEL + 14);
      default: return ret();
    endcase
  endfunction

  // Next key of the aggregation from a compressed slot, or the end of the keys.
  function automatic hbv_seq_instr_t key_compressed(int unsigned key, int unsigned step);
    int unsigned slot;
    slot = KeySlot + key;
    case (step)
      0: return loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_KEY_C + 5 * key + 2);
      1: return jump(L_EXIT);
      2: return wait_lb(1 << slot);
      3: return cond(mop2(MOP_LOAD, PX, lb_opnd(slot)), COND_SIGN, F_SIGN);
      default: return jump(L_TAIL_C);
    endcase
  endfunction

  function automatic hbv_seq_instr_t key_affine(int unsigned key, int unsigned step);
    int unsigned slot;
    slot = KeySlot + 2 * key;
    case (step)
      0: return loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_KEY_A + 5 * key + 2);
      1: return jump(L_EXIT);
      2: return wait_lb(3 << slot);
      3: return cond(mop2(MOP_LOAD, AX2, lb_opnd(slot)), COND_INF, F_INF);
      default: return then_jump(mop2(MOP_LOAD, AY2, lb_opnd(slot + 1)), L_TAIL_A);
    endcase
  endfunction

  // Levels 3 to 6 of the aggregation, each two halves with the first parked in the level.
  function automatic hbv_seq_instr_t tree(int unsigned level, int unsigned base,
                                          int unsigned block_base, int unsigned step);
    int unsigned half;
    half = (level == 3) ? block_base : base + 7 * (level - 4);
    case (step)
      0: return call(half);
      1: return put_level(level, 0);
      2: return put_level(level, 1);
      3: return put_level(level, 2);
      4: return call(half);
      5: return call(L_ADD_LEVEL + 7 * level);
      default: return (level == Levels - 1) ? jump(L_RESULT) : ret();
    endcase
  endfunction

  function automatic hbv_seq_instr_t screen_slot(int unsigned key, int unsigned step);
    int unsigned slot;
    slot = KeySlot + key;
    case (step)
      0: return wait_lb(1 << slot);
      1: return cond(mop2(MOP_LOAD, SX, lb_opnd(slot)), COND_INF, F_INF);
      2: return call(L_SCREEN_KEY);
      3: return loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_SCREEN_SLOTS + 5 * ((key < 7) ? key + 1 : 0));
      default: return done();
    endcase
  endfunction

  // One affine key, failed at once when it is infinity or off the curve.
  function automatic hbv_seq_instr_t screen_pair(int unsigned key, int unsigned step);
    int unsigned slot;
    slot = KeySlot + 2 * key;
    case (step)
      0: return wait_lb(3 << slot);
      1: return cond(mop2(MOP_LOAD, SX, lb_opnd(slot)), COND_INF, F_INF);
      2: return mop2(MOP_LOAD, SY, lb_opnd(slot + 1));
      3: return mop3(MOP_MUL_SD, SR, SX, K_ZERO);
      4: return mop3(MOP_MUL_SD, SL, SY, K_ZERO);
      5: return mop3(MOP_MUL, SR, SR, SX);
      6: return mop3(MOP_MUL, SL, SL, K_RAW_ONE);
      7: return mop3(MOP_ADD, SR, SR, SB);
      8: return cond(mop3(MOP_SUB, SR, SL, SR), COND_ZERO, F_OK);
      9: return flag_op(F_OK, F_OK, F_INF, TRUTH_AND_NOT);
      10: return branch(F_OK, 1'b0, L_SCREEN_REJECT);
      11: return loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_SCREEN_PAIRS + 13 * ((key < 3) ? key + 1 : 0));
      default: return done();
    endcase
  endfunction

  // MICROCODE
  function automatic hbv_seq_instr_t g1_rom(logic [PC_W-1:0] pc);
    hbv_seq_instr_t i;
    int unsigned a;
    a = 32'(pc);
    case (a)
      // COMPLETE ADDITION ON E1, b3 = 12
      L_ADD + 0:  i = mop3(MOP_MUL, S0, AX1, AX2);
      L_ADD + 1:  i = mop3(MOP_MUL, S1, AY1, AY2);
      L_ADD + 2:  i = mop3(MOP_MUL, S2, AZ1, AZ2);
      L_ADD + 3:  i = mop3(MOP_ADD, S3, AX1, AY1);
      L_ADD + 4:  i = mop3(MOP_ADD, S4, AX2, AY2);
      L_ADD + 5:  i = mop3(MOP_MUL, S3, S3, S4);
      L_ADD + 6:  i = mop3(MOP_ADD, S4, S0, S1);
      L_ADD + 7:  i = mop3(MOP_SUB, S3, S3, S4);
      L_ADD + 8:  i = mop3(MOP_ADD, S4, AY1, AZ1);
      L_ADD + 9:  i = mop3(MOP_ADD, AX3, AY2, AZ2);
      L_ADD + 10: i = mop3(MOP_MUL, S4, S4, AX3);
      L_ADD + 11: i = mop3(MOP_ADD, AX3, S1, S2);
      L_ADD + 12: i = mop3(MOP_SUB, S4, S4, AX3);
      L_ADD + 13: i = mop3(MOP_ADD, AX3, AX1, AZ1);
      L_ADD + 14: i = mop3(MOP_ADD, AY3, AX2, AZ2);
      L_ADD + 15: i = mop3(MOP_MUL, AX3, AX3, AY3);
      L_ADD + 16: i = mop3(MOP_ADD, AY3, S0, S2);
      L_ADD + 17: i = mop3(MOP_SUB, AY3, AX3, AY3);
      L_ADD + 18: i = mop2(MOP_X3, S0, S0);
      L_ADD + 19: i = mop2(MOP_X4, S2, S2);
      L_ADD + 20: i = mop2(MOP_X3, S2, S2);
      L_ADD + 21: i = mop3(MOP_ADD, AZ3, S1, S2);
      L_ADD + 22: i = mop3(MOP_SUB, S1, S1, S2);
      L_ADD + 23: i = mop2(MOP_X4, AY3, AY3);
      L_ADD + 24: i = mop2(MOP_X3, AY3, AY3);
      L_ADD + 25: i = mop3(MOP_MUL, AX3, S4, AY3);
      L_ADD + 26: i = mop3(MOP_MUL, S2, S3, S1);
      L_ADD + 27: i = mop3(MOP_SUB, AX3, S2, AX3);
      L_ADD + 28: i = mop3(MOP_MUL, AY3, AY3, S0);
      L_ADD + 29: i = mop3(MOP_MUL, S1, S1, AZ3);
      L_ADD + 30: i = mop3(MOP_ADD, AY3, S1, AY3);
      L_ADD + 31: i = mop3(MOP_MUL, S0, S0, S3);
      L_ADD + 32: i = mop3(MOP_MUL, AZ3, AZ3, S4);
      L_ADD + 33: i = mop3(MOP_ADD, AZ3, AZ3, S0);
      L_ADD + 34: i = ret();

      // JACOBIAN DOUBLING IN PLACE, squares as (a + 0)(a - 0)
      L_DBL + 0:  i = mop3(MOP_MUL_SD, DA, JX, K_ZERO);
      L_DBL + 1:  i = mop3(MOP_MUL_SD, DB, JY, K_ZERO);
      L_DBL + 2:  i = mop3(MOP_MUL_SD, DC, DB, K_ZERO);
      L_DBL + 3:  i = mop3(MOP_ADD, DT, JX, DB);
      L_DBL + 4:  i = mop3(MOP_MUL_SD, DT, DT, K_ZERO);
      L_DBL + 5:  i = mop3(MOP_SUB, DT, DT, DA);
      L_DBL + 6:  i = mop3(MOP_SUB, DT, DT, DC);
      L_DBL + 7:  i = mop2(MOP_X2, DD, DT);
      L_DBL + 8:  i = mop2(MOP_X3, DE, DA);
      L_DBL + 9:  i = mop3(MOP_MUL_SD, DF, DE, K_ZERO);
      L_DBL + 10: i = mop3(MOP_MUL, JZ, JY, JZ);
      L_DBL + 11: i = mop2(MOP_X2, JZ, JZ);
      L_DBL + 12: i = mop2(MOP_X2, DT, DD);
      L_DBL + 13: i = mop3(MOP_SUB, JX, DF, DT);
      L_DBL + 14: i = mop3(MOP_SUB, DT, DD, JX);
      L_DBL + 15: i = mop3(MOP_MUL, JY, DE, DT);
      L_DBL + 16: i = mop2(MOP_X8, DC, DC);
      L_DBL + 17: i = mop3(MOP_SUB, JY, JY, DC);
      L_DBL + 18: i = ret();

      // LADDER: Jacobian [|x|] of the base (AX2, AY2, AZ2)
      L_LADDER + 0:  i = mop3(MOP_MUL_SD, S0, AZ2, K_ZERO);
      L_LADDER + 1:  i = mop3(MOP_MUL, JX, AX2, AZ2);
      L_LADDER + 2:  i = mop3(MOP_MUL, JY, AY2, S0);
      L_LADDER + 3:  i = cond(mop2(MOP_MOV, JZ, AZ2), COND_ZERO, F_INF);
      L_LADDER + 4:  i = sel(mop3(MOP_SEL, JX, K_ONE, JX), F_INF);
      L_LADDER + 5:  i = sel(mop3(MOP_SEL, JY, K_ONE, JY), F_INF);
      L_LADDER + 6:  i = exp_init(EXP_X_ABS);
      L_LADDER + 7:  i = exp_step(L_LADDER + 23);
      L_LADDER + 8:  i = exp_step(L_LADDER + 23);
      L_LADDER + 9:  i = call(L_DBL);
      L_LADDER + 10: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b0, L_LADDER + 9);

      // Add the base by way of homogeneous coordinates, kept inline to save a stack entry.
      L_LADDER + 11: i = skip_zero(mop3(MOP_MUL_SD, S0, JZ, K_ZERO));
      L_LADDER + 12: i = skip_zero(mop3(MOP_MUL, AX1, JX, JZ));
      L_LADDER + 13: i = skip_zero(mop3(MOP_MUL, AZ1, S0, JZ));
      L_LADDER + 14: i = skip_zero(mop2(MOP_MOV, AY1, JY));
      L_LADDER + 15: i = skip_zero(call(L_ADD));
      L_LADDER + 16: i = skip_zero(mop3(MOP_MUL_SD, S0, AZ3, K_ZERO));
      L_LADDER + 17: i = skip_zero(mop3(MOP_MUL, JX, AX3, AZ3));
      L_LADDER + 18: i = skip_zero(mop3(MOP_MUL, JY, AY3, S0));

      // A zero Z would give (0, 0, 0), so infinity is rewritten as (1, 1, 0).
      L_LADDER + 19: i = skip_zero(cond(mop2(MOP_MOV, JZ, AZ3), COND_ZERO, F_INF));
      L_LADDER + 20: i = skip_zero(sel(mop3(MOP_SEL, JX, K_ONE, JX), F_INF));
      L_LADDER + 21: i = skip_zero(sel(mop3(MOP_SEL, JY, K_ONE, JY), F_INF));
      L_LADDER + 22: i = jump(L_LADDER + 8);
      L_LADDER + 23: i = ret();

      // POWER of W1, exponent position set by the caller, result in ACC
      L_POW + 0: i = mop3(MOP_MUL_SD, WSQ, W1, K_ZERO);
      L_POW + 1: i = mop3(MOP_MUL, W3, W1, WSQ);
      L_POW + 2: i = mop3(MOP_MUL, W5, W3, WSQ);
      L_POW + 3: i = mop3(MOP_MUL, W7, W5, WSQ);
      L_POW + 4: i = exp_step(L_POW + 9);
      L_POW + 5: i = offset(mop2(MOP_MOV, ACC, W1), OFS_NONE, OFS_DIGIT_FP, OFS_NONE);
      L_POW + 6: i = exp_step(L_POW + 9);
      L_POW + 7: i = loop(mop3(MOP_MUL_SD, ACC, ACC, K_ZERO), 1'b0, L_POW + 7);
      L_POW + 8: begin
        i = offset(mop3(MOP_MUL, ACC, ACC, W1), OFS_NONE, OFS_NONE, OFS_DIGIT_FP);
        i = then_jump(skip_zero(i), L_POW + 6);
      end
      L_POW + 9: i = ret();

      // DECOMPRESSION of the raw x in PX with the sign in F_SIGN, leaves (x, y, 1) in P.
      // The second pass loads the sign only. Infinity keys were failed by the screen, so x = 0
      // here is the point (0, 2) of order 3, which the subgroup check rejects. A key rewritten
      // to the infinity encoding between the two passes therefore completes NOT_IN_SUBGROUP.
      L_DECOMPRESS + 0: i = mop3(MOP_MUL, PX, PX, K_R2);
      L_DECOMPRESS + 1: i = mop3(MOP_MUL_SD, TMP, PX, K_ZERO);
      L_DECOMPRESS + 2: i = mop3(MOP_MUL, TMP, TMP, PX);
      L_DECOMPRESS + 3: i = mop3(MOP_ADD, W1, TMP, K_B);
      L_DECOMPRESS + 4: i = exp_init(EXP_SQRT_FP);
      L_DECOMPRESS + 5: i = call(L_POW);

      // the root must square back to x^3 + 4
      L_DECOMPRESS + 6: i = mop3(MOP_MUL_SD, TMP, ACC, K_ZERO);
      L_DECOMPRESS + 7: i = cond(mop3(MOP_SUB, TMP, TMP, W1), COND_ZERO, F_OK);

      // negate unless the canonical root is above (p-1)/2 exactly when the sign bit is set
      L_DECOMPRESS + 8:  i = cond(mop3(MOP_MUL, CAN, ACC, K_RAW_ONE), COND_HIGH, F_HIGH);
      L_DECOMPRESS + 9:  i = flag_op(F_HIGH, F_HIGH, F_SIGN, TRUTH_XOR);
      L_DECOMPRESS + 10: i = mop2(MOP_NEG, TMP, ACC);
      L_DECOMPRESS + 11: i = sel(mop3(MOP_SEL, PY, TMP, ACC), F_HIGH);
      L_DECOMPRESS + 12: i = mop2(MOP_MOV, PZ, K_ONE);
      L_DECOMPRESS + 13: i = branch(F_OK, 1'b0, L_FAIL_CURVE);
      L_DECOMPRESS + 14: i = ret();

      // CURVE CHECK of a raw affine key in PX, PY with infinity in F_INF
      L_CHECK_AFFINE + 0:  i = branch(F_INF, 1'b1, L_FAIL_INF);
      L_CHECK_AFFINE + 1:  i = mop3(MOP_MUL, PX, PX, K_R2);
      L_CHECK_AFFINE + 2:  i = mop3(MOP_MUL, PY, PY, K_R2);
      L_CHECK_AFFINE + 3:  i = mop3(MOP_MUL_SD, TMP, PX, K_ZERO);
      L_CHECK_AFFINE + 4:  i = mop3(MOP_MUL, TMP, TMP, PX);
      L_CHECK_AFFINE + 5:  i = mop3(MOP_ADD, TMP, TMP, K_B);
      L_CHECK_AFFINE + 6:  i = mop3(MOP_MUL_SD, CAN, PY, K_ZERO);
      L_CHECK_AFFINE + 7:  i = cond(mop3(MOP_SUB, CAN, CAN, TMP), COND_ZERO, F_OK);
      L_CHECK_AFFINE + 8:  i = mop2(MOP_MOV, PZ, K_ONE);
      L_CHECK_AFFINE + 9:  i = branch(F_OK, 1'b0, L_FAIL_CURVE);
      L_CHECK_AFFINE + 10: i = ret();

      // SUBGROUP CHECK [x^2]P = -sigma(P) = (beta X : -Y : Z), infinity rejected
      L_SIGMA + 0:  i = mop2(MOP_MOV, AX2, PX);
      L_SIGMA + 1:  i = mop2(MOP_MOV, AY2, PY);
      L_SIGMA + 2:  i = mop2(MOP_MOV, AZ2, PZ);
      L_SIGMA + 3:  i = call(L_LADDER);
      L_SIGMA + 4:  i = mop3(MOP_MUL_SD, S0, JZ, K_ZERO);
      L_SIGMA + 5:  i = mop3(MOP_MUL, AX2, JX, JZ);
      L_SIGMA + 6:  i = mop3(MOP_MUL, AZ2, S0, JZ);
      L_SIGMA + 7:  i = mop2(MOP_MOV, AY2, JY);
      L_SIGMA + 8:  i = call(L_LADDER);
      L_SIGMA + 9:  i = mop3(MOP_MUL, TX, PX, K_BETA);
      L_SIGMA + 10: i = mop2(MOP_NEG, TY, PY);

      // Jacobian against homogeneous: X1 Z2 = X2 Z1^2 and Y1 Z2 = Y2 Z1^3
      L_SIGMA + 11: i = mop3(MOP_MUL_SD, S0, JZ, K_ZERO);
      L_SIGMA + 12: i = mop3(MOP_MUL, S1, S0, JZ);
      L_SIGMA + 13: i = mop3(MOP_MUL, S2, JX, PZ);
      L_SIGMA + 14: i = mop3(MOP_MUL, S3, TX, S0);
      L_SIGMA + 15: i = mop3(MOP_MUL, S4, JY, PZ);
      L_SIGMA + 16: i = mop3(MOP_MUL, S1, TY, S1);
      L_SIGMA + 17: i = cond(mop3(MOP_SUB, S2, S2, S3), COND_ZERO, F_EQX);
      L_SIGMA + 18: i = cond(mop3(MOP_SUB, S4, S4, S1), COND_ZERO, F_EQY);
      L_SIGMA + 19: i = cond(mop2(MOP_MOV, S0, JZ), COND_ZERO, F_ZINF);
      L_SIGMA + 20: i = flag_op(F_EQX, F_EQX, F_EQY, TRUTH_AND);
      L_SIGMA + 21: i = flag_op(F_EQX, F_EQX, F_ZINF, TRUTH_AND_NOT);
      L_SIGMA + 22: i = branch(F_EQX, 1'b0, L_FAIL_SUB);
      L_SIGMA + 23: i = ret();

      // REJECTIONS
      L_FAIL + 0: i = fail(ST_INFINITY);
      L_FAIL + 1: i = fail(ST_NOT_ON_CURVE);
      L_FAIL + 2: i = fail(ST_NOT_IN_SUBGROUP);

      // SCREEN: infinity check and Legendre symbol of x^3 + 4 for each compressed key
      L_SCREEN + 0: i = set_loop_count(1'b1);
      L_SCREEN + 1: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_SCREEN_SLOTS);
      L_SCREEN + 2: i = done();

      L_SCREEN_KEY + 0: i = branch(F_INF, 1'b1, L_FAIL_INF);
      L_SCREEN_KEY + 1: i = mop3(MOP_MUL, SX, SX, K_R2);
      L_SCREEN_KEY + 2: i = mop3(MOP_MUL_SD, SR, SX, K_ZERO);
      L_SCREEN_KEY + 3: i = mop3(MOP_MUL, SR, SR, SX);
      L_SCREEN_KEY + 4: i = mop3(MOP_ADD, SR, SR, K_B);
      L_SCREEN_KEY + 5: i = mop2(MOP_LEGENDRE, NO_OPND, SR);
      L_SCREEN_KEY + 6: i = ret();

      // AFFINE SCREEN
      // Keys are tested raw. A product of raw values carries a factor 1/R, so both sides of
      // y^2 = x^3 + 4 come out scaled by 1/R^2, and b is scaled to match once per routine.
      // Keeping the keys raw saves one product on the path to each branch.
      L_SCREEN_A + 0: i = set_loop_count(1'b1);
      L_SCREEN_A + 1: i = mop3(MOP_MUL, SB, K_B, K_RAW_ONE);
      L_SCREEN_A + 2: i = mop3(MOP_MUL, SB, SB, K_RAW_ONE);
      L_SCREEN_A + 3: i = mop3(MOP_MUL, SB, SB, K_RAW_ONE);
      L_SCREEN_A + 4: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_SCREEN_PAIRS);
      L_SCREEN_A + 5: i = done();

      L_SCREEN_REJECT + 0: i = branch(F_INF, 1'b1, L_FAIL_INF);
      L_SCREEN_REJECT + 1: i = fail(ST_NOT_ON_CURVE);

      // DECOMPRESSION AND SUBGROUP CHECK OF ONE KEY
      // A compressed key is screened before DECOMP, PAIR_KEY or AGGREGATE, and only the screen
      // reads its infinity bit.
      L_DECOMP + 0: i = wait_lb(1 << KeySlot);
      L_DECOMP + 1: i = cond(mop2(MOP_LOAD, PX, lb_opnd(KeySlot)), COND_SIGN, F_SIGN);
      L_DECOMP + 2: i = call(L_DECOMPRESS);
      L_DECOMP + 3: i = done();

      L_SUBGROUP + 0: i = call(L_SIGMA);
      L_SUBGROUP + 1: i = done();

      // KEY OF A PAIR, checked and stored as P
      L_PAIR_KEY_C + 0: i = wait_lb(1 << KeySlot);
      L_PAIR_KEY_C + 1: i = cond(mop2(MOP_LOAD, PX, lb_opnd(KeySlot)), COND_SIGN, F_SIGN);
      L_PAIR_KEY_C + 2: i = call(L_DECOMPRESS);
      L_PAIR_KEY_C + 3: i = call(L_SIGMA);
      L_PAIR_KEY_C + 4: i = jump(L_STORE_P);

      L_PAIR_KEY_A + 0: i = wait_lb(3 << KeySlot);
      L_PAIR_KEY_A + 1: i = cond(mop2(MOP_LOAD, PX, lb_opnd(KeySlot)), COND_INF, F_INF);
      L_PAIR_KEY_A + 2: i = mop2(MOP_LOAD, PY, lb_opnd(KeySlot + 1));
      L_PAIR_KEY_A + 3: i = call(L_CHECK_AFFINE);

      L_STORE_P + 0:
      i = offset(mop2(MOP_STORE, pair_opnd(PW_PX), PX), OFS_PAIR, OFS_NONE, OFS_NONE);
      L_STORE_P + 1:
      i = offset(mop2(MOP_STORE, pair_opnd(PW_PY), PY), OFS_PAIR, OFS_NONE, OFS_NONE);
      L_STORE_P + 2: i = done();

      // AFFINE AGGREGATE into P, then stored
      L_AFFINE + 0: i = mop2(MOP_MOV, W1, AGZ);
      L_AFFINE + 1: i = exp_init(EXP_INVERSE);
      L_AFFINE + 2: i = call(L_POW);
      L_AFFINE + 3: i = mop3(MOP_MUL, PX, AGX, ACC);
      L_AFFINE + 4: i = mop3(MOP_MUL, PY, AGY, ACC);
      L_AFFINE + 5: i = jump(L_STORE_P);

      // AGGREGATION: each format has its own tree, so that no branch picks the block
      L_AGG_A + 0: i = call(L_AGG_INIT);
      L_AGG_A + 1: i = jump(L_TREE_A + 7 * 3);
      L_AGG_C + 0: i = call(L_AGG_INIT);
      L_AGG_C + 1: i = jump(L_TREE_C + 7 * 3);

      // empty levels, keys counted down in loop counter 1
      L_AGG_INIT + 0:  i = set_loop_count(1'b1);
      L_AGG_INIT + 1:  i = flag_op(F_REJECTED, F_REJECTED, F_REJECTED, 4'b0000);
      L_AGG_INIT + 2:  i = flag_op(F_FIRST_INF, F_FIRST_INF, F_FIRST_INF, 4'b0000);
      L_AGG_INIT + 24: i = ret();

      // The keys ran out: the return stack is dropped and every level joins the carry.
      L_EXIT + 0: i = mop2(MOP_MOV, AX2, K_ZERO);
      L_EXIT + 1: i = mop2(MOP_MOV, AY2, K_ONE);
      L_EXIT + 2: i = mop2(MOP_MOV, AZ2, K_ZERO);

      // A rejected key decides the status before an aggregate at infinity.
      L_RESULT + 0: i = mop2(MOP_MOV, AGX, AX2);
      L_RESULT + 1: i = mop2(MOP_MOV, AGY, AY2);
      L_RESULT + 2: i = cond(mop2(MOP_MOV, AGZ, AZ2), COND_ZERO, F_INF);
      L_RESULT + 3: i = branch(F_FIRST_INF, 1'b1, L_FAIL_INF);
      L_RESULT + 4: i = branch(F_REJECTED, 1'b1, L_FAIL_CURVE);
      L_RESULT + 5: i = branch(F_INF, 1'b1, L_FAIL_INF);
      L_RESULT + 6: i = done();

      L_ADD_CARRY + 0: i = call(L_ADD);
      L_ADD_CARRY + 1: i = mop2(MOP_MOV, AX2, AX3);
      L_ADD_CARRY + 2: i = mop2(MOP_MOV, AY2, AY3);
      L_ADD_CARRY + 3: i = mop2(MOP_MOV, AZ2, AZ3);
      L_ADD_CARRY + 4: i = ret();

      // KEY CHECKS of the aggregation, the key left in the carry
      L_TAIL_C + 0: i = call(L_DECOMPRESS);
      L_TAIL_C + 1: i = call(L_SIGMA);
      L_TAIL_C + 2: i = mop2(MOP_MOV, AX2, PX);
      L_TAIL_C + 3: i = mop2(MOP_MOV, AY2, PY);
      L_TAIL_C + 4: i = mop2(MOP_MOV, AZ2, PZ);
      L_TAIL_C + 5: i = ret();

      // Affine keys are checked in the carry without a branch. Their rejections gather in
      // F_REJECTED and F_FIRST_INF and fail the job once the keys are summed, which spares
      // the context a queue drain per key.
      L_TAIL_A + 0: i = mop3(MOP_MUL, AX2, AX2, K_R2);
      L_TAIL_A + 1: i = mop3(MOP_MUL, AY2, AY2, K_R2);
      L_TAIL_A + 2: i = mop3(MOP_MUL_SD, TMP, AX2, K_ZERO);
      L_TAIL_A + 3: i = mop3(MOP_MUL, TMP, TMP, AX2);
      L_TAIL_A + 4: i = mop3(MOP_ADD, TMP, TMP, K_B);
      L_TAIL_A + 5: i = mop3(MOP_MUL_SD, CAN, AY2, K_ZERO);
      L_TAIL_A + 6: i = cond(mop3(MOP_SUB, CAN, CAN, TMP), COND_ZERO, F_OK);
      L_TAIL_A + 7: i = mop2(MOP_MOV, AZ2, K_ONE);

      // rejected = infinity or off the curve, kept in F_OK
      L_TAIL_A + 8:  i = flag_op(F_OK, F_INF, F_OK, TruthOrNot);
      L_TAIL_A + 9:  i = flag_op(F_INF, F_INF, F_REJECTED, TRUTH_AND_NOT);
      L_TAIL_A + 10: i = flag_op(F_FIRST_INF, F_FIRST_INF, F_INF, TRUTH_OR);
      L_TAIL_A + 11: i = flag_op(F_REJECTED, F_REJECTED, F_OK, TRUTH_OR);
      L_TAIL_A + 12: i = ret();

      // COMPLETE ADDITION IN PLACE, in order of need for in-order issue
      L_HADD + 0:  i = mop3(MOP_MUL, QT0, AX1, AX2);
      L_HADD + 1:  i = mop3(MOP_MUL, QT2, AZ1, AZ2);
      L_HADD + 2:  i = mop3(MOP_MUL, QT1, AY1, AY2);
      L_HADD + 3:  i = mop3(MOP_ADD, QXZ1, AX1, AZ1);
      L_HADD + 4:  i = mop3(MOP_ADD, QXZ2, AX2, AZ2);
      L_HADD + 5:  i = mop3(MOP_ADD, QXY1, AX1, AY1);
      L_HADD + 6:  i = mop3(MOP_ADD, QXY2, AX2, AY2);
      L_HADD + 7:  i = mop3(MOP_ADD, QYZ1, AY1, AZ1);
      L_HADD + 8:  i = mop3(MOP_ADD, QYZ2, AY2, AZ2);
      L_HADD + 9:  i = mop3(MOP_MUL, QPXZ, QXZ1, QXZ2);
      L_HADD + 10: i = mop3(MOP_MUL, QPXY, QXY1, QXY2);
      L_HADD + 11: i = mop3(MOP_MUL, QPYZ, QYZ1, QYZ2);
      L_HADD + 12: i = mop3(MOP_ADD, QT02, QT0, QT2);
      L_HADD + 13: i = mop2(MOP_X3, QT0X3, QT0);
      L_HADD + 14: i = mop2(MOP_X4, QT2X4, QT2);
      L_HADD + 15: i = mop3(MOP_ADD, QT01, QT0, QT1);
      L_HADD + 16: i = mop3(MOP_ADD, QT12, QT1, QT2);
      L_HADD + 17: i = mop3(MOP_SUB, QY3, QPXZ, QT02);
      L_HADD + 18: i = mop2(MOP_X3, QT2X12, QT2X4);
      L_HADD + 19: i = mop3(MOP_SUB, QT3, QPXY, QT01);
      L_HADD + 20: i = mop2(MOP_X4, QY3X4, QY3);
      L_HADD + 21: i = mop3(MOP_SUB, QT4, QPYZ, QT12);
      L_HADD + 22: i = mop3(MOP_ADD, QZ3, QT1, QT2X12);
      L_HADD + 23: i = mop3(MOP_SUB, QT1M, QT1, QT2X12);
      L_HADD + 24: i = mop2(MOP_X3, QY3X12, QY3X4);
      L_HADD + 25: i = mop3(MOP_MUL, QZB, QT0X3, QT3);
      L_HADD + 26: i = mop3(MOP_MUL, QXA, QT3, QT1M);
      L_HADD + 27: i = mop3(MOP_MUL, QZA, QZ3, QT4);
      L_HADD + 28: i = mop3(MOP_MUL_SD, QYB, QT1, QT2X12);
      L_HADD + 29: i = mop3(MOP_MUL, QXB, QT4, QY3X12);
      L_HADD + 30: i = mop3(MOP_MUL, QYA, QY3X12, QT0X3);
      L_HADD + 31: i = mop3(MOP_ADD, AZ1, QZA, QZB);
      L_HADD + 32: i = mop3(MOP_SUB, AX1, QXA, QXB);
      L_HADD + 33: i = mop3(MOP_ADD, AY1, QYA, QYB);
      L_HADD + 34: i = ret();

      // HOMOGENEOUS DOUBLING IN PLACE, complete on E1
      // X3 = 2 X Y (Y^2 - 36 Z^2), Y3 = (Y^2 - 36 Z^2)(Y^2 + 12 Z^2) + 96 Y^2 Z^2, Z3 = 8 Y^3 Z.
      // The preparation for the next doubling is issued before the last add, so that it waits on
      // Z3 while Y3 completes.
      L_HDBL + 0:  i = mop3(MOP_MUL_SD, HU, AY1, K_ZERO);
      L_HDBL + 1:  i = mop3(MOP_MUL, HM, AX1, AY1);
      L_HDBL + 2:  i = mop3(MOP_MUL, HW, AY1, ZX8);
      L_HDBL + 3:  i = mop2(MOP_X3, VX3, V);
      L_HDBL + 4:  i = mop2(MOP_X8, VX8, V);
      L_HDBL + 5:  i = mop3(MOP_MUL, AZ1, HU, HW);
      L_HDBL + 6:  i = mop3(MOP_MUL, HYB, HU, VX8);
      L_HDBL + 7:  i = mop3(MOP_ADD, HS, HU, V);
      L_HDBL + 8:  i = mop3(MOP_SUB, HT, HU, VX3);
      L_HDBL + 9:  i = mop3(MOP_MUL_DBL, AX1, HM, HT);
      L_HDBL + 10: i = mop3(MOP_MUL, HYA, HT, HS);
      L_HDBL + 11: i = mop2(MOP_X4, ZX4, AZ1);
      L_HDBL + 12: i = mop2(MOP_X3, ZX3, AZ1);
      L_HDBL + 13: i = mop2(MOP_X8, ZX8, AZ1);
      L_HDBL + 14: i = mop3(MOP_MUL, V, ZX4, ZX3);
      L_HDBL + 15: i = mop3(MOP_ADD, AY1, HYA, HYB);
      L_HDBL + 16: i = ret();

      L_HPREP + 0: i = mop2(MOP_X4, ZX4, AZ1);
      L_HPREP + 1: i = mop2(MOP_X3, ZX3, AZ1);
      L_HPREP + 2: i = mop2(MOP_X8, ZX8, AZ1);
      L_HPREP + 3: i = mop3(MOP_MUL, V, ZX4, ZX3);
      L_HPREP + 4: i = ret();

      // HOMOGENEOUS LADDER: A1 = [|x|] of the base in A2
      L_HLADDER + 0:  i = exp_init(EXP_X_ABS);
      L_HLADDER + 1:  i = exp_step(L_HLADDER + 12);
      L_HLADDER + 2:  i = mop2(MOP_MOV, AX1, AX2);
      L_HLADDER + 3:  i = mop2(MOP_MOV, AY1, AY2);
      L_HLADDER + 4:  i = mop2(MOP_MOV, AZ1, AZ2);
      L_HLADDER + 5:  i = call(L_HPREP);
      L_HLADDER + 6:  i = exp_step(L_HLADDER + 12);
      L_HLADDER + 7:  i = call(L_HDBL);
      L_HLADDER + 8:  i = loop(ctrl(SEQ_NOP, 0, 0), 1'b0, L_HLADDER + 7);
      L_HLADDER + 9:  i = skip_zero(call(L_HADD));
      L_HLADDER + 10: i = skip_zero(call(L_HPREP));
      L_HLADDER + 11: i = jump(L_HLADDER + 6);
      L_HLADDER + 12: i = ret();

      // HASH OUTPUT: h_eff (P0 + P1) = P + [|x|]P
      L_HASH_OUT + 0: i = mop2(MOP_MOV, AX2, IMAGE1_X);
      L_HASH_OUT + 1: i = mop2(MOP_MOV, AY2, IMAGE1_Y);
      L_HASH_OUT + 2: i = mop2(MOP_MOV, AZ2, IMAGE1_Z);
      L_HASH_OUT + 3: i = call(L_HADD);

      // the sum stays in A2 through the ladder
      L_HASH_OUT + 4: i = mop2(MOP_MOV, AX2, AX1);
      L_HASH_OUT + 5: i = mop2(MOP_MOV, AY2, AY1);
      L_HASH_OUT + 6: i = mop2(MOP_MOV, AZ2, AZ1);
      L_HASH_OUT + 7: i = call(L_HLADDER);
      L_HASH_OUT + 8: i = call(L_HADD);

      // 1/Z is taken out of Montgomery form first, so that each coordinate needs one product.
      // At infinity 1/Z is 0 and both words are stored as 0.
      L_HASH_OUT + 9:  i = mop2(MOP_MOV, W1, AZ1);
      L_HASH_OUT + 10: i = exp_init(EXP_INVERSE);
      L_HASH_OUT + 11: i = call(L_POW);
      L_HASH_OUT + 12: i = mop3(MOP_MUL, ZINV, ACC, K_RAW_ONE);
      L_HASH_OUT + 13: i = mop3(MOP_MUL, OX, AX1, ZINV);
      L_HASH_OUT + 14: i = mop3(MOP_MUL, OY, AY1, ZINV);
      L_HASH_OUT + 15: i = mop2(MOP_STORE, out_opnd(0), OX);
      L_HASH_OUT + 16: i = mop2(MOP_STORE, out_opnd(1), OY);
      L_HASH_OUT + 17: i = done();

      // BATCH KEY: [r] pk by 2-bit windows over P, 2P and 3P, from and back to P of the pair
      L_BATCH_KEY + 0:
      i = offset(mop2(MOP_LOAD, AX1, pair_opnd(PW_PX)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_KEY + 1:
      i = offset(mop2(MOP_LOAD, AY1, pair_opnd(PW_PY)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_KEY + 2: i = mop2(MOP_MOV, AZ1, K_ONE);
      L_BATCH_KEY + 3: i = mop2(MOP_MOV, multiple(1, 0), AX1);
      L_BATCH_KEY + 4: i = mop2(MOP_MOV, multiple(1, 1), AY1);
      L_BATCH_KEY + 5: i = mop2(MOP_MOV, multiple(1, 2), K_ONE);
      L_BATCH_KEY + 6: i = mop2(MOP_MOV, AX2, AX1);
      L_BATCH_KEY + 7: i = mop2(MOP_MOV, AY2, AY1);
      L_BATCH_KEY + 8: i = mop2(MOP_MOV, AZ2, K_ONE);
      L_BATCH_KEY + 9: i = call(L_HPREP);
      L_BATCH_KEY + 10: i = call(L_HDBL);
      L_BATCH_KEY + 11: i = mop2(MOP_MOV, multiple(2, 0), AX1);
      L_BATCH_KEY + 12: i = mop2(MOP_MOV, multiple(2, 1), AY1);
      L_BATCH_KEY + 13: i = mop2(MOP_MOV, multiple(2, 2), AZ1);
      L_BATCH_KEY + 14: i = call(L_HADD);
      L_BATCH_KEY + 15: i = mop2(MOP_MOV, multiple(3, 0), AX1);
      L_BATCH_KEY + 16: i = mop2(MOP_MOV, multiple(3, 1), AY1);
      L_BATCH_KEY + 17: i = mop2(MOP_MOV, multiple(3, 2), AZ1);

      // The table is built before the wait, so that a late scalar costs the ladder alone. Bit 63
      // is always set, so the top window is never zero and starts the accumulator.
      L_BATCH_KEY + 18: i = exp_init(0);
      L_BATCH_KEY + 19: i = wait_scalar();
      L_BATCH_KEY + 20: i = scalar_step(L_BATCH_AFFINE);
      L_BATCH_KEY + 21: i = offset(mop2(MOP_MOV, AX1, MX), OFS_NONE, OFS_SCALAR, OFS_NONE);
      L_BATCH_KEY + 22: i = offset(mop2(MOP_MOV, AY1, MY), OFS_NONE, OFS_SCALAR, OFS_NONE);
      L_BATCH_KEY + 23: i = offset(mop2(MOP_MOV, AZ1, MZ), OFS_NONE, OFS_SCALAR, OFS_NONE);
      L_BATCH_KEY + 24: i = call(L_HPREP);

      // the addend is copied ahead of the doublings, which leave A2 alone
      L_BATCH_WINDOW + 0: i = scalar_step(L_BATCH_AFFINE);
      L_BATCH_WINDOW + 1:
      i = skip_zero(offset(mop2(MOP_MOV, AX2, MX), OFS_NONE, OFS_SCALAR, OFS_NONE));
      L_BATCH_WINDOW + 2:
      i = skip_zero(offset(mop2(MOP_MOV, AY2, MY), OFS_NONE, OFS_SCALAR, OFS_NONE));
      L_BATCH_WINDOW + 3:
      i = skip_zero(offset(mop2(MOP_MOV, AZ2, MZ), OFS_NONE, OFS_SCALAR, OFS_NONE));
      L_BATCH_WINDOW + 4: i = call(L_HDBL);
      L_BATCH_WINDOW + 5: i = call(L_HDBL);
      L_BATCH_WINDOW + 6: i = skip_zero(call(L_HADD));
      L_BATCH_WINDOW + 7: i = skip_zero(call(L_HPREP));
      L_BATCH_WINDOW + 8: i = jump(L_BATCH_WINDOW);

      // A key of small order outside G1 can scale to infinity, which fails before the STOREs.
      L_BATCH_AFFINE + 0: i = cond(mop2(MOP_MOV, W1, AZ1), COND_ZERO, F_INF);
      L_BATCH_AFFINE + 1: i = exp_init(EXP_INVERSE);
      L_BATCH_AFFINE + 2: i = call(L_POW);
      L_BATCH_AFFINE + 3: i = mop3(MOP_MUL, PX, AX1, ACC);
      L_BATCH_AFFINE + 4: i = mop3(MOP_MUL, PY, AY1, ACC);
      L_BATCH_AFFINE + 5: i = branch(F_INF, 1'b1, L_FAIL_INF);
      L_BATCH_AFFINE + 6: i = jump(L_STORE_P);

      // Each word of a repeated block is matched against the address. The table is filled at
      // elaboration, so none of these compares is built.
      default: begin
        i = fail(ST_INVALID);

        // compressed screen, 5 per slot
        for (int unsigned key = 0; key < 8; key++) begin
          for (int unsigned step = 0; step < 5; step++) begin
            if (a == L_SCREEN_SLOTS + 5 * key + step) i = screen_slot(key, step);
          end
        end

        // affine screen, 13 per slot pair
        for (int unsigned key = 0; key < 4; key++) begin
          for (int unsigned step = 0; step < 13; step++) begin
            if (a == L_SCREEN_PAIRS + 13 * key + step) i = screen_pair(key, step);
          end
        end

        // empty levels and their sums
        for (int unsigned level = 0; level < Levels; level++) begin
          if (a == L_AGG_INIT + 3 + 3 * level) i = mop2(MOP_MOV, level_x(level), K_ZERO);
          if (a == L_AGG_INIT + 4 + 3 * level) i = mop2(MOP_MOV, level_y(level), K_ONE);
          if (a == L_AGG_INIT + 5 + 3 * level) i = mop2(MOP_MOV, level_z(level), K_ZERO);
          if (a == L_FINISH + level) i = call(L_ADD_LEVEL + 7 * level);
          for (int unsigned step = 0; step < 7; step++) begin
            if (a == L_ADD_LEVEL + 7 * level + step) i = add_level(level, step);
          end
        end

        // aggregation tree
        for (int unsigned level = 3; level < Levels; level++) begin
          for (int unsigned step = 0; step < 7; step++) begin
            if (a == L_TREE_C + 7 * (level - 3) + step) i = tree(level, L_TREE_C, L_BLOCK_C, step);
            if (a == L_TREE_A + 7 * (level - 3) + step) i = tree(level, L_TREE_A, L_BLOCK_A, step);
          end
        end

        // blocks of eight keys
        for (int unsigned step = 0; step < 37; step++) begin
          if (a == L_BLOCK_C + step) i = block(step, L_KEY_C, 5, 8);
          if (a == L_BLOCK_A + step) i = block(step, L_KEY_A, 5, 4);
        end

        // key fetch, 5 per slot or slot pair
        for (int unsigned key = 0; key < 8; key++) begin
          for (int unsigned step = 0; step < 5; step++) begin
            if (a == L_KEY_C + 5 * key + step) i = key_compressed(key, step);
            if (key < 4 && a == L_KEY_A + 5 * key + step) i = key_affine(key, step);
          end
        end
      end
    endcase
    return i;
  endfunction

  // TABLE
  function automatic hbv_seq_rom_t g1_rom_table();
    hbv_seq_rom_t words;
    for (int unsigned a = 0; a < ROM_WORDS; a++) words[a] = g1_rom(PC_W'(a));
    return words;
  endfunction

endpackage

// Microcode of the G2 unit, read as a table filled at elaboration.
package hbv_g2_microcode_pkg;

  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;

  // REGISTERS
  // addition operands and result, homogeneous projective
  localparam hbv_opnd_t AX1 = reg_opnd(0);
  localparam hbv_opnd_t AY1 = reg_opnd(2);
  localparam hbv_opnd_t AZ1 = reg_opnd(4);
  localparam hbv_opnd_t AX2 = reg_opnd(6);  // also the ladder base
  localparam hbv_opnd_t AY2 = reg_opnd(8);
  localparam hbv_opnd_t AZ2 = reg_opnd(10);
  localparam hbv_opnd_t AX3 = reg_opnd(12);
  localparam hbv_opnd_t AY3 = reg_opnd(14);
  localparam hbv_opnd_t AZ3 = reg_opnd(16);
  localparam hbv_opnd_t S0 = reg_opnd(18);
  localparam hbv_opnd_t S1 = reg_opnd(20);
  localparam hbv_opnd_t S2 = reg_opnd(22);
  localparam hbv_opnd_t S3 = reg_opnd(24);
  localparam hbv_opnd_t S4 = reg_opnd(26);

  // ladder accumulator, Jacobian
  localparam hbv_opnd_t JX = reg_opnd(28);
  localparam hbv_opnd_t JY = reg_opnd(30);
  localparam hbv_opnd_t JZ = reg_opnd(32);

  // doubling temporaries, free while the ladder doubles
  localparam hbv_opnd_t DA = S0;
  localparam hbv_opnd_t DB = S1;
  localparam hbv_opnd_t DC = S2;
  localparam hbv_opnd_t DD = S3;
  localparam hbv_opnd_t DE = S4;
  localparam hbv_opnd_t DF = AX3;
  localparam hbv_opnd_t DT = AY3;

  // saved points, homogeneous projective, with P left by the map unit
  localparam hbv_opnd_t T1X = reg_opnd(34);
  localparam hbv_opnd_t T1Y = reg_opnd(36);
  localparam hbv_opnd_t T1Z = reg_opnd(38);
  localparam hbv_opnd_t T2X = reg_opnd(40);
  localparam hbv_opnd_t T2Y = reg_opnd(42);
  localparam hbv_opnd_t T2Z = reg_opnd(44);
  localparam hbv_opnd_t PX = reg_opnd(48);
  localparam hbv_opnd_t PY = reg_opnd(50);
  localparam hbv_opnd_t PZ = reg_opnd(52);
  localparam hbv_opnd_t T3X = reg_opnd(54);
  localparam hbv_opnd_t T3Y = reg_opnd(56);
  localparam hbv_opnd_t T3Z = reg_opnd(58);

  // inversion of the norm of Z, window table in every other register
  localparam hbv_opnd_t NORM = reg_opnd(46);
  localparam hbv_opnd_t NORM1 = reg_opnd(47);
  localparam hbv_opnd_t E1 = reg_opnd(34);
  localparam hbv_opnd_t E3 = reg_opnd(36);
  localparam hbv_opnd_t E5 = reg_opnd(38);
  localparam hbv_opnd_t E7 = reg_opnd(40);
  localparam hbv_opnd_t EACC = reg_opnd(35);
  localparam hbv_opnd_t ESQ = reg_opnd(37);

  // affine result
  localparam hbv_opnd_t ZI = reg_opnd(0);
  localparam hbv_opnd_t OX = reg_opnd(2);
  localparam hbv_opnd_t OY = reg_opnd(4);

  // decompression: window table in even pairs, accumulator in an odd one
  localparam hbv_opnd_t W1 = reg_opnd(0);
  localparam hbv_opnd_t ACC2 = reg_opnd(2);
  localparam hbv_opnd_t W3 = reg_opnd(4);
  localparam hbv_opnd_t W5 = reg_opnd(8);
  localparam hbv_opnd_t W7 = reg_opnd(12);
  localparam hbv_opnd_t RHS = reg_opnd(6);
  localparam hbv_opnd_t X0 = reg_opnd(10);
  localparam hbv_opnd_t ALPHA = reg_opnd(14);
  localparam hbv_opnd_t YR = reg_opnd(16);
  localparam hbv_opnd_t YI = reg_opnd(18);
  localparam hbv_opnd_t TMP = reg_opnd(20);
  localparam hbv_opnd_t SCR = reg_opnd(22);

  // screen
  localparam hbv_opnd_t SX = reg_opnd(0);
  localparam hbv_opnd_t SR = reg_opnd(2);
  localparam hbv_opnd_t SN = reg_opnd(4);
  localparam hbv_opnd_t SN1 = reg_opnd(5);

  // trusted affine key, x and y in one register pair for the store
  localparam hbv_opnd_t KX = reg_opnd(0);
  localparam hbv_opnd_t KY = reg_opnd(1);
  localparam hbv_opnd_t KRHS = reg_opnd(2);
  localparam hbv_opnd_t KLHS = reg_opnd(3);
  localparam hbv_opnd_t KB = reg_opnd(5);  // b scaled for raw keys

  // signature point, homogeneous projective, in the registers of P
  localparam hbv_opnd_t QX = PX;
  localparam hbv_opnd_t QY = PY;
  localparam hbv_opnd_t QZ = PZ;

  // Batch ladder: the accumulator in A1, the table of small multiples from TX up with one entry
  // of (X, Y, Z) every TableStride registers. Entry 0 holds the signature while the table is
  // built, and entries 1 to 3 hold [1], [2] and [3] times it.
  localparam int unsigned ScalarWindow = 2;
  localparam int unsigned TableStride = 8;
  localparam int unsigned TableBase = 30;
  localparam hbv_opnd_t TX = reg_opnd(TableBase);
  localparam hbv_opnd_t TY = reg_opnd(TableBase + 2);
  localparam hbv_opnd_t TZ = reg_opnd(TableBase + 4);

  // Every table X and Z sits in bank 2 and every Y in bank 0, opposite the accumulator, so
  // that the products of the table addition read without a port conflict.
  function automatic hbv_opnd_t table_entry(int unsigned entry, int unsigned coordinate);
    return reg_opnd(TableBase + TableStride * entry + 2 * coordinate);
  endfunction

  // in-place doubling of A1
  localparam hbv_opnd_t HT0 = S1;  // Y^2
  localparam hbv_opnd_t HT1 = S0;  // Y Z
  localparam hbv_opnd_t HT2 = S2;  // b3 Z^2
  localparam hbv_opnd_t HXY = S4;
  localparam hbv_opnd_t HX3 = AX3;
  localparam hbv_opnd_t HY3 = AY3;
  localparam hbv_opnd_t HXO = S3;

  // Screen of several signatures: signature k of a block of four has its own registers
  // and load-buffer slots.
  localparam int unsigned ScreenWords = 13;
  localparam int unsigned ScreenStride = 8;

  // Compressed signatures arrive with x.c0 in this slot and x.c1 in the next.
  localparam int unsigned SigSlot = 8;

  // A trusted affine key arrives with x in this slot and y in the next.
  localparam int unsigned KeySlot = 8;

  // FLAGS
  localparam logic [FLAG_W-1:0] F_INF = 3'd0;
  localparam logic [FLAG_W-1:0] F_SIGN = 3'd1;
  localparam logic [FLAG_W-1:0] F_M1 = 3'd2;  // alpha = -1
  localparam logic [FLAG_W-1:0] F_OK = 3'd3;  // root squares back
  localparam logic [FLAG_W-1:0] F_H1 = 3'd4;
  localparam logic [FLAG_W-1:0] F_Z1 = 3'd5;
  localparam logic [FLAG_W-1:0] F_H0 = 3'd6;
  localparam logic [FLAG_W-1:0] F_EQX = 3'd1;
  localparam logic [FLAG_W-1:0] F_EQY = 3'd2;
  localparam logic [FLAG_W-1:0] F_ZINF = 3'd3;

  // CONSTANTS
  localparam hbv_opnd_t K_ZERO = const_opnd(C_ZERO);
  localparam hbv_opnd_t K_ONE = const_opnd(C_MONT_ONE);
  localparam hbv_opnd_t K_RAW_ONE = const_opnd(C_RAW_ONE);
  localparam hbv_opnd_t K_PSI_X = const_opnd(C_PSI_X);
  localparam hbv_opnd_t K_PSI_Y = const_opnd(C_PSI_Y);
  localparam hbv_opnd_t K_PSI2_X = const_opnd(C_PSI2_X);
  localparam hbv_opnd_t K_PSI2_Y = const_opnd(C_PSI2_Y);
  localparam hbv_opnd_t K_R2 = const_opnd(C_R2);
  localparam hbv_opnd_t K_B_G2 = const_opnd(C_B_G2);
  localparam hbv_opnd_t K_B_G1 = const_opnd(C_B_G1);
  localparam hbv_opnd_t K_G1_X = const_opnd(C_G1_X);
  localparam hbv_opnd_t K_G1_Y = const_opnd(C_G1_Y);

  // ROUTINE LAYOUT
  localparam int unsigned L_CLEAR = 0;
  localparam int unsigned L_AFFINE = L_CLEAR + 58;
  localparam int unsigned L_INV_LOOP = L_AFFINE + 10;
  localparam int unsigned L_INV_END = L_AFFINE + 13;
  localparam int unsigned L_LADDER = L_INV_END + 5;
  localparam int unsigned L_ADDJ = L_LADDER + 16;
  localparam int unsigned L_DBL = L_ADDJ + 14;
  localparam int unsigned L_ADD = L_DBL + 19;
  localparam int unsigned L_SCREEN = L_ADD + 37;
  localparam int unsigned L_DECOMP = L_SCREEN + 12;
  localparam int unsigned L_POW2 = L_DECOMP + 38;
  localparam int unsigned L_SUBGROUP = L_POW2 + 10;
  localparam int unsigned L_HASH_OUT = L_SUBGROUP + 24;
  localparam int unsigned L_HASH_PAIR = L_HASH_OUT + 8;
  localparam int unsigned L_SIG_CHECK = L_HASH_PAIR + 4;
  localparam int unsigned L_SIG_PAIR = L_SIG_CHECK + 2;
  localparam int unsigned L_KEY_PAIR = L_SIG_PAIR + 7;
  localparam int unsigned L_DECOMP_JOB = L_KEY_PAIR + 15;
  localparam int unsigned L_SCREEN_N = L_DECOMP_JOB + 2;
  localparam int unsigned L_HDBL = L_SCREEN_N + 1 + 4 * ScreenWords;
  localparam int unsigned L_TADD = L_HDBL + 18;
  localparam int unsigned L_BATCH_CHECK = L_TADD + 37;
  localparam int unsigned L_BATCH_INIT = L_BATCH_CHECK + 5;
  localparam int unsigned L_BATCH_SIG = L_BATCH_INIT + 9;
  localparam int unsigned L_SIG_LOOP = L_BATCH_SIG + 24;
  localparam int unsigned L_SIG_SUM = L_BATCH_SIG + 29;
  localparam int unsigned L_BATCH_SUM = L_SIG_SUM + 9;
  localparam int unsigned L_KEY_SCREEN = L_BATCH_SUM + 14;
  localparam int unsigned L_KEY_SCREEN_KEYS = L_KEY_SCREEN + 6;  // 13 per slot pair
  localparam int unsigned L_KEY_SCREEN_REJECT = L_KEY_SCREEN_KEYS + 52;
  localparam int unsigned L_END = L_KEY_SCREEN_REJECT + 3;

  // Fp2 STORE to the current pair of the job
  function automatic hbv_seq_instr_t store_pair(int unsigned word, hbv_opnd_t source);
    return offset(mop2(MOP_FP2_STORE, pair_opnd(word), source), OFS_PAIR, OFS_NONE, OFS_NONE);
  endfunction

  // COMPLETE ADDITION ON E2, b3 = 12 (1 + i)
  // A3 = A1 + A2, or in place A1 = A1 + T[digit] for the ladder. A1 is last read at step 13,
  // so the in-place form writes its results there.
  function automatic hbv_seq_instr_t complete_add(int unsigned step, logic in_place);
    hbv_seq_instr_t i;
    hbv_seq_ofs_e   t;
    hbv_opnd_t      x2;
    hbv_opnd_t      y2;
    hbv_opnd_t      z2;
    hbv_opnd_t      x3;
    hbv_opnd_t      y3;
    hbv_opnd_t      z3;
    t  = in_place ? OFS_SCALAR : OFS_NONE;
    x2 = in_place ? TX : AX2;
    y2 = in_place ? TY : AY2;
    z2 = in_place ? TZ : AZ2;
    x3 = in_place ? AX1 : AX3;
    y3 = in_place ? AY1 : AY3;
    z3 = in_place ? AZ1 : AZ3;
    case (step)
      0: i = offset(mop3(MOP_FP2_MUL, S0, AX1, x2), OFS_NONE, OFS_NONE, t);
      1: i = offset(mop3(MOP_FP2_MUL, S1, AY1, y2), OFS_NONE, OFS_NONE, t);
      2: i = offset(mop3(MOP_FP2_MUL, S2, AZ1, z2), OFS_NONE, OFS_NONE, t);
      3: i = mop3(MOP_FP2_ADD, S3, AX1, AY1);
      4: i = offset(mop3(MOP_FP2_ADD, S4, x2, y2), OFS_NONE, t, t);
      5: i = mop3(MOP_FP2_MUL, S3, S3, S4);
      6: i = mop3(MOP_FP2_ADD, S4, S0, S1);
      7: i = mop3(MOP_FP2_SUB, S3, S3, S4);
      8: i = mop3(MOP_FP2_ADD, S4, AY1, AZ1);
      9: i = offset(mop3(MOP_FP2_ADD, AX3, y2, z2), OFS_NONE, t, t);
      10: i = mop3(MOP_FP2_MUL, S4, S4, AX3);
      11: i = mop3(MOP_FP2_ADD, AX3, S1, S2);
      12: i = mop3(MOP_FP2_SUB, S4, S4, AX3);
      13: i = mop3(MOP_FP2_ADD, AX3, AX1, AZ1);
      14: i = offset(mop3(MOP_FP2_ADD, AY3, x2, z2), OFS_NONE, t, t);
      15: i = mop3(MOP_FP2_MUL, AX3, AX3, AY3);
      16: i = mop3(MOP_FP2_ADD, AY3, S0, S2);
      17: i = mop3(MOP_FP2_SUB, AY3, AX3, AY3);
      18: i = mop2(MOP_FP2_X3, S0, S0);
      19: i = mop2(MOP_FP2_MUL_XI, S2, S2);
      20: i = mop2(MOP_FP2_X4, S2, S2);
      21: i = mop2(MOP_FP2_X3, S2, S2);
      22: i = mop3(MOP_FP2_ADD, AZ3, S1, S2);
      23: i = mop3(MOP_FP2_SUB, S1, S1, S2);
      24: i = mop2(MOP_FP2_MUL_XI, AY3, AY3);
      25: i = mop2(MOP_FP2_X4, AY3, AY3);
      26: i = mop2(MOP_FP2_X3, AY3, AY3);
      27: i = mop3(MOP_FP2_MUL, AX3, S4, AY3);
      28: i = mop3(MOP_FP2_MUL, S2, S3, S1);
      29: i = mop3(MOP_FP2_SUB, x3, S2, AX3);
      30: i = mop3(MOP_FP2_MUL, AY3, AY3, S0);
      31: i = mop3(MOP_FP2_MUL, S1, S1, AZ3);
      32: i = mop3(MOP_FP2_ADD, y3, S1, AY3);
      33: i = mop3(MOP_FP2_MUL, S0, S0, S3);
      34: i = mop3(MOP_FP2_MUL, AZ3, AZ3, S4);
      35: i = mop3(MOP_FP2_ADD, z3, AZ3, S0);
      default: i = ret();
    endcase
    return i;
  endfunction

  // SCREEN OF ONE SIGNATURE OF A BATCH
  // Signature k of each block of four, from slots 8 + 2k and 9 + 2k. The guard word at the top
  // counts the signature off, or ends the routine when none is left. Infinity takes no symbol.
  function automatic hbv_seq_instr_t screen_signature(int unsigned k, int unsigned step);
    hbv_seq_instr_t i;
    hbv_opnd_t      x;
    hbv_opnd_t      r;
    hbv_opnd_t      n;
    int unsigned    next;
    x = reg_opnd(ScreenStride * k);
    r = reg_opnd(ScreenStride * k + 2);
    n = reg_opnd(ScreenStride * k + 4);
    next = L_SCREEN_N + 1 + ScreenWords * ((k + 1) % 4);
    case (step)
      0: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b0, L_SCREEN_N + 1 + ScreenWords * k + 2);
      1: i = done();
      2: i = cond(mop2(MOP_FP2_LOAD, x, lb_opnd(SigSlot + 2 * k)), COND_INF, F_INF);
      3: i = branch(F_INF, 1'b1, next);
      4: i = mop3(MOP_MUL, x, x, K_R2);
      5: i = mop3(MOP_MUL, hi(x), hi(x), K_R2);
      6: i = mop2(MOP_FP2_SQR, r, x);
      7: i = mop3(MOP_FP2_MUL, r, r, x);
      8: i = mop3(MOP_FP2_ADD, r, r, K_B_G2);
      9: i = mop3(MOP_MUL_SD, n, r, K_ZERO);
      10: i = mop3(MOP_MUL_SD, hi(n), hi(r), K_ZERO);
      11: i = mop3(MOP_ADD, n, n, hi(n));
      default: i = then_jump(mop2(MOP_LEGENDRE, NO_OPND, n), next);
    endcase
    return i;
  endfunction

  // SCREEN OF ONE TRUSTED KEY
  // Key k of each block of four, x from slot 8 + 2k and y from the next, failed at once when it
  // is infinity or off the curve.
  function automatic hbv_seq_instr_t screen_key(int unsigned k, int unsigned step);
    hbv_seq_instr_t i;
    int unsigned    slot;
    slot = KeySlot + 2 * k;
    case (step)
      0: i = wait_lb(3 << slot);
      1: i = cond(mop2(MOP_LOAD, KX, lb_opnd(slot)), COND_INF, F_INF);
      2: i = mop2(MOP_LOAD, KY, lb_opnd(slot + 1));
      3: i = mop3(MOP_MUL_SD, KRHS, KX, K_ZERO);
      4: i = mop3(MOP_MUL_SD, KLHS, KY, K_ZERO);
      5: i = mop3(MOP_MUL, KRHS, KRHS, KX);
      6: i = mop3(MOP_MUL, KLHS, KLHS, K_RAW_ONE);
      7: i = mop3(MOP_ADD, KRHS, KRHS, KB);
      8: i = cond(mop3(MOP_SUB, KRHS, KLHS, KRHS), COND_ZERO, F_OK);
      9: i = flag_op(F_OK, F_OK, F_INF, TRUTH_AND_NOT);
      10: i = branch(F_OK, 1'b0, L_KEY_SCREEN_REJECT);
      11: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_KEY_SCREEN_KEYS + 13 * ((k + 1) % 4));
      default: i = done();
    endcase
    return i;
  endfunction

  // MICROCODE
  function automatic hbv_seq_instr_t g2_rom(logic [PC_W-1:0] pc);
    hbv_seq_instr_t i;
    case (32'(pc))
      // CLEAR COFACTOR: t1 = [x]P, x negative, then the affine point in OX and OY
      L_CLEAR + 0: i = mop2(MOP_FP2_MOV, AX2, PX);
      L_CLEAR + 1: i = mop2(MOP_FP2_MOV, AY2, PY);
      L_CLEAR + 2: i = mop2(MOP_FP2_MOV, AZ2, PZ);
      L_CLEAR + 3: i = call(L_LADDER);
      L_CLEAR + 4: i = mop2(MOP_FP2_SQR, S0, JZ);
      L_CLEAR + 5: i = mop3(MOP_FP2_MUL, T1X, JX, JZ);
      L_CLEAR + 6: i = mop3(MOP_FP2_MUL, T1Z, S0, JZ);
      L_CLEAR + 7: i = mop2(MOP_FP2_NEG, T1Y, JY);

      // t2 = psi(P)
      L_CLEAR + 8:  i = mop2(MOP_FP2_CONJ, T2X, PX);
      L_CLEAR + 9:  i = mop3(MOP_FP2_MUL, T2X, T2X, K_PSI_X);
      L_CLEAR + 10: i = mop2(MOP_FP2_CONJ, T2Y, PY);
      L_CLEAR + 11: i = mop3(MOP_FP2_MUL, T2Y, T2Y, K_PSI_Y);
      L_CLEAR + 12: i = mop2(MOP_FP2_CONJ, T2Z, PZ);

      // t3 = psi2(2P), the base still holds P
      L_CLEAR + 13: i = mop2(MOP_FP2_MOV, AX1, PX);
      L_CLEAR + 14: i = mop2(MOP_FP2_MOV, AY1, PY);
      L_CLEAR + 15: i = mop2(MOP_FP2_MOV, AZ1, PZ);
      L_CLEAR + 16: i = call(L_ADD);
      L_CLEAR + 17: i = mop3(MOP_FP2_MUL_FP, AX1, AX3, K_PSI2_X);
      L_CLEAR + 18: i = mop3(MOP_FP2_MUL_FP, AY1, AY3, K_PSI2_Y);
      L_CLEAR + 19: i = mop2(MOP_FP2_MOV, AZ1, AZ3);

      // t3 = t3 - t2
      L_CLEAR + 20: i = mop2(MOP_FP2_MOV, AX2, T2X);
      L_CLEAR + 21: i = mop2(MOP_FP2_NEG, AY2, T2Y);
      L_CLEAR + 22: i = mop2(MOP_FP2_MOV, AZ2, T2Z);
      L_CLEAR + 23: i = call(L_ADD);
      L_CLEAR + 24: i = mop2(MOP_FP2_MOV, T3X, AX3);
      L_CLEAR + 25: i = mop2(MOP_FP2_MOV, T3Y, AY3);
      L_CLEAR + 26: i = mop2(MOP_FP2_MOV, T3Z, AZ3);

      // t2 = t1 + t2
      L_CLEAR + 27: i = mop2(MOP_FP2_MOV, AX1, T1X);
      L_CLEAR + 28: i = mop2(MOP_FP2_MOV, AY1, T1Y);
      L_CLEAR + 29: i = mop2(MOP_FP2_MOV, AZ1, T1Z);
      L_CLEAR + 30: i = mop2(MOP_FP2_MOV, AY2, T2Y);
      L_CLEAR + 31: i = call(L_ADD);

      // t2 = [x]t2
      L_CLEAR + 32: i = mop2(MOP_FP2_MOV, AX2, AX3);
      L_CLEAR + 33: i = mop2(MOP_FP2_MOV, AY2, AY3);
      L_CLEAR + 34: i = mop2(MOP_FP2_MOV, AZ2, AZ3);
      L_CLEAR + 35: i = call(L_LADDER);
      L_CLEAR + 36: i = mop2(MOP_FP2_SQR, S0, JZ);
      L_CLEAR + 37: i = mop3(MOP_FP2_MUL, AX1, JX, JZ);
      L_CLEAR + 38: i = mop3(MOP_FP2_MUL, AZ1, S0, JZ);
      L_CLEAR + 39: i = mop2(MOP_FP2_NEG, AY1, JY);

      // t3 = t3 + t2
      L_CLEAR + 40: i = mop2(MOP_FP2_MOV, AX2, T3X);
      L_CLEAR + 41: i = mop2(MOP_FP2_MOV, AY2, T3Y);
      L_CLEAR + 42: i = mop2(MOP_FP2_MOV, AZ2, T3Z);
      L_CLEAR + 43: i = call(L_ADD);

      // t3 = t3 - t1
      L_CLEAR + 44: i = mop2(MOP_FP2_MOV, AX1, AX3);
      L_CLEAR + 45: i = mop2(MOP_FP2_MOV, AY1, AY3);
      L_CLEAR + 46: i = mop2(MOP_FP2_MOV, AZ1, AZ3);
      L_CLEAR + 47: i = mop2(MOP_FP2_MOV, AX2, T1X);
      L_CLEAR + 48: i = mop2(MOP_FP2_NEG, AY2, T1Y);
      L_CLEAR + 49: i = mop2(MOP_FP2_MOV, AZ2, T1Z);
      L_CLEAR + 50: i = call(L_ADD);

      // Q = t3 - P
      L_CLEAR + 51: i = mop2(MOP_FP2_MOV, AX1, AX3);
      L_CLEAR + 52: i = mop2(MOP_FP2_MOV, AY1, AY3);
      L_CLEAR + 53: i = mop2(MOP_FP2_MOV, AZ1, AZ3);
      L_CLEAR + 54: i = mop2(MOP_FP2_MOV, AX2, PX);
      L_CLEAR + 55: i = mop2(MOP_FP2_NEG, AY2, PY);
      L_CLEAR + 56: i = mop2(MOP_FP2_MOV, AZ2, PZ);
      L_CLEAR + 57: i = call(L_ADD);

      // AFFINE OF A3: 1/Z = conj(Z) / (z0^2 + z1^2), squares as (a + 0)(a - 0)
      L_AFFINE + 0:   i = mop3(MOP_MUL_SD, NORM, AZ3, K_ZERO);
      L_AFFINE + 1:   i = mop3(MOP_MUL_SD, NORM1, hi(AZ3), K_ZERO);
      L_AFFINE + 2:   i = mop3(MOP_ADD, E1, NORM, NORM1);
      L_AFFINE + 3:   i = mop3(MOP_MUL_SD, ESQ, E1, K_ZERO);
      L_AFFINE + 4:   i = mop3(MOP_MUL, E3, E1, ESQ);
      L_AFFINE + 5:   i = mop3(MOP_MUL, E5, E3, ESQ);
      L_AFFINE + 6:   i = mop3(MOP_MUL, E7, E5, ESQ);
      L_AFFINE + 7:   i = exp_init(EXP_INVERSE);
      L_AFFINE + 8:   i = exp_step(L_INV_LOOP);
      L_AFFINE + 9:   i = offset(mop2(MOP_MOV, EACC, E1), OFS_NONE, OFS_DIGIT_FP, OFS_NONE);
      L_INV_LOOP + 0: i = exp_step(L_INV_END);
      L_INV_LOOP + 1: i = loop(mop3(MOP_MUL_SD, EACC, EACC, K_ZERO), 1'b0, L_INV_LOOP + 1);
      L_INV_LOOP + 2: begin
        i = offset(mop3(MOP_MUL, EACC, EACC, E1), OFS_NONE, OFS_NONE, OFS_DIGIT_FP);
        i = then_jump(skip_zero(i), L_INV_LOOP);
      end
      L_INV_END + 0:  i = mop2(MOP_FP2_CONJ, ZI, AZ3);
      L_INV_END + 1:  i = mop3(MOP_FP2_MUL_FP, ZI, ZI, EACC);
      L_INV_END + 2:  i = mop3(MOP_FP2_MUL, OX, AX3, ZI);
      L_INV_END + 3:  i = mop3(MOP_FP2_MUL, OY, AY3, ZI);
      L_INV_END + 4:  i = ret();

      // LADDER: Jacobian [|x|] of the base (AX2, AY2, AZ2)
      L_LADDER + 0:  i = mop2(MOP_FP2_SQR, S0, AZ2);
      L_LADDER + 1:  i = mop3(MOP_FP2_MUL, JX, AX2, AZ2);
      L_LADDER + 2:  i = mop3(MOP_FP2_MUL, JY, AY2, S0);
      L_LADDER + 3:  i = cond(mop2(MOP_FP2_MOV, JZ, AZ2), COND_ZERO, F_INF);
      L_LADDER + 4:  i = sel(mop3(MOP_SEL, JX, K_ONE, JX), F_INF);
      L_LADDER + 5:  i = sel(mop3(MOP_SEL, hi(JX), K_ZERO, hi(JX)), F_INF);
      L_LADDER + 6:  i = sel(mop3(MOP_SEL, JY, K_ONE, JY), F_INF);
      L_LADDER + 7:  i = sel(mop3(MOP_SEL, hi(JY), K_ZERO, hi(JY)), F_INF);
      L_LADDER + 8:  i = exp_init(EXP_X_ABS);
      L_LADDER + 9:  i = exp_step(L_LADDER + 15);
      L_LADDER + 10: i = exp_step(L_LADDER + 15);
      L_LADDER + 11: i = call(L_DBL);
      L_LADDER + 12: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b0, L_LADDER + 11);
      L_LADDER + 13: i = skip_zero(call(L_ADDJ));
      L_LADDER + 14: i = jump(L_LADDER + 10);
      L_LADDER + 15: i = ret();

      // ADD THE BASE TO THE ACCUMULATOR, by way of homogeneous coordinates
      L_ADDJ + 0: i = mop2(MOP_FP2_SQR, S0, JZ);
      L_ADDJ + 1: i = mop3(MOP_FP2_MUL, AX1, JX, JZ);
      L_ADDJ + 2: i = mop3(MOP_FP2_MUL, AZ1, S0, JZ);
      L_ADDJ + 3: i = mop2(MOP_FP2_MOV, AY1, JY);
      L_ADDJ + 4: i = call(L_ADD);
      L_ADDJ + 5: i = mop2(MOP_FP2_SQR, S0, AZ3);
      L_ADDJ + 6: i = mop3(MOP_FP2_MUL, JX, AX3, AZ3);
      L_ADDJ + 7: i = mop3(MOP_FP2_MUL, JY, AY3, S0);

      // A zero Z would give (0, 0, 0), so infinity is rewritten as (1, 1, 0).
      L_ADDJ + 8:  i = cond(mop2(MOP_FP2_MOV, JZ, AZ3), COND_ZERO, F_INF);
      L_ADDJ + 9:  i = sel(mop3(MOP_SEL, JX, K_ONE, JX), F_INF);
      L_ADDJ + 10: i = sel(mop3(MOP_SEL, hi(JX), K_ZERO, hi(JX)), F_INF);
      L_ADDJ + 11: i = sel(mop3(MOP_SEL, JY, K_ONE, JY), F_INF);
      L_ADDJ + 12: i = sel(mop3(MOP_SEL, hi(JY), K_ZERO, hi(JY)), F_INF);
      L_ADDJ + 13: i = ret();

      // JACOBIAN DOUBLING IN PLACE, a = 0
      L_DBL + 0:  i = mop2(MOP_FP2_SQR, DA, JX);
      L_DBL + 1:  i = mop2(MOP_FP2_SQR, DB, JY);
      L_DBL + 2:  i = mop2(MOP_FP2_SQR, DC, DB);
      L_DBL + 3:  i = mop3(MOP_FP2_ADD, DT, JX, DB);
      L_DBL + 4:  i = mop2(MOP_FP2_SQR, DT, DT);
      L_DBL + 5:  i = mop3(MOP_FP2_SUB, DT, DT, DA);
      L_DBL + 6:  i = mop3(MOP_FP2_SUB, DT, DT, DC);
      L_DBL + 7:  i = mop2(MOP_FP2_X2, DD, DT);
      L_DBL + 8:  i = mop2(MOP_FP2_X3, DE, DA);
      L_DBL + 9:  i = mop2(MOP_FP2_SQR, DF, DE);
      L_DBL + 10: i = mop3(MOP_FP2_MUL, JZ, JY, JZ);
      L_DBL + 11: i = mop2(MOP_FP2_X2, JZ, JZ);
      L_DBL + 12: i = mop2(MOP_FP2_X2, DT, DD);
      L_DBL + 13: i = mop3(MOP_FP2_SUB, JX, DF, DT);
      L_DBL + 14: i = mop3(MOP_FP2_SUB, DT, DD, JX);
      L_DBL + 15: i = mop3(MOP_FP2_MUL, JY, DE, DT);
      L_DBL + 16: i = mop2(MOP_FP2_X8, DC, DC);
      L_DBL + 17: i = mop3(MOP_FP2_SUB, JY, JY, DC);
      L_DBL + 18: i = ret();

      // SQUARENESS SCREEN: Legendre symbol of the norm of x^3 + b
      L_SCREEN + 0:  i = cond(mop2(MOP_FP2_LOAD, SX, lb_opnd(SigSlot)), COND_INF, F_INF);
      L_SCREEN + 1:  i = branch(F_INF, 1'b1, L_SCREEN + 11);
      L_SCREEN + 2:  i = mop3(MOP_MUL, SX, SX, K_R2);
      L_SCREEN + 3:  i = mop3(MOP_MUL, hi(SX), hi(SX), K_R2);
      L_SCREEN + 4:  i = mop2(MOP_FP2_SQR, SR, SX);
      L_SCREEN + 5:  i = mop3(MOP_FP2_MUL, SR, SR, SX);
      L_SCREEN + 6:  i = mop3(MOP_FP2_ADD, SR, SR, K_B_G2);
      L_SCREEN + 7:  i = mop3(MOP_MUL_SD, SN, SR, K_ZERO);
      L_SCREEN + 8:  i = mop3(MOP_MUL_SD, SN1, hi(SR), K_ZERO);
      L_SCREEN + 9:  i = mop3(MOP_ADD, SN, SN, SN1);
      L_SCREEN + 10: i = mop2(MOP_LEGENDRE, NO_OPND, SN);
      L_SCREEN + 11: i = done();

      // DECOMPRESSION, y = sqrt(x^3 + b) with the sign of the flag bit, (x, y, 1) left in Q
      L_DECOMP + 0: i = cond(mop2(MOP_LOAD, QX, lb_opnd(SigSlot)), COND_INF, F_INF);
      L_DECOMP + 1: i = cond(mop2(MOP_LOAD, hi(QX), lb_opnd(SigSlot + 1)), COND_SIGN, F_SIGN);
      L_DECOMP + 2: i = branch(F_INF, 1'b1, L_DECOMP + 37);
      L_DECOMP + 3: i = mop3(MOP_MUL, QX, QX, K_R2);
      L_DECOMP + 4: i = mop3(MOP_MUL, hi(QX), hi(QX), K_R2);
      L_DECOMP + 5: i = mop2(MOP_FP2_SQR, TMP, QX);
      L_DECOMP + 6: i = mop3(MOP_FP2_MUL, TMP, TMP, QX);
      L_DECOMP + 7: i = mop3(MOP_FP2_ADD, RHS, TMP, K_B_G2);

      // a1 = a^((p-3)/4), alpha = a1^2 a, x0 = a1 a
      L_DECOMP + 8:  i = mop2(MOP_FP2_MOV, W1, RHS);
      L_DECOMP + 9:  i = exp_init(EXP_SQRT_FP2);
      L_DECOMP + 10: i = call(L_POW2);
      L_DECOMP + 11: i = mop3(MOP_FP2_MUL, X0, ACC2, RHS);
      L_DECOMP + 12: i = mop3(MOP_FP2_MUL, ALPHA, ACC2, X0);

      // root i x0 when alpha = -1, else (1 + alpha)^((p-1)/2) x0
      L_DECOMP + 13: i = mop3(MOP_ADD, W1, ALPHA, K_ONE);
      L_DECOMP + 14: i = mop2(MOP_MOV, hi(W1), hi(ALPHA));
      L_DECOMP + 15: i = cond(mop2(MOP_FP2_MOV, TMP, W1), COND_ZERO, F_M1);
      L_DECOMP + 16: i = exp_init(EXP_LEGENDRE);
      L_DECOMP + 17: i = call(L_POW2);
      L_DECOMP + 18: i = mop3(MOP_FP2_MUL, YR, ACC2, X0);
      L_DECOMP + 19: i = mop2(MOP_NEG, YI, hi(X0));
      L_DECOMP + 20: i = mop2(MOP_MOV, hi(YI), X0);
      L_DECOMP + 21: i = sel(mop3(MOP_FP2_SEL, YR, YI, YR), F_M1);

      // the root must square back to x^3 + b
      L_DECOMP + 22: i = mop2(MOP_FP2_SQR, TMP, YR);
      L_DECOMP + 23: i = cond(mop3(MOP_FP2_SUB, TMP, TMP, RHS), COND_ZERO, F_OK);

      // negate unless lexicographic largeness of canonical y matches the sign bit
      L_DECOMP + 24: i = cond(mop3(MOP_MUL, SCR, hi(YR), K_RAW_ONE), COND_HIGH, F_H1);
      L_DECOMP + 25: i = cond(mop2(MOP_MOV, hi(SCR), hi(YR)), COND_ZERO, F_Z1);
      L_DECOMP + 26: i = cond(mop3(MOP_MUL, TMP, YR, K_RAW_ONE), COND_HIGH, F_H0);
      L_DECOMP + 27: i = flag_op(F_Z1, F_Z1, F_H0, TRUTH_AND);
      L_DECOMP + 28: i = flag_op(F_H1, F_H1, F_Z1, TRUTH_OR);
      L_DECOMP + 29: i = flag_op(F_H1, F_H1, F_SIGN, TRUTH_XOR);
      L_DECOMP + 30: i = mop2(MOP_FP2_NEG, TMP, YR);
      L_DECOMP + 31: i = sel(mop3(MOP_FP2_SEL, QY, TMP, YR), F_H1);
      L_DECOMP + 32: i = mop2(MOP_MOV, QZ, K_ONE);
      L_DECOMP + 33: i = mop2(MOP_MOV, hi(QZ), K_ZERO);
      L_DECOMP + 34: i = branch(F_OK, 1'b0, L_DECOMP + 36);
      L_DECOMP + 35: i = ret();
      L_DECOMP + 36: i = fail(ST_NOT_ON_CURVE);
      L_DECOMP + 37: i = fail(ST_INFINITY);

      // FP2 POWER of W1, exponent position set by the caller, result in ACC2
      L_POW2 + 0: i = mop2(MOP_FP2_SQR, ACC2, W1);
      L_POW2 + 1: i = mop3(MOP_FP2_MUL, W3, W1, ACC2);
      L_POW2 + 2: i = mop3(MOP_FP2_MUL, W5, W3, ACC2);
      L_POW2 + 3: i = mop3(MOP_FP2_MUL, W7, W5, ACC2);
      L_POW2 + 4: i = exp_step(L_POW2 + 9);
      L_POW2 + 5: i = offset(mop2(MOP_FP2_MOV, ACC2, W1), OFS_NONE, OFS_DIGIT_FP2, OFS_NONE);
      L_POW2 + 6: i = exp_step(L_POW2 + 9);
      L_POW2 + 7: i = loop(mop2(MOP_FP2_SQR, ACC2, ACC2), 1'b0, L_POW2 + 7);
      L_POW2 + 8: begin
        i = offset(mop3(MOP_FP2_MUL, ACC2, ACC2, W1), OFS_NONE, OFS_NONE, OFS_DIGIT_FP2);
        i = then_jump(skip_zero(i), L_POW2 + 6);
      end
      L_POW2 + 9: i = ret();

      // SUBGROUP CHECK psi(Q) = [x]Q, infinity rejected
      L_SUBGROUP + 0: i = mop2(MOP_FP2_MOV, AX2, QX);
      L_SUBGROUP + 1: i = mop2(MOP_FP2_MOV, AY2, QY);
      L_SUBGROUP + 2: i = mop2(MOP_FP2_MOV, AZ2, QZ);
      L_SUBGROUP + 3: i = call(L_LADDER);
      L_SUBGROUP + 4: i = mop2(MOP_FP2_NEG, JY, JY);
      L_SUBGROUP + 5: i = mop2(MOP_FP2_CONJ, T2X, QX);
      L_SUBGROUP + 6: i = mop3(MOP_FP2_MUL, T2X, T2X, K_PSI_X);
      L_SUBGROUP + 7: i = mop2(MOP_FP2_CONJ, T2Y, QY);
      L_SUBGROUP + 8: i = mop3(MOP_FP2_MUL, T2Y, T2Y, K_PSI_Y);
      L_SUBGROUP + 9: i = mop2(MOP_FP2_CONJ, T2Z, QZ);

      // Jacobian against homogeneous: X1 Z2 = X2 Z1^2 and Y1 Z2 = Y2 Z1^3
      L_SUBGROUP + 10: i = mop2(MOP_FP2_SQR, S0, JZ);
      L_SUBGROUP + 11: i = mop3(MOP_FP2_MUL, S1, S0, JZ);
      L_SUBGROUP + 12: i = mop3(MOP_FP2_MUL, S2, JX, T2Z);
      L_SUBGROUP + 13: i = mop3(MOP_FP2_MUL, S3, T2X, S0);
      L_SUBGROUP + 14: i = mop3(MOP_FP2_MUL, S4, JY, T2Z);
      L_SUBGROUP + 15: i = mop3(MOP_FP2_MUL, S1, T2Y, S1);
      L_SUBGROUP + 16: i = cond(mop3(MOP_FP2_SUB, S2, S2, S3), COND_ZERO, F_EQX);
      L_SUBGROUP + 17: i = cond(mop3(MOP_FP2_SUB, S4, S4, S1), COND_ZERO, F_EQY);
      L_SUBGROUP + 18: i = cond(mop2(MOP_FP2_MOV, S0, JZ), COND_ZERO, F_ZINF);
      L_SUBGROUP + 19: i = flag_op(F_EQX, F_EQX, F_EQY, TRUTH_AND);
      L_SUBGROUP + 20: i = flag_op(F_EQX, F_EQX, F_ZINF, TRUTH_AND_NOT);
      L_SUBGROUP + 21: i = branch(F_EQX, 1'b0, L_SUBGROUP + 23);
      L_SUBGROUP + 22: i = ret();
      L_SUBGROUP + 23: i = fail(ST_NOT_IN_SUBGROUP);

      // HASH OUTPUT, canonical x.c1, x.c0, y.c1, y.c0
      L_HASH_OUT + 0: i = call(L_CLEAR);
      L_HASH_OUT + 1: i = mop3(MOP_FP2_MUL_FP, OX, OX, K_RAW_ONE);
      L_HASH_OUT + 2: i = mop3(MOP_FP2_MUL_FP, OY, OY, K_RAW_ONE);
      L_HASH_OUT + 3: i = mop2(MOP_STORE, out_opnd(0), hi(OX));
      L_HASH_OUT + 4: i = mop2(MOP_STORE, out_opnd(1), OX);
      L_HASH_OUT + 5: i = mop2(MOP_STORE, out_opnd(2), hi(OY));
      L_HASH_OUT + 6: i = mop2(MOP_STORE, out_opnd(3), OY);
      L_HASH_OUT + 7: i = done();

      // HASH AS Q OF THE PAIR, Montgomery form
      L_HASH_PAIR + 0: i = call(L_CLEAR);
      L_HASH_PAIR + 1: i = store_pair(PW_QX, OX);
      L_HASH_PAIR + 2: i = store_pair(PW_QY, OY);
      L_HASH_PAIR + 3: i = done();

      // SIGNATURE CHECK
      L_SIG_CHECK + 0: i = call(L_SUBGROUP);
      L_SIG_CHECK + 1: i = done();

      // SIGNATURE PAIR: Q = signature (Z is one), P = -g1
      L_SIG_PAIR + 0: i = call(L_SUBGROUP);
      L_SIG_PAIR + 1: i = store_pair(PW_QX, QX);
      L_SIG_PAIR + 2: i = store_pair(PW_QY, QY);
      L_SIG_PAIR + 3: i = mop2(MOP_MOV, S0, K_G1_X);
      L_SIG_PAIR + 4: i = mop2(MOP_NEG, hi(S0), K_G1_Y);
      L_SIG_PAIR + 5: i = store_pair(PW_PX, S0);
      L_SIG_PAIR + 6: i = done();

      // TRUSTED KEY AS P OF THE PAIR, for builds without the G1 unit
      L_KEY_PAIR + 0:  i = cond(mop2(MOP_LOAD, KX, lb_opnd(KeySlot)), COND_INF, F_INF);
      L_KEY_PAIR + 1:  i = mop2(MOP_LOAD, KY, lb_opnd(KeySlot + 1));
      L_KEY_PAIR + 2:  i = branch(F_INF, 1'b1, L_KEY_PAIR + 13);
      L_KEY_PAIR + 3:  i = mop3(MOP_MUL, KX, KX, K_R2);
      L_KEY_PAIR + 4:  i = mop3(MOP_MUL, KY, KY, K_R2);
      L_KEY_PAIR + 5:  i = mop3(MOP_MUL_SD, KRHS, KX, K_ZERO);
      L_KEY_PAIR + 6:  i = mop3(MOP_MUL, KRHS, KRHS, KX);
      L_KEY_PAIR + 7:  i = mop3(MOP_ADD, KRHS, KRHS, K_B_G1);
      L_KEY_PAIR + 8:  i = mop3(MOP_MUL_SD, KLHS, KY, K_ZERO);
      L_KEY_PAIR + 9:  i = cond(mop3(MOP_SUB, KLHS, KLHS, KRHS), COND_ZERO, F_OK);
      L_KEY_PAIR + 10: i = branch(F_OK, 1'b0, L_KEY_PAIR + 14);
      L_KEY_PAIR + 11: i = store_pair(PW_PX, KX);
      L_KEY_PAIR + 12: i = done();
      L_KEY_PAIR + 13: i = fail(ST_INFINITY);
      L_KEY_PAIR + 14: i = fail(ST_NOT_ON_CURVE);

      // DECOMPRESSION AS A ROUTINE
      L_DECOMP_JOB + 0: i = call(L_DECOMP);
      L_DECOMP_JOB + 1: i = done();

      // SCREEN OF COUNT SIGNATURES
      L_SCREEN_N + 0: i = set_loop_count(1'b0);

      // IN-PLACE DOUBLING OF A1, a = 0
      L_HDBL + 0:  i = mop2(MOP_FP2_SQR, HT0, AY1);
      L_HDBL + 1:  i = mop3(MOP_FP2_MUL, HT1, AY1, AZ1);
      L_HDBL + 2:  i = mop3(MOP_FP2_MUL, HXY, AX1, AY1);
      L_HDBL + 3:  i = mop2(MOP_FP2_SQR, HT2, AZ1);
      L_HDBL + 4:  i = mop2(MOP_FP2_X8, AZ1, HT0);
      L_HDBL + 5:  i = mop2(MOP_FP2_MUL_XI, HT2, HT2);
      L_HDBL + 6:  i = mop2(MOP_FP2_X4, HT2, HT2);
      L_HDBL + 7:  i = mop2(MOP_FP2_X3, HT2, HT2);
      L_HDBL + 8:  i = mop3(MOP_FP2_MUL, HX3, HT2, AZ1);
      L_HDBL + 9:  i = mop3(MOP_FP2_ADD, HY3, HT0, HT2);
      L_HDBL + 10: i = mop3(MOP_FP2_MUL, AZ1, HT1, AZ1);
      L_HDBL + 11: i = mop2(MOP_FP2_X3, HT2, HT2);
      L_HDBL + 12: i = mop3(MOP_FP2_SUB, HT0, HT0, HT2);
      L_HDBL + 13: i = mop3(MOP_FP2_MUL, HY3, HT0, HY3);
      L_HDBL + 14: i = mop3(MOP_FP2_ADD, AY1, HX3, HY3);
      L_HDBL + 15: i = mop3(MOP_FP2_MUL, HXO, HT0, HXY);
      L_HDBL + 16: i = mop2(MOP_FP2_X2, AX1, HXO);
      L_HDBL + 17: i = ret();

      // BATCH SIGNATURE CHECK: affine sigma as Q of the pair
      L_BATCH_CHECK + 0: i = call(L_DECOMP);
      L_BATCH_CHECK + 1: i = call(L_SUBGROUP);
      L_BATCH_CHECK + 2: i = store_pair(PW_QX, QX);
      L_BATCH_CHECK + 3: i = store_pair(PW_QY, QY);
      L_BATCH_CHECK + 4: i = done();

      // SIGNATURE SUM (0 : 1 : 0) IN THE T WORDS OF PAIR 0
      L_BATCH_INIT + 0: i = set_pair(PAIR_SIG);
      L_BATCH_INIT + 1: i = mop2(MOP_MOV, S0, K_ZERO);
      L_BATCH_INIT + 2: i = mop2(MOP_MOV, hi(S0), K_ZERO);
      L_BATCH_INIT + 3: i = mop2(MOP_MOV, S1, K_ONE);
      L_BATCH_INIT + 4: i = mop2(MOP_MOV, hi(S1), K_ZERO);
      L_BATCH_INIT + 5: i = store_pair(PW_TX, S0);
      L_BATCH_INIT + 6: i = store_pair(PW_TY, S1);
      L_BATCH_INIT + 7: i = store_pair(PW_TZ, S0);
      L_BATCH_INIT + 8: i = done();

      // [r] SIGMA INTO THE SIGNATURE SUM: sigma from Q of the pair, table of [0..3] sigma
      L_BATCH_SIG + 0: i = exp_init(0);
      L_BATCH_SIG + 1:
      i = offset(mop2(MOP_FP2_LOAD, TX, pair_opnd(PW_QX)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_SIG + 2:
      i = offset(mop2(MOP_FP2_LOAD, TY, pair_opnd(PW_QY)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_SIG + 3: i = mop2(MOP_MOV, TZ, K_ONE);
      L_BATCH_SIG + 4: i = mop2(MOP_MOV, hi(TZ), K_ZERO);
      L_BATCH_SIG + 5: i = mop2(MOP_FP2_MOV, AX1, TX);
      L_BATCH_SIG + 6: i = mop2(MOP_FP2_MOV, AY1, TY);
      L_BATCH_SIG + 7: i = mop2(MOP_FP2_MOV, AZ1, TZ);
      L_BATCH_SIG + 8: i = mop2(MOP_FP2_MOV, table_entry(1, 0), TX);
      L_BATCH_SIG + 9: i = mop2(MOP_FP2_MOV, table_entry(1, 1), TY);
      L_BATCH_SIG + 10: i = mop2(MOP_FP2_MOV, table_entry(1, 2), TZ);
      L_BATCH_SIG + 11: i = call(L_HDBL);
      L_BATCH_SIG + 12: i = mop2(MOP_FP2_MOV, table_entry(2, 0), AX1);
      L_BATCH_SIG + 13: i = mop2(MOP_FP2_MOV, table_entry(2, 1), AY1);
      L_BATCH_SIG + 14: i = mop2(MOP_FP2_MOV, table_entry(2, 2), AZ1);

      // The digit is still zero from the start, so this adds entry 0.
      L_BATCH_SIG + 15: i = call(L_TADD);
      L_BATCH_SIG + 16: i = mop2(MOP_FP2_MOV, table_entry(3, 0), AX1);
      L_BATCH_SIG + 17: i = mop2(MOP_FP2_MOV, table_entry(3, 1), AY1);
      L_BATCH_SIG + 18: i = mop2(MOP_FP2_MOV, table_entry(3, 2), AZ1);

      // The table is built while the DRBG may still be working on the scalar.
      L_BATCH_SIG + 19: i = wait_scalar();

      // top window, never zero because bit 63 is set
      L_BATCH_SIG + 20: i = scalar_step(L_SIG_SUM);
      L_BATCH_SIG + 21: i = offset(mop2(MOP_FP2_MOV, AX1, TX), OFS_NONE, OFS_SCALAR, OFS_NONE);
      L_BATCH_SIG + 22: i = offset(mop2(MOP_FP2_MOV, AY1, TY), OFS_NONE, OFS_SCALAR, OFS_NONE);
      L_BATCH_SIG + 23: i = offset(mop2(MOP_FP2_MOV, AZ1, TZ), OFS_NONE, OFS_SCALAR, OFS_NONE);

      // windows 1 to 31
      L_SIG_LOOP + 0: i = scalar_step(L_SIG_SUM);
      L_SIG_LOOP + 1: i = call(L_HDBL);
      L_SIG_LOOP + 2: i = call(L_HDBL);
      L_SIG_LOOP + 3: i = skip_zero(call(L_TADD));
      L_SIG_LOOP + 4: i = jump(L_SIG_LOOP);

      // sum of pair 0 += [r] sigma
      L_SIG_SUM + 0: i = set_pair(PAIR_SIG);
      L_SIG_SUM + 1:
      i = offset(mop2(MOP_FP2_LOAD, AX2, pair_opnd(PW_TX)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_SIG_SUM + 2:
      i = offset(mop2(MOP_FP2_LOAD, AY2, pair_opnd(PW_TY)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_SIG_SUM + 3:
      i = offset(mop2(MOP_FP2_LOAD, AZ2, pair_opnd(PW_TZ)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_SIG_SUM + 4: i = call(L_ADD);
      L_SIG_SUM + 5: i = store_pair(PW_TX, AX3);
      L_SIG_SUM + 6: i = store_pair(PW_TY, AY3);
      L_SIG_SUM + 7: i = store_pair(PW_TZ, AZ3);
      L_SIG_SUM + 8: i = done();

      // SIGNATURE PAIR OF A BATCH: Q = affine sum, P = -g1, INVALID at infinity
      L_BATCH_SUM + 0: i = set_pair(PAIR_SIG);
      L_BATCH_SUM + 1:
      i = offset(mop2(MOP_FP2_LOAD, AX3, pair_opnd(PW_TX)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_SUM + 2:
      i = offset(mop2(MOP_FP2_LOAD, AY3, pair_opnd(PW_TY)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_SUM + 3:
      i = offset(mop2(MOP_FP2_LOAD, AZ3, pair_opnd(PW_TZ)), OFS_NONE, OFS_PAIR, OFS_NONE);
      L_BATCH_SUM + 4: i = cond(mop2(MOP_FP2_MOV, S0, AZ3), COND_ZERO, F_ZINF);
      L_BATCH_SUM + 5: i = branch(F_ZINF, 1'b1, L_BATCH_SUM + 13);
      L_BATCH_SUM + 6: i = call(L_AFFINE);
      L_BATCH_SUM + 7: i = store_pair(PW_QX, OX);
      L_BATCH_SUM + 8: i = store_pair(PW_QY, OY);
      L_BATCH_SUM + 9: i = mop2(MOP_MOV, S0, K_G1_X);
      L_BATCH_SUM + 10: i = mop2(MOP_NEG, hi(S0), K_G1_Y);
      L_BATCH_SUM + 11: i = store_pair(PW_PX, S0);
      L_BATCH_SUM + 12: i = done();
      L_BATCH_SUM + 13: i = fail(ST_INVALID);

      // SCREEN OF COUNT TRUSTED KEYS, for builds without the G1 unit
      // The keys stay raw, as in the G1 unit's affine screen. Both sides of y^2 = x^3 + 4 then
      // carry 1/R^2, so b is scaled to match once per routine.
      L_KEY_SCREEN + 0: i = set_loop_count(1'b1);
      L_KEY_SCREEN + 1: i = mop3(MOP_MUL, KB, K_B_G1, K_RAW_ONE);
      L_KEY_SCREEN + 2: i = mop3(MOP_MUL, KB, KB, K_RAW_ONE);
      L_KEY_SCREEN + 3: i = mop3(MOP_MUL, KB, KB, K_RAW_ONE);
      L_KEY_SCREEN + 4: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_KEY_SCREEN_KEYS);
      L_KEY_SCREEN + 5: i = done();

      L_KEY_SCREEN_REJECT + 0: i = branch(F_INF, 1'b1, L_KEY_SCREEN_REJECT + 2);
      L_KEY_SCREEN_REJECT + 1: i = fail(ST_NOT_ON_CURVE);
      L_KEY_SCREEN_REJECT + 2: i = fail(ST_INFINITY);

      // generated routines
      default: begin
        i = fail(ST_INVALID);
        for (int unsigned step = 0; step < 37; step++) begin
          if (32'(pc) == L_ADD + step) i = complete_add(step, 1'b0);
          if (32'(pc) == L_TADD + step) i = complete_add(step, 1'b1);
        end
        for (int unsigned k = 0; k < 4; k++) begin
          for (int unsigned step = 0; step < ScreenWords; step++) begin
            if (32'(pc) == L_SCREEN_N + 1 + ScreenWords * k + step) i = screen_signature(k, step);
          end
          for (int unsigned step = 0; step < 13; step++) begin
            if (32'(pc) == L_KEY_SCREEN_KEYS + 13 * k + step) i = screen_key(k, step);
          end
        end
      end
    endcase
    return i;
  endfunction

  function automatic hbv_seq_rom_t g2_rom_table();
    hbv_seq_rom_t words;
    for (int unsigned a = 0; a < ROM_WORDS; a++) words[a] = g2_rom(PC_W'(a));
    return words;
  endfunction

endpackage

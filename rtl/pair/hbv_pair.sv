// Pairing unit: Miller loop shared by every pair of a job, final exponentiation and the test for one.
module hbv_pair
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;
#(
    parameter hbv_cfg_t Cfg     = HBV_CFG_DEFAULT,
    parameter type      start_t = hbv_start_t,
    parameter type      push_t  = hbv_mop_push_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_valid_i,
    output logic                                          start_ready_o,
    input  start_t                                        start_i,
    input  logic                                          flush_valid_i,
    input  logic            [                 CTX_W-1:0]  flush_ctx_i,
    output logic            [          MAX_CONTEXTS-1:0]  idle_o,
    output logic                                          mop_valid_o,
    output push_t                                         mop_o,
    input  logic            [          MAX_CONTEXTS-1:0]  mop_space_i,
    input  logic            [MAX_CONTEXTS*NUM_FLAGS-1:0]  flags_i,
    input  logic            [          MAX_CONTEXTS-1:0]  flag_busy_i,
    input  logic            [ MAX_CONTEXTS*LB_SLOTS-1:0]  lb_valid_i,
    input  logic                                          page_req_valid_i,
    output logic                                          page_req_ready_o,
    input  hbv_page_req_t                                 page_req_i,
    output logic                                          page_grant_valid_o,
    output hbv_done_t                                     page_grant_o,
    output hbv_page_map_t                                 page_map_o,
    output hbv_page_owner_t [            POOL_PAGES-1:0]  page_owner_o
);

  // REGISTERS
  // f = a + bw with a = (f0, f2, f4) and b = (f1, f3, f5) over v = w^2, left here for the final
  // exponentiation. The same registers are the operands of the Fp6 product.
  localparam hbv_opnd_t FA0 = reg_opnd(12);
  localparam hbv_opnd_t FA1 = reg_opnd(14);
  localparam hbv_opnd_t FA2 = reg_opnd(16);
  localparam hbv_opnd_t FB0 = reg_opnd(18);
  localparam hbv_opnd_t FB1 = reg_opnd(20);
  localparam hbv_opnd_t FB2 = reg_opnd(22);

  // Fp6 product FA x FB
  localparam hbv_opnd_t R0 = reg_opnd(24);
  localparam hbv_opnd_t R1 = reg_opnd(26);
  localparam hbv_opnd_t R2 = reg_opnd(28);
  localparam hbv_opnd_t V0 = reg_opnd(30);
  localparam hbv_opnd_t V1 = reg_opnd(32);
  localparam hbv_opnd_t V2 = reg_opnd(34);
  localparam hbv_opnd_t SA = reg_opnd(36);
  localparam hbv_opnd_t SB = reg_opnd(38);

  // scratch
  localparam hbv_opnd_t W0 = reg_opnd(0);
  localparam hbv_opnd_t W1 = reg_opnd(2);
  localparam hbv_opnd_t W2 = reg_opnd(4);
  localparam hbv_opnd_t W3 = reg_opnd(6);
  localparam hbv_opnd_t W4 = reg_opnd(8);
  localparam hbv_opnd_t W5 = reg_opnd(10);

  // Miller loop: T of the current pair, P with y negated, line c0 + c2 w^2 + c3 w^3
  localparam hbv_opnd_t TX = reg_opnd(40);
  localparam hbv_opnd_t TY = reg_opnd(42);
  localparam hbv_opnd_t TZ = reg_opnd(44);
  localparam hbv_opnd_t PX = reg_opnd(46);
  localparam hbv_opnd_t PYN = reg_opnd(47);
  localparam hbv_opnd_t L0 = reg_opnd(48);
  localparam hbv_opnd_t L2 = reg_opnd(50);
  localparam hbv_opnd_t L3 = reg_opnd(52);
  localparam hbv_opnd_t XL2 = reg_opnd(54);  // xi c2
  localparam hbv_opnd_t XL3 = reg_opnd(56);  // xi c3
  localparam hbv_opnd_t DS = reg_opnd(58);  // (B + F)^2, held over the line product
  localparam hbv_opnd_t DE = reg_opnd(60);  // E, then E^2
  localparam hbv_opnd_t ONE2 = reg_opnd(62);
  localparam hbv_opnd_t QX = reg_opnd(36);
  localparam hbv_opnd_t QY = reg_opnd(38);

  // doubling temporaries
  localparam hbv_opnd_t DB = reg_opnd(24);
  localparam hbv_opnd_t DC = reg_opnd(26);
  localparam hbv_opnd_t DXX = reg_opnd(28);
  localparam hbv_opnd_t DH = reg_opnd(30);
  localparam hbv_opnd_t DXY = reg_opnd(32);
  localparam hbv_opnd_t DD = reg_opnd(34);

  // addition temporaries
  localparam hbv_opnd_t AT1 = reg_opnd(24);
  localparam hbv_opnd_t AT2 = reg_opnd(26);
  localparam hbv_opnd_t ATH = reg_opnd(28);  // theta = Y - y2 Z
  localparam hbv_opnd_t ALA = reg_opnd(30);  // lambda = X - x2 Z
  localparam hbv_opnd_t AC = reg_opnd(32);
  localparam hbv_opnd_t AD = reg_opnd(34);
  localparam hbv_opnd_t AU = reg_opnd(0);
  localparam hbv_opnd_t AV = reg_opnd(2);
  localparam hbv_opnd_t AE = reg_opnd(4);
  localparam hbv_opnd_t AF = reg_opnd(6);
  localparam hbv_opnd_t AG = reg_opnd(8);
  localparam hbv_opnd_t AH = reg_opnd(10);

  // sparse product: first and second partial sums, then the third terms
  localparam hbv_opnd_t N0 = reg_opnd(0);
  localparam hbv_opnd_t N1 = reg_opnd(2);
  localparam hbv_opnd_t N2 = reg_opnd(4);
  localparam hbv_opnd_t N3 = reg_opnd(6);
  localparam hbv_opnd_t N4 = reg_opnd(8);
  localparam hbv_opnd_t N5 = reg_opnd(10);
  localparam hbv_opnd_t M0 = reg_opnd(24);
  localparam hbv_opnd_t M1 = reg_opnd(26);
  localparam hbv_opnd_t M2 = reg_opnd(28);
  localparam hbv_opnd_t M3 = reg_opnd(30);
  localparam hbv_opnd_t M4 = reg_opnd(32);
  localparam hbv_opnd_t M5 = reg_opnd(34);

  // squaring of f: t = ab and a + vb
  localparam hbv_opnd_t ST0 = reg_opnd(48);
  localparam hbv_opnd_t ST1 = reg_opnd(50);
  localparam hbv_opnd_t ST2 = reg_opnd(52);
  localparam hbv_opnd_t SV0 = reg_opnd(54);
  localparam hbv_opnd_t SV1 = reg_opnd(56);
  localparam hbv_opnd_t SV2 = reg_opnd(58);

  // final exponentiation: X = X Y in Fp12, same tower form as f
  localparam hbv_opnd_t XA0 = reg_opnd(40);
  localparam hbv_opnd_t XA1 = reg_opnd(42);
  localparam hbv_opnd_t XA2 = reg_opnd(44);
  localparam hbv_opnd_t XB0 = reg_opnd(46);
  localparam hbv_opnd_t XB1 = reg_opnd(48);
  localparam hbv_opnd_t XB2 = reg_opnd(50);
  localparam hbv_opnd_t YA0 = reg_opnd(52);
  localparam hbv_opnd_t YA1 = reg_opnd(54);
  localparam hbv_opnd_t YA2 = reg_opnd(56);
  localparam hbv_opnd_t YB0 = reg_opnd(58);
  localparam hbv_opnd_t YB1 = reg_opnd(60);
  localparam hbv_opnd_t YB2 = reg_opnd(62);

  // Fp12 inversion: d = a^2 - v b^2 in W0..W2, its adjugate in W3..W5
  localparam hbv_opnd_t DN = reg_opnd(24);  // norm of d to Fp2
  localparam hbv_opnd_t NORM = reg_opnd(30);
  localparam hbv_opnd_t NORM1 = reg_opnd(31);
  localparam hbv_opnd_t DNI = reg_opnd(28);

  // Fp inversion, window table in every other register
  localparam hbv_opnd_t E1 = reg_opnd(40);
  localparam hbv_opnd_t E3 = reg_opnd(42);
  localparam hbv_opnd_t E5 = reg_opnd(44);
  localparam hbv_opnd_t E7 = reg_opnd(46);
  localparam hbv_opnd_t EACC = reg_opnd(41);
  localparam hbv_opnd_t ESQ = reg_opnd(43);

  // FLAGS
  localparam logic [FLAG_W-1:0] F_BAD = 3'd7;  // some pair has P or Q at (0, 0)
  localparam logic [FLAG_W-1:0] F_QX = 3'd0;
  localparam logic [FLAG_W-1:0] F_QY = 3'd1;
  localparam logic [FLAG_W-1:0] F_PX = 3'd2;
  localparam logic [FLAG_W-1:0] F_PY = 3'd3;
  localparam logic [FLAG_W-1:0] F_ONE = 3'd0;  // test for one, coefficient flags 0..6

  // CONSTANTS
  localparam hbv_opnd_t K_ZERO = const_opnd(C_ZERO);
  localparam hbv_opnd_t K_ONE = const_opnd(C_MONT_ONE);
  localparam hbv_opnd_t K_B3 = const_opnd(C_B3_G2);

  // Frobenius coefficient gamma(k, j) of the w^j coefficient for the p^k power
  function automatic hbv_opnd_t frob(int unsigned power, int unsigned j);
    return const_opnd(C_FROB + CONST_W'(10 * (power - 1) + 2 * (j - 1)));
  endfunction

  // PAIR-STORE ACCESS
  function automatic hbv_seq_instr_t pair_load(hbv_mop_e op, hbv_opnd_t dst, int unsigned word);
    return offset(mop2(op, dst, pair_opnd(word)), OFS_NONE, OFS_PAIR, OFS_NONE);
  endfunction

  function automatic hbv_seq_instr_t pair_store(hbv_mop_e op, int unsigned word, hbv_opnd_t src);
    return offset(mop2(op, pair_opnd(word), src), OFS_PAIR, OFS_NONE, OFS_NONE);
  endfunction

  // ROUTINE LAYOUT
  localparam int unsigned L_MILLER = 0;
  localparam int unsigned L_INIT = L_MILLER + 5;
  localparam int unsigned L_START = L_INIT + 16;
  localparam int unsigned L_ENTRY = L_START + 10;
  localparam int unsigned L_CHECK = L_ENTRY + 1;
  localparam int unsigned L_LAST_PAIR = L_CHECK + 5;
  localparam int unsigned L_PLAIN = L_LAST_PAIR + 7;
  localparam int unsigned L_PLAIN_PAIR = L_PLAIN + 4;
  localparam int unsigned L_CONJ = L_PLAIN_PAIR + 6;
  localparam int unsigned L_INFINITY = L_CONJ + 4;
  localparam int unsigned L_SQUARE = L_INFINITY + 1;
  localparam int unsigned L_DBL = L_SQUARE + 64;
  localparam int unsigned L_ADD = L_DBL + 61;
  localparam int unsigned L_SPARSE = L_ADD + 27;
  localparam int unsigned L_F6MUL = L_SPARSE + 33;
  localparam int unsigned L_FINAL = L_F6MUL + 24;
  localparam int unsigned L_INV_LOOP = L_FINAL + 51;
  localparam int unsigned L_INV_END = L_INV_LOOP + 3;
  localparam int unsigned L_HARD = L_INV_END + 24;
  localparam int unsigned L_TEST = L_HARD + 46;
  localparam int unsigned L_EXPX = L_TEST + 16;
  localparam int unsigned L_CYCSQR = L_EXPX + 4;
  localparam int unsigned L_EXPX_END = L_CYCSQR + 36;
  localparam int unsigned L_COPY_XY = L_EXPX_END + 1;
  localparam int unsigned L_COPY_YX = L_COPY_XY + 7;
  localparam int unsigned L_STORE_X = L_COPY_YX + 7;
  localparam int unsigned L_LOAD_Y = L_STORE_X + 7;
  localparam int unsigned L_CONJ_X = L_LOAD_Y + 7;
  localparam int unsigned L_CONJ_Y = L_CONJ_X + 4;
  localparam int unsigned L_FP12MUL = L_CONJ_Y + 4;
  localparam int unsigned L_FROB1 = L_FP12MUL + 38;
  localparam int unsigned L_FROB2 = L_FROB1 + 12;
  localparam int unsigned L_END = L_FROB2 + 6;

  // MICROCODE
  function automatic hbv_seq_instr_t pair_rom(logic [PC_W-1:0] pc);
    hbv_seq_instr_t i;
    case (32'(pc))
      // MILLER LOOP, pair count less one in counter 1
      L_MILLER + 0: i = set_pair(0);
      L_MILLER + 1: i = set_loop_count(1'b1);
      L_MILLER + 2: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_MILLER + 3);
      L_MILLER + 3: i = mop2(MOP_MOV, ONE2, K_ONE);
      L_MILLER + 4: i = mop2(MOP_MOV, hi(ONE2), K_ZERO);

      // T = (Qx, Qy, 1) and P.y negated in every pair. Earlier phases end a job whose P or Q is
      // infinity, so P or Q at (0, 0) here fails the job with INFINITY.
      L_INIT + 0:  i = flag_op(F_BAD, F_BAD, F_BAD, 4'b0000);
      L_INIT + 1:  i = cond(pair_load(MOP_FP2_LOAD, QX, PW_QX), COND_ZERO, F_QX);
      L_INIT + 2:  i = cond(pair_load(MOP_FP2_LOAD, QY, PW_QY), COND_ZERO, F_QY);
      L_INIT + 3:  i = cond(pair_load(MOP_LOAD, PX, PW_PX), COND_ZERO, F_PX);
      L_INIT + 4:  i = cond(pair_load(MOP_LOAD, PYN, PW_PY), COND_ZERO, F_PY);
      L_INIT + 5:  i = pair_store(MOP_FP2_STORE, PW_TX, QX);
      L_INIT + 6:  i = pair_store(MOP_FP2_STORE, PW_TY, QY);
      L_INIT + 7:  i = pair_store(MOP_FP2_STORE, PW_TZ, ONE2);
      L_INIT + 8:  i = mop2(MOP_NEG, PYN, PYN);
      L_INIT + 9:  i = pair_store(MOP_STORE, PW_PY, PYN);
      L_INIT + 10: i = flag_op(F_QX, F_QX, F_QY, TRUTH_AND);
      L_INIT + 11: i = flag_op(F_PX, F_PX, F_PY, TRUTH_AND);
      L_INIT + 12: i = flag_op(F_BAD, F_BAD, F_QX, TRUTH_OR);
      L_INIT + 13: i = flag_op(F_BAD, F_BAD, F_PX, TRUTH_OR);
      L_INIT + 14: i = loop(next_pair(), 1'b1, L_INIT + 1);
      L_INIT + 15: i = branch(F_BAD, 1'b1, L_INFINITY);

      // f = 1, then the bits of |x| after the leading one from the digit ROM
      L_START + 0: i = mop2(MOP_MOV, FA0, K_ONE);
      L_START + 1: i = mop2(MOP_MOV, hi(FA0), K_ZERO);
      L_START + 2: i = mop3(MOP_FP2_SUB, FA1, FA1, FA1);
      L_START + 3: i = mop3(MOP_FP2_SUB, FA2, FA2, FA2);
      L_START + 4: i = mop3(MOP_FP2_SUB, FB0, FB0, FB0);
      L_START + 5: i = mop3(MOP_FP2_SUB, FB1, FB1, FB1);
      L_START + 6: i = mop3(MOP_FP2_SUB, FB2, FB2, FB2);
      L_START + 7: i = exp_init(EXP_X_ABS);
      L_START + 8: i = exp_step(L_CONJ);
      L_START + 9: i = jump(L_ENTRY);

      // one digit entry, counter 0 plain bits and then the bit with the addition when the digit is set
      L_ENTRY + 0: i = exp_step(L_CONJ);
      L_CHECK + 0: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b0, L_PLAIN);
      L_CHECK + 1: i = call(L_SQUARE);
      L_CHECK + 2: i = set_loop_count(1'b1);
      L_CHECK + 3: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_CHECK + 4);
      L_CHECK + 4: i = set_pair(0);
      L_LAST_PAIR + 0: i = call(L_DBL);
      L_LAST_PAIR + 1: i = skip_zero(call(L_ADD));
      L_LAST_PAIR + 2: i = pair_store(MOP_FP2_STORE, PW_TX, TX);
      L_LAST_PAIR + 3: i = pair_store(MOP_FP2_STORE, PW_TY, TY);
      L_LAST_PAIR + 4: i = pair_store(MOP_FP2_STORE, PW_TZ, TZ);
      L_LAST_PAIR + 5: i = loop(next_pair(), 1'b1, L_LAST_PAIR);
      L_LAST_PAIR + 6: i = jump(L_ENTRY);

      L_PLAIN + 0: i = call(L_SQUARE);
      L_PLAIN + 1: i = set_loop_count(1'b1);
      L_PLAIN + 2: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_PLAIN + 3);
      L_PLAIN + 3: i = set_pair(0);
      L_PLAIN_PAIR + 0: i = call(L_DBL);
      L_PLAIN_PAIR + 1: i = pair_store(MOP_FP2_STORE, PW_TX, TX);
      L_PLAIN_PAIR + 2: i = pair_store(MOP_FP2_STORE, PW_TY, TY);
      L_PLAIN_PAIR + 3: i = pair_store(MOP_FP2_STORE, PW_TZ, TZ);
      L_PLAIN_PAIR + 4: i = loop(next_pair(), 1'b1, L_PLAIN_PAIR);
      L_PLAIN_PAIR + 5: i = jump(L_CHECK);

      // x is negative, so f is conjugated once at the end
      L_CONJ + 0: i = mop2(MOP_FP2_NEG, FB0, FB0);
      L_CONJ + 1: i = mop2(MOP_FP2_NEG, FB1, FB1);
      L_CONJ + 2: i = mop2(MOP_FP2_NEG, FB2, FB2);
      L_CONJ + 3: i = done();
      L_INFINITY: i = fail(ST_INFINITY);

      // SQUARE f: (a + bw)^2 = (a + b)(a + vb) - t - vt + 2tw with t = ab, two Karatsuba products
      L_SQUARE + 0:  i = mop3(MOP_FP2_MUL, V0, FA0, FB0);
      L_SQUARE + 1:  i = mop3(MOP_FP2_MUL, V1, FA1, FB1);
      L_SQUARE + 2:  i = mop3(MOP_FP2_MUL, V2, FA2, FB2);
      L_SQUARE + 3:  i = mop3(MOP_FP2_ADD, SA, FA1, FA2);
      L_SQUARE + 4:  i = mop3(MOP_FP2_ADD, SB, FB1, FB2);
      L_SQUARE + 5:  i = mop3(MOP_FP2_MUL, ST0, SA, SB);
      L_SQUARE + 6:  i = mop3(MOP_FP2_ADD, SA, FA0, FA1);
      L_SQUARE + 7:  i = mop3(MOP_FP2_ADD, SB, FB0, FB1);
      L_SQUARE + 8:  i = mop3(MOP_FP2_MUL, ST1, SA, SB);
      L_SQUARE + 9:  i = mop3(MOP_FP2_ADD, SA, FA0, FA2);
      L_SQUARE + 10: i = mop3(MOP_FP2_ADD, SB, FB0, FB2);
      L_SQUARE + 11: i = mop3(MOP_FP2_MUL, ST2, SA, SB);

      L_SQUARE + 12: i = mop2(MOP_FP2_MUL_XI, SV0, FB2);
      L_SQUARE + 13: i = mop3(MOP_FP2_ADD, SV0, FA0, SV0);
      L_SQUARE + 14: i = mop3(MOP_FP2_ADD, SV1, FA1, FB0);
      L_SQUARE + 15: i = mop3(MOP_FP2_ADD, SV2, FA2, FB1);
      L_SQUARE + 16: i = mop3(MOP_FP2_ADD, FA0, FA0, FB0);
      L_SQUARE + 17: i = mop3(MOP_FP2_ADD, FA1, FA1, FB1);
      L_SQUARE + 18: i = mop3(MOP_FP2_ADD, FA2, FA2, FB2);
      L_SQUARE + 19: i = mop3(MOP_FP2_MUL, W0, FA0, SV0);
      L_SQUARE + 20: i = mop3(MOP_FP2_MUL, W1, FA1, SV1);
      L_SQUARE + 21: i = mop3(MOP_FP2_MUL, W2, FA2, SV2);
      L_SQUARE + 22: i = mop3(MOP_FP2_ADD, W3, FA1, FA2);
      L_SQUARE + 23: i = mop3(MOP_FP2_ADD, W4, SV1, SV2);
      L_SQUARE + 24: i = mop3(MOP_FP2_MUL, R0, W3, W4);
      L_SQUARE + 25: i = mop3(MOP_FP2_ADD, W3, FA0, FA1);
      L_SQUARE + 26: i = mop3(MOP_FP2_ADD, W4, SV0, SV1);
      L_SQUARE + 27: i = mop3(MOP_FP2_MUL, R1, W3, W4);
      L_SQUARE + 28: i = mop3(MOP_FP2_ADD, W3, FA0, FA2);
      L_SQUARE + 29: i = mop3(MOP_FP2_ADD, W4, SV0, SV2);
      L_SQUARE + 30: i = mop3(MOP_FP2_MUL, R2, W3, W4);

      L_SQUARE + 31: i = mop3(MOP_FP2_SUB, ST0, ST0, V1);
      L_SQUARE + 32: i = mop3(MOP_FP2_SUB, ST0, ST0, V2);
      L_SQUARE + 33: i = mop2(MOP_FP2_MUL_XI, ST0, ST0);
      L_SQUARE + 34: i = mop3(MOP_FP2_ADD, ST0, ST0, V0);
      L_SQUARE + 35: i = mop3(MOP_FP2_SUB, ST1, ST1, V0);
      L_SQUARE + 36: i = mop3(MOP_FP2_SUB, ST1, ST1, V1);
      L_SQUARE + 37: i = mop2(MOP_FP2_MUL_XI, SA, V2);
      L_SQUARE + 38: i = mop3(MOP_FP2_ADD, ST1, ST1, SA);
      L_SQUARE + 39: i = mop3(MOP_FP2_SUB, ST2, ST2, V0);
      L_SQUARE + 40: i = mop3(MOP_FP2_SUB, ST2, ST2, V2);
      L_SQUARE + 41: i = mop3(MOP_FP2_ADD, ST2, ST2, V1);

      L_SQUARE + 42: i = mop3(MOP_FP2_SUB, R0, R0, W1);
      L_SQUARE + 43: i = mop3(MOP_FP2_SUB, R0, R0, W2);
      L_SQUARE + 44: i = mop2(MOP_FP2_MUL_XI, R0, R0);
      L_SQUARE + 45: i = mop3(MOP_FP2_ADD, R0, R0, W0);
      L_SQUARE + 46: i = mop3(MOP_FP2_SUB, R1, R1, W0);
      L_SQUARE + 47: i = mop3(MOP_FP2_SUB, R1, R1, W1);
      L_SQUARE + 48: i = mop2(MOP_FP2_MUL_XI, W3, W2);
      L_SQUARE + 49: i = mop3(MOP_FP2_ADD, R1, R1, W3);
      L_SQUARE + 50: i = mop3(MOP_FP2_SUB, R2, R2, W0);
      L_SQUARE + 51: i = mop3(MOP_FP2_SUB, R2, R2, W2);
      L_SQUARE + 52: i = mop3(MOP_FP2_ADD, R2, R2, W1);

      L_SQUARE + 53: i = mop2(MOP_FP2_X2, FB0, ST0);
      L_SQUARE + 54: i = mop2(MOP_FP2_X2, FB1, ST1);
      L_SQUARE + 55: i = mop2(MOP_FP2_X2, FB2, ST2);
      L_SQUARE + 56: i = mop3(MOP_FP2_SUB, FA0, R0, ST0);
      L_SQUARE + 57: i = mop2(MOP_FP2_MUL_XI, SV0, ST2);
      L_SQUARE + 58: i = mop3(MOP_FP2_SUB, FA0, FA0, SV0);
      L_SQUARE + 59: i = mop3(MOP_FP2_SUB, FA1, R1, ST1);
      L_SQUARE + 60: i = mop3(MOP_FP2_SUB, FA1, FA1, ST0);
      L_SQUARE + 61: i = mop3(MOP_FP2_SUB, FA2, R2, ST2);
      L_SQUARE + 62: i = mop3(MOP_FP2_SUB, FA2, FA2, ST1);
      L_SQUARE + 63: i = ret();

      // DOUBLING STEP of T with its line at P, homogeneous, T scaled by 4
      L_DBL + 0:  i = pair_load(MOP_FP2_LOAD, TX, PW_TX);
      L_DBL + 1:  i = pair_load(MOP_FP2_LOAD, TY, PW_TY);
      L_DBL + 2:  i = pair_load(MOP_FP2_LOAD, TZ, PW_TZ);
      L_DBL + 3:  i = pair_load(MOP_LOAD, PX, PW_PX);
      L_DBL + 4:  i = pair_load(MOP_LOAD, PYN, PW_PY);
      L_DBL + 5:  i = mop2(MOP_FP2_SQR, DB, TY);
      L_DBL + 6:  i = mop2(MOP_FP2_SQR, DC, TZ);
      L_DBL + 7:  i = mop2(MOP_FP2_SQR, DXX, TX);
      L_DBL + 8:  i = mop3(MOP_FP2_MUL, DH, TY, TZ);
      L_DBL + 9:  i = mop3(MOP_FP2_MUL, DXY, TX, TY);
      L_DBL + 10: i = mop3(MOP_FP2_MUL, DE, DC, K_B3);
      L_DBL + 11: i = mop2(MOP_FP2_X2, DH, DH);
      L_DBL + 12: i = mop3(MOP_FP2_SUB, L0, DE, DB);
      L_DBL + 13: i = mop2(MOP_FP2_X3, DXX, DXX);
      L_DBL + 14: i = mop3(MOP_FP2_MUL_FP, L2, DXX, PX);
      L_DBL + 15: i = mop3(MOP_FP2_MUL_FP, L3, DH, PYN);
      L_DBL + 16: i = mop2(MOP_FP2_X3, DD, DE);
      L_DBL + 17: i = mop3(MOP_FP2_ADD, DS, DB, DD);
      L_DBL + 18: i = mop3(MOP_FP2_SUB, DD, DB, DD);
      L_DBL + 19: i = mop3(MOP_FP2_MUL, TX, DXY, DD);
      L_DBL + 20: i = mop3(MOP_FP2_MUL, TZ, DB, DH);
      L_DBL + 21: i = mop2(MOP_FP2_SQR, DS, DS);
      L_DBL + 22: i = mop2(MOP_FP2_SQR, DE, DE);

      // line product, as at L_SPARSE
      L_DBL + 23: i = mop2(MOP_FP2_MUL_XI, XL2, L2);
      L_DBL + 24: i = mop2(MOP_FP2_MUL_XI, XL3, L3);
      L_DBL + 25: i = mop3(MOP_FP2_MUL, N0, L0, FA0);
      L_DBL + 26: i = mop3(MOP_FP2_MUL, N1, L0, FB0);
      L_DBL + 27: i = mop3(MOP_FP2_MUL, N2, L0, FA1);
      L_DBL + 28: i = mop3(MOP_FP2_MUL, N3, L0, FB1);
      L_DBL + 29: i = mop3(MOP_FP2_MUL, N4, L0, FA2);
      L_DBL + 30: i = mop3(MOP_FP2_MUL, N5, L0, FB2);
      L_DBL + 31: i = mop3(MOP_FP2_MUL, M0, XL2, FA2);
      L_DBL + 32: i = mop3(MOP_FP2_MUL, M1, XL2, FB2);
      L_DBL + 33: i = mop3(MOP_FP2_MUL, M2, L2, FA0);
      L_DBL + 34: i = mop3(MOP_FP2_MUL, M3, L2, FB0);
      L_DBL + 35: i = mop3(MOP_FP2_MUL, M4, L2, FA1);
      L_DBL + 36: i = mop3(MOP_FP2_MUL, M5, L2, FB1);
      L_DBL + 37: i = mop3(MOP_FP2_ADD, N0, N0, M0);
      L_DBL + 38: i = mop3(MOP_FP2_ADD, N1, N1, M1);
      L_DBL + 39: i = mop3(MOP_FP2_ADD, N2, N2, M2);
      L_DBL + 40: i = mop3(MOP_FP2_ADD, N3, N3, M3);
      L_DBL + 41: i = mop3(MOP_FP2_ADD, N4, N4, M4);
      L_DBL + 42: i = mop3(MOP_FP2_ADD, N5, N5, M5);
      L_DBL + 43: i = mop3(MOP_FP2_MUL, M0, XL3, FB1);
      L_DBL + 44: i = mop3(MOP_FP2_MUL, M1, XL3, FA2);
      L_DBL + 45: i = mop3(MOP_FP2_MUL, M2, XL3, FB2);
      L_DBL + 46: i = mop3(MOP_FP2_MUL, M3, L3, FA0);
      L_DBL + 47: i = mop3(MOP_FP2_MUL, M4, L3, FB0);
      L_DBL + 48: i = mop3(MOP_FP2_MUL, M5, L3, FA1);
      L_DBL + 49: i = mop3(MOP_FP2_ADD, FA0, N0, M0);
      L_DBL + 50: i = mop3(MOP_FP2_ADD, FB0, N1, M1);
      L_DBL + 51: i = mop3(MOP_FP2_ADD, FA1, N2, M2);
      L_DBL + 52: i = mop3(MOP_FP2_ADD, FB1, N3, M3);
      L_DBL + 53: i = mop3(MOP_FP2_ADD, FA2, N4, M4);
      L_DBL + 54: i = mop3(MOP_FP2_ADD, FB2, N5, M5);

      // T
      L_DBL + 55: i = mop2(MOP_FP2_X2, TX, TX);
      L_DBL + 56: i = mop2(MOP_FP2_X4, TZ, TZ);
      L_DBL + 57: i = mop2(MOP_FP2_X4, DE, DE);
      L_DBL + 58: i = mop2(MOP_FP2_X3, DE, DE);
      L_DBL + 59: i = mop3(MOP_FP2_SUB, TY, DS, DE);
      L_DBL + 60: i = ret();

      // ADDITION STEP of Q to T with its line at P
      L_ADD + 0:  i = pair_load(MOP_FP2_LOAD, QX, PW_QX);
      L_ADD + 1:  i = pair_load(MOP_FP2_LOAD, QY, PW_QY);
      L_ADD + 2:  i = mop3(MOP_FP2_MUL, AT1, QY, TZ);
      L_ADD + 3:  i = mop3(MOP_FP2_MUL, AT2, QX, TZ);
      L_ADD + 4:  i = mop3(MOP_FP2_SUB, ATH, TY, AT1);
      L_ADD + 5:  i = mop3(MOP_FP2_SUB, ALA, TX, AT2);
      L_ADD + 6:  i = mop2(MOP_FP2_SQR, AC, ATH);
      L_ADD + 7:  i = mop2(MOP_FP2_SQR, AD, ALA);
      L_ADD + 8:  i = mop3(MOP_FP2_MUL_FP, L2, ATH, PX);
      L_ADD + 9:  i = mop3(MOP_FP2_MUL_FP, L3, ALA, PYN);
      L_ADD + 10: i = mop3(MOP_FP2_MUL, AU, ALA, QY);
      L_ADD + 11: i = mop3(MOP_FP2_MUL, AV, ATH, QX);
      L_ADD + 12: i = mop3(MOP_FP2_MUL, AE, ALA, AD);
      L_ADD + 13: i = mop3(MOP_FP2_MUL, AF, TZ, AC);
      L_ADD + 14: i = mop3(MOP_FP2_MUL, AG, TX, AD);
      L_ADD + 15: i = mop3(MOP_FP2_SUB, L0, AU, AV);
      L_ADD + 16: i = mop2(MOP_FP2_X2, AH, AG);
      L_ADD + 17: i = mop3(MOP_FP2_SUB, AH, AF, AH);
      L_ADD + 18: i = mop3(MOP_FP2_ADD, AH, AH, AE);
      L_ADD + 19: i = mop3(MOP_FP2_MUL, TX, ALA, AH);
      L_ADD + 20: i = mop3(MOP_FP2_SUB, AG, AG, AH);
      L_ADD + 21: i = mop3(MOP_FP2_MUL, TZ, AE, TZ);
      L_ADD + 22: i = mop3(MOP_FP2_MUL, AU, AE, TY);
      L_ADD + 23: i = mop3(MOP_FP2_MUL, TY, ATH, AG);
      L_ADD + 24: i = mop3(MOP_FP2_SUB, TY, TY, AU);
      L_ADD + 25: i = call(L_SPARSE);
      L_ADD + 26: i = ret();

      // SPARSE PRODUCT f = f (c0 + c2 w^2 + c3 w^3), the wrapped terms scaled by xi.
      // Products of the three coefficients one by one take 18 products and 14 linear operations,
      // against 13 and about 29 for the Karatsuba form, which would bind the sequencer and the
      // linear lane.
      L_SPARSE + 0:  i = mop2(MOP_FP2_MUL_XI, XL2, L2);
      L_SPARSE + 1:  i = mop2(MOP_FP2_MUL_XI, XL3, L3);
      L_SPARSE + 2:  i = mop3(MOP_FP2_MUL, N0, L0, FA0);
      L_SPARSE + 3:  i = mop3(MOP_FP2_MUL, N1, L0, FB0);
      L_SPARSE + 4:  i = mop3(MOP_FP2_MUL, N2, L0, FA1);
      L_SPARSE + 5:  i = mop3(MOP_FP2_MUL, N3, L0, FB1);
      L_SPARSE + 6:  i = mop3(MOP_FP2_MUL, N4, L0, FA2);
      L_SPARSE + 7:  i = mop3(MOP_FP2_MUL, N5, L0, FB2);
      L_SPARSE + 8:  i = mop3(MOP_FP2_MUL, M0, XL2, FA2);
      L_SPARSE + 9:  i = mop3(MOP_FP2_MUL, M1, XL2, FB2);
      L_SPARSE + 10: i = mop3(MOP_FP2_MUL, M2, L2, FA0);
      L_SPARSE + 11: i = mop3(MOP_FP2_MUL, M3, L2, FB0);
      L_SPARSE + 12: i = mop3(MOP_FP2_MUL, M4, L2, FA1);
      L_SPARSE + 13: i = mop3(MOP_FP2_MUL, M5, L2, FB1);
      L_SPARSE + 14: i = mop3(MOP_FP2_ADD, N0, N0, M0);
      L_SPARSE + 15: i = mop3(MOP_FP2_ADD, N1, N1, M1);
      L_SPARSE + 16: i = mop3(MOP_FP2_ADD, N2, N2, M2);
      L_SPARSE + 17: i = mop3(MOP_FP2_ADD, N3, N3, M3);
      L_SPARSE + 18: i = mop3(MOP_FP2_ADD, N4, N4, M4);
      L_SPARSE + 19: i = mop3(MOP_FP2_ADD, N5, N5, M5);
      L_SPARSE + 20: i = mop3(MOP_FP2_MUL, M0, XL3, FB1);
      L_SPARSE + 21: i = mop3(MOP_FP2_MUL, M1, XL3, FA2);
      L_SPARSE + 22: i = mop3(MOP_FP2_MUL, M2, XL3, FB2);
      L_SPARSE + 23: i = mop3(MOP_FP2_MUL, M3, L3, FA0);
      L_SPARSE + 24: i = mop3(MOP_FP2_MUL, M4, L3, FB0);
      L_SPARSE + 25: i = mop3(MOP_FP2_MUL, M5, L3, FA1);
      L_SPARSE + 26: i = mop3(MOP_FP2_ADD, FA0, N0, M0);
      L_SPARSE + 27: i = mop3(MOP_FP2_ADD, FB0, N1, M1);
      L_SPARSE + 28: i = mop3(MOP_FP2_ADD, FA1, N2, M2);
      L_SPARSE + 29: i = mop3(MOP_FP2_ADD, FB1, N3, M3);
      L_SPARSE + 30: i = mop3(MOP_FP2_ADD, FA2, N4, M4);
      L_SPARSE + 31: i = mop3(MOP_FP2_ADD, FB2, N5, M5);
      L_SPARSE + 32: i = ret();

      // FP6 PRODUCT R = FA FB, Karatsuba
      L_F6MUL + 0:  i = mop3(MOP_FP2_MUL, V0, FA0, FB0);
      L_F6MUL + 1:  i = mop3(MOP_FP2_MUL, V1, FA1, FB1);
      L_F6MUL + 2:  i = mop3(MOP_FP2_MUL, V2, FA2, FB2);
      L_F6MUL + 3:  i = mop3(MOP_FP2_ADD, SA, FA1, FA2);
      L_F6MUL + 4:  i = mop3(MOP_FP2_ADD, SB, FB1, FB2);
      L_F6MUL + 5:  i = mop3(MOP_FP2_MUL, R0, SA, SB);
      L_F6MUL + 6:  i = mop3(MOP_FP2_ADD, SA, FA0, FA1);
      L_F6MUL + 7:  i = mop3(MOP_FP2_ADD, SB, FB0, FB1);
      L_F6MUL + 8:  i = mop3(MOP_FP2_MUL, R1, SA, SB);
      L_F6MUL + 9:  i = mop3(MOP_FP2_ADD, SA, FA0, FA2);
      L_F6MUL + 10: i = mop3(MOP_FP2_ADD, SB, FB0, FB2);
      L_F6MUL + 11: i = mop3(MOP_FP2_MUL, R2, SA, SB);
      L_F6MUL + 12: i = mop3(MOP_FP2_SUB, R0, R0, V1);
      L_F6MUL + 13: i = mop3(MOP_FP2_SUB, R0, R0, V2);
      L_F6MUL + 14: i = mop2(MOP_FP2_MUL_XI, R0, R0);
      L_F6MUL + 15: i = mop3(MOP_FP2_ADD, R0, R0, V0);
      L_F6MUL + 16: i = mop3(MOP_FP2_SUB, R1, R1, V0);
      L_F6MUL + 17: i = mop3(MOP_FP2_SUB, R1, R1, V1);
      L_F6MUL + 18: i = mop2(MOP_FP2_MUL_XI, SA, V2);
      L_F6MUL + 19: i = mop3(MOP_FP2_ADD, R1, R1, SA);
      L_F6MUL + 20: i = mop3(MOP_FP2_SUB, R2, R2, V0);
      L_F6MUL + 21: i = mop3(MOP_FP2_SUB, R2, R2, V2);
      L_F6MUL + 22: i = mop3(MOP_FP2_ADD, R2, R2, V1);
      L_F6MUL + 23: i = ret();

      // FINAL EXPONENTIATION, easy part: f^(p^6 - 1) = conj(f) (a - bw) / (a^2 - v b^2)
      L_FINAL + 0:  i = mop2(MOP_FP2_MOV, YA0, FA0);
      L_FINAL + 1:  i = mop2(MOP_FP2_MOV, YA1, FA1);
      L_FINAL + 2:  i = mop2(MOP_FP2_MOV, YA2, FA2);
      L_FINAL + 3:  i = mop2(MOP_FP2_MOV, YB0, FB0);
      L_FINAL + 4:  i = mop2(MOP_FP2_MOV, YB1, FB1);
      L_FINAL + 5:  i = mop2(MOP_FP2_MOV, YB2, FB2);
      L_FINAL + 6:  i = mop2(MOP_FP2_MOV, FB0, FA0);
      L_FINAL + 7:  i = mop2(MOP_FP2_MOV, FB1, FA1);
      L_FINAL + 8:  i = mop2(MOP_FP2_MOV, FB2, FA2);
      L_FINAL + 9:  i = call(L_F6MUL);
      L_FINAL + 10: i = mop2(MOP_FP2_MOV, W0, R0);
      L_FINAL + 11: i = mop2(MOP_FP2_MOV, W1, R1);
      L_FINAL + 12: i = mop2(MOP_FP2_MOV, W2, R2);
      L_FINAL + 13: i = mop2(MOP_FP2_MOV, FA0, YB0);
      L_FINAL + 14: i = mop2(MOP_FP2_MOV, FA1, YB1);
      L_FINAL + 15: i = mop2(MOP_FP2_MOV, FA2, YB2);
      L_FINAL + 16: i = mop2(MOP_FP2_MOV, FB0, YB0);
      L_FINAL + 17: i = mop2(MOP_FP2_MOV, FB1, YB1);
      L_FINAL + 18: i = mop2(MOP_FP2_MOV, FB2, YB2);
      L_FINAL + 19: i = call(L_F6MUL);
      L_FINAL + 20: i = mop2(MOP_FP2_MUL_XI, SA, R2);
      L_FINAL + 21: i = mop3(MOP_FP2_SUB, W0, W0, SA);
      L_FINAL + 22: i = mop3(MOP_FP2_SUB, W1, W1, R0);
      L_FINAL + 23: i = mop3(MOP_FP2_SUB, W2, W2, R1);

      // inverse of d in Fp6, adjugate over its norm to Fp2
      L_FINAL + 24: i = mop2(MOP_FP2_SQR, R0, W0);
      L_FINAL + 25: i = mop3(MOP_FP2_MUL, R1, W1, W2);
      L_FINAL + 26: i = mop2(MOP_FP2_SQR, R2, W2);
      L_FINAL + 27: i = mop3(MOP_FP2_MUL, V0, W0, W1);
      L_FINAL + 28: i = mop2(MOP_FP2_SQR, V1, W1);
      L_FINAL + 29: i = mop3(MOP_FP2_MUL, V2, W0, W2);
      L_FINAL + 30: i = mop2(MOP_FP2_MUL_XI, R1, R1);
      L_FINAL + 31: i = mop3(MOP_FP2_SUB, W3, R0, R1);
      L_FINAL + 32: i = mop2(MOP_FP2_MUL_XI, R2, R2);
      L_FINAL + 33: i = mop3(MOP_FP2_SUB, W4, R2, V0);
      L_FINAL + 34: i = mop3(MOP_FP2_SUB, W5, V1, V2);
      L_FINAL + 35: i = mop3(MOP_FP2_MUL, DN, W0, W3);
      L_FINAL + 36: i = mop3(MOP_FP2_MUL, R1, W2, W4);
      L_FINAL + 37: i = mop3(MOP_FP2_MUL, R2, W1, W5);
      L_FINAL + 38: i = mop3(MOP_FP2_ADD, R1, R1, R2);
      L_FINAL + 39: i = mop2(MOP_FP2_MUL_XI, R1, R1);
      L_FINAL + 40: i = mop3(MOP_FP2_ADD, DN, DN, R1);

      // 1 / N = conj(N) / (n0^2 + n1^2), squares as (a + 0)(a - 0)
      L_FINAL + 41: i = mop3(MOP_MUL_SD, NORM, DN, K_ZERO);
      L_FINAL + 42: i = mop3(MOP_MUL_SD, NORM1, hi(DN), K_ZERO);
      L_FINAL + 43: i = mop3(MOP_ADD, E1, NORM, NORM1);
      L_FINAL + 44: i = mop3(MOP_MUL_SD, ESQ, E1, K_ZERO);
      L_FINAL + 45: i = mop3(MOP_MUL, E3, E1, ESQ);
      L_FINAL + 46: i = mop3(MOP_MUL, E5, E3, ESQ);
      L_FINAL + 47: i = mop3(MOP_MUL, E7, E5, ESQ);
      L_FINAL + 48: i = exp_init(EXP_INVERSE);
      L_FINAL + 49: i = exp_step(L_INV_LOOP);
      L_FINAL + 50: i = offset(mop2(MOP_MOV, EACC, E1), OFS_NONE, OFS_DIGIT_FP, OFS_NONE);
      L_INV_LOOP + 0: i = exp_step(L_INV_END);
      L_INV_LOOP + 1: i = loop(mop3(MOP_MUL_SD, EACC, EACC, K_ZERO), 1'b0, L_INV_LOOP + 1);
      L_INV_LOOP + 2: begin
        i = offset(mop3(MOP_MUL, EACC, EACC, E1), OFS_NONE, OFS_NONE, OFS_DIGIT_FP);
        i = then_jump(skip_zero(i), L_INV_LOOP);
      end
      L_INV_END + 0: i = mop2(MOP_FP2_CONJ, DNI, DN);
      L_INV_END + 1: i = mop3(MOP_FP2_MUL_FP, DNI, DNI, EACC);
      L_INV_END + 2: i = mop3(MOP_FP2_MUL, W0, W3, DNI);
      L_INV_END + 3: i = mop3(MOP_FP2_MUL, W1, W4, DNI);
      L_INV_END + 4: i = mop3(MOP_FP2_MUL, W2, W5, DNI);

      // X = (a - bw) / d, Y = conj(f), X = X Y
      L_INV_END + 5:  i = mop2(MOP_FP2_MOV, FA0, YA0);
      L_INV_END + 6:  i = mop2(MOP_FP2_MOV, FA1, YA1);
      L_INV_END + 7:  i = mop2(MOP_FP2_MOV, FA2, YA2);
      L_INV_END + 8:  i = mop2(MOP_FP2_MOV, FB0, W0);
      L_INV_END + 9:  i = mop2(MOP_FP2_MOV, FB1, W1);
      L_INV_END + 10: i = mop2(MOP_FP2_MOV, FB2, W2);
      L_INV_END + 11: i = call(L_F6MUL);
      L_INV_END + 12: i = mop2(MOP_FP2_MOV, XA0, R0);
      L_INV_END + 13: i = mop2(MOP_FP2_MOV, XA1, R1);
      L_INV_END + 14: i = mop2(MOP_FP2_MOV, XA2, R2);
      L_INV_END + 15: i = mop2(MOP_FP2_MOV, FA0, YB0);
      L_INV_END + 16: i = mop2(MOP_FP2_MOV, FA1, YB1);
      L_INV_END + 17: i = mop2(MOP_FP2_MOV, FA2, YB2);
      L_INV_END + 18: i = call(L_F6MUL);
      L_INV_END + 19: i = mop2(MOP_FP2_NEG, XB0, R0);
      L_INV_END + 20: i = mop2(MOP_FP2_NEG, XB1, R1);
      L_INV_END + 21: i = mop2(MOP_FP2_NEG, XB2, R2);
      L_INV_END + 22: i = call(L_CONJ_Y);
      L_INV_END + 23: i = call(L_FP12MUL);

      // g = X^(p^2) X
      L_HARD + 0: i = call(L_COPY_XY);
      L_HARD + 1: i = call(L_FROB2);
      L_HARD + 2: i = call(L_FP12MUL);

      // HARD PART to the power 3 (p^4 - p^2 + 1) / r = (x - 1)^2 (x + p) (x^2 + p^2 - 1) + 3.
      // The factor 3 is prime to r and leaves the test for one unchanged. Pair 0 keeps g and
      // pair 1 is spill space.
      L_HARD + 3: i = set_pair(0);
      L_HARD + 4: i = call(L_STORE_X);

      // a = g^(x - 1) = conj(g^|x|) conj(g), then b = a^(x - 1)
      L_HARD + 5:  i = call(L_COPY_XY);
      L_HARD + 6:  i = call(L_EXPX);
      L_HARD + 7:  i = call(L_CONJ_X);
      L_HARD + 8:  i = call(L_CONJ_Y);
      L_HARD + 9:  i = call(L_FP12MUL);
      L_HARD + 10: i = call(L_COPY_XY);
      L_HARD + 11: i = call(L_EXPX);
      L_HARD + 12: i = call(L_CONJ_X);
      L_HARD + 13: i = call(L_CONJ_Y);
      L_HARD + 14: i = call(L_FP12MUL);
      L_HARD + 15: i = set_pair(1);

      // c = b^x b^p
      L_HARD + 16: i = call(L_COPY_XY);
      L_HARD + 17: i = call(L_EXPX);
      L_HARD + 18: i = call(L_CONJ_X);
      L_HARD + 19: i = call(L_STORE_X);
      L_HARD + 20: i = call(L_COPY_YX);
      L_HARD + 21: i = call(L_FROB1);
      L_HARD + 22: i = call(L_LOAD_Y);
      L_HARD + 23: i = call(L_FP12MUL);

      // d = c^(x^2) c^(p^2) conj(c)
      L_HARD + 24: i = call(L_STORE_X);
      L_HARD + 25: i = call(L_COPY_XY);
      L_HARD + 26: i = call(L_EXPX);
      L_HARD + 27: i = call(L_COPY_XY);
      L_HARD + 28: i = call(L_EXPX);
      L_HARD + 29: i = call(L_LOAD_Y);
      L_HARD + 30: i = call(L_STORE_X);
      L_HARD + 31: i = call(L_COPY_YX);
      L_HARD + 32: i = call(L_FROB2);
      L_HARD + 33: i = call(L_CONJ_Y);
      L_HARD + 34: i = call(L_FP12MUL);
      L_HARD + 35: i = call(L_LOAD_Y);
      L_HARD + 36: i = call(L_FP12MUL);

      // d g^3, with Y = g
      L_HARD + 37: i = set_pair(0);
      L_HARD + 38: i = call(L_LOAD_Y);
      L_HARD + 39: i = set_pair(1);
      L_HARD + 40: i = call(L_STORE_X);
      L_HARD + 41: i = call(L_COPY_YX);
      L_HARD + 42: i = call(L_FP12MUL);
      L_HARD + 43: i = call(L_FP12MUL);
      L_HARD + 44: i = call(L_LOAD_Y);
      L_HARD + 45: i = call(L_FP12MUL);

      // TEST FOR ONE
      L_TEST + 0:  i = cond(mop3(MOP_SUB, W0, XA0, K_ONE), COND_ZERO, 3'd0);
      L_TEST + 1:  i = cond(mop2(MOP_MOV, hi(W0), hi(XA0)), COND_ZERO, 3'd1);
      L_TEST + 2:  i = cond(mop2(MOP_FP2_MOV, W1, XA1), COND_ZERO, 3'd2);
      L_TEST + 3:  i = cond(mop2(MOP_FP2_MOV, W2, XA2), COND_ZERO, 3'd3);
      L_TEST + 4:  i = cond(mop2(MOP_FP2_MOV, W3, XB0), COND_ZERO, 3'd4);
      L_TEST + 5:  i = cond(mop2(MOP_FP2_MOV, W4, XB1), COND_ZERO, 3'd5);
      L_TEST + 6:  i = cond(mop2(MOP_FP2_MOV, W5, XB2), COND_ZERO, 3'd6);
      L_TEST + 7:  i = flag_op(3'd0, 3'd0, 3'd1, TRUTH_AND);
      L_TEST + 8:  i = flag_op(3'd2, 3'd2, 3'd3, TRUTH_AND);
      L_TEST + 9:  i = flag_op(3'd4, 3'd4, 3'd5, TRUTH_AND);
      L_TEST + 10: i = flag_op(3'd0, 3'd0, 3'd2, TRUTH_AND);
      L_TEST + 11: i = flag_op(3'd4, 3'd4, 3'd6, TRUTH_AND);
      L_TEST + 12: i = flag_op(F_ONE, 3'd0, 3'd4, TRUTH_AND);
      L_TEST + 13: i = branch(F_ONE, 1'b0, L_TEST + 15);
      L_TEST + 14: i = done();
      L_TEST + 15: i = fail(ST_INVALID);

      // X = Y^|x|, one cyclotomic squaring of X per bit, three Fp4 squarings each
      L_EXPX + 0: i = call(L_COPY_YX);
      L_EXPX + 1: i = exp_init(EXP_X_ABS);
      L_EXPX + 2: i = exp_step(L_EXPX_END);
      L_EXPX + 3: i = exp_step(L_EXPX_END);
      L_CYCSQR + 0:  i = mop2(MOP_FP2_SQR, W0, XA0);
      L_CYCSQR + 1:  i = mop2(MOP_FP2_SQR, W1, XB1);
      L_CYCSQR + 2:  i = mop3(MOP_FP2_MUL, W2, XA0, XB1);
      L_CYCSQR + 3:  i = mop2(MOP_FP2_SQR, W3, XB0);
      L_CYCSQR + 4:  i = mop2(MOP_FP2_SQR, W4, XA2);
      L_CYCSQR + 5:  i = mop3(MOP_FP2_MUL, W5, XB0, XA2);
      L_CYCSQR + 6:  i = mop2(MOP_FP2_SQR, V0, XA1);
      L_CYCSQR + 7:  i = mop2(MOP_FP2_SQR, V1, XB2);
      L_CYCSQR + 8:  i = mop3(MOP_FP2_MUL, V2, XA1, XB2);
      L_CYCSQR + 9:  i = mop2(MOP_FP2_MUL_XI, W1, W1);
      L_CYCSQR + 10: i = mop3(MOP_FP2_ADD, W0, W0, W1);
      L_CYCSQR + 11: i = mop2(MOP_FP2_MUL_XI, W4, W4);
      L_CYCSQR + 12: i = mop3(MOP_FP2_ADD, W3, W3, W4);
      L_CYCSQR + 13: i = mop2(MOP_FP2_MUL_XI, V1, V1);
      L_CYCSQR + 14: i = mop3(MOP_FP2_ADD, V0, V0, V1);
      L_CYCSQR + 15: i = mop3(MOP_FP2_SUB, XA0, W0, XA0);
      L_CYCSQR + 16: i = mop2(MOP_FP2_X2, XA0, XA0);
      L_CYCSQR + 17: i = mop3(MOP_FP2_ADD, XA0, XA0, W0);
      L_CYCSQR + 18: i = mop2(MOP_FP2_X3, W2, W2);
      L_CYCSQR + 19: i = mop3(MOP_FP2_ADD, XB1, XB1, W2);
      L_CYCSQR + 20: i = mop2(MOP_FP2_X2, XB1, XB1);
      L_CYCSQR + 21: i = mop3(MOP_FP2_SUB, XA1, W3, XA1);
      L_CYCSQR + 22: i = mop2(MOP_FP2_X2, XA1, XA1);
      L_CYCSQR + 23: i = mop3(MOP_FP2_ADD, XA1, XA1, W3);
      L_CYCSQR + 24: i = mop2(MOP_FP2_X3, W5, W5);
      L_CYCSQR + 25: i = mop3(MOP_FP2_ADD, XB2, XB2, W5);
      L_CYCSQR + 26: i = mop2(MOP_FP2_X2, XB2, XB2);
      L_CYCSQR + 27: i = mop2(MOP_FP2_MUL_XI, V2, V2);
      L_CYCSQR + 28: i = mop2(MOP_FP2_X3, V2, V2);
      L_CYCSQR + 29: i = mop3(MOP_FP2_ADD, XB0, XB0, V2);
      L_CYCSQR + 30: i = mop2(MOP_FP2_X2, XB0, XB0);
      L_CYCSQR + 31: i = mop3(MOP_FP2_SUB, XA2, V0, XA2);
      L_CYCSQR + 32: i = mop2(MOP_FP2_X2, XA2, XA2);
      L_CYCSQR + 33: i = loop(mop3(MOP_FP2_ADD, XA2, XA2, V0), 1'b0, L_CYCSQR);
      L_CYCSQR + 34: i = skip_zero(call(L_FP12MUL));
      L_CYCSQR + 35: i = jump(L_EXPX + 3);
      L_EXPX_END: i = ret();

      // MOVES OF X AND Y
      L_COPY_XY + 0: i = mop2(MOP_FP2_MOV, YA0, XA0);
      L_COPY_XY + 1: i = mop2(MOP_FP2_MOV, YA1, XA1);
      L_COPY_XY + 2: i = mop2(MOP_FP2_MOV, YA2, XA2);
      L_COPY_XY + 3: i = mop2(MOP_FP2_MOV, YB0, XB0);
      L_COPY_XY + 4: i = mop2(MOP_FP2_MOV, YB1, XB1);
      L_COPY_XY + 5: i = mop2(MOP_FP2_MOV, YB2, XB2);
      L_COPY_XY + 6: i = ret();

      L_COPY_YX + 0: i = mop2(MOP_FP2_MOV, XA0, YA0);
      L_COPY_YX + 1: i = mop2(MOP_FP2_MOV, XA1, YA1);
      L_COPY_YX + 2: i = mop2(MOP_FP2_MOV, XA2, YA2);
      L_COPY_YX + 3: i = mop2(MOP_FP2_MOV, XB0, YB0);
      L_COPY_YX + 4: i = mop2(MOP_FP2_MOV, XB1, YB1);
      L_COPY_YX + 5: i = mop2(MOP_FP2_MOV, XB2, YB2);
      L_COPY_YX + 6: i = ret();

      L_STORE_X + 0: i = pair_store(MOP_FP2_STORE, 0, XA0);
      L_STORE_X + 1: i = pair_store(MOP_FP2_STORE, 2, XA1);
      L_STORE_X + 2: i = pair_store(MOP_FP2_STORE, 4, XA2);
      L_STORE_X + 3: i = pair_store(MOP_FP2_STORE, 6, XB0);
      L_STORE_X + 4: i = pair_store(MOP_FP2_STORE, 8, XB1);
      L_STORE_X + 5: i = pair_store(MOP_FP2_STORE, 10, XB2);
      L_STORE_X + 6: i = ret();

      L_LOAD_Y + 0: i = pair_load(MOP_FP2_LOAD, YA0, 0);
      L_LOAD_Y + 1: i = pair_load(MOP_FP2_LOAD, YA1, 2);
      L_LOAD_Y + 2: i = pair_load(MOP_FP2_LOAD, YA2, 4);
      L_LOAD_Y + 3: i = pair_load(MOP_FP2_LOAD, YB0, 6);
      L_LOAD_Y + 4: i = pair_load(MOP_FP2_LOAD, YB1, 8);
      L_LOAD_Y + 5: i = pair_load(MOP_FP2_LOAD, YB2, 10);
      L_LOAD_Y + 6: i = ret();

      L_CONJ_X + 0: i = mop2(MOP_FP2_NEG, XB0, XB0);
      L_CONJ_X + 1: i = mop2(MOP_FP2_NEG, XB1, XB1);
      L_CONJ_X + 2: i = mop2(MOP_FP2_NEG, XB2, XB2);
      L_CONJ_X + 3: i = ret();

      L_CONJ_Y + 0: i = mop2(MOP_FP2_NEG, YB0, YB0);
      L_CONJ_Y + 1: i = mop2(MOP_FP2_NEG, YB1, YB1);
      L_CONJ_Y + 2: i = mop2(MOP_FP2_NEG, YB2, YB2);
      L_CONJ_Y + 3: i = ret();

      // FP12 PRODUCT X = X Y, Karatsuba over Fp6
      L_FP12MUL + 0:  i = mop2(MOP_FP2_MOV, FA0, XA0);
      L_FP12MUL + 1:  i = mop2(MOP_FP2_MOV, FA1, XA1);
      L_FP12MUL + 2:  i = mop2(MOP_FP2_MOV, FA2, XA2);
      L_FP12MUL + 3:  i = mop2(MOP_FP2_MOV, FB0, YA0);
      L_FP12MUL + 4:  i = mop2(MOP_FP2_MOV, FB1, YA1);
      L_FP12MUL + 5:  i = mop2(MOP_FP2_MOV, FB2, YA2);
      L_FP12MUL + 6:  i = call(L_F6MUL);
      L_FP12MUL + 7:  i = mop2(MOP_FP2_MOV, W0, R0);
      L_FP12MUL + 8:  i = mop2(MOP_FP2_MOV, W1, R1);
      L_FP12MUL + 9:  i = mop2(MOP_FP2_MOV, W2, R2);
      L_FP12MUL + 10: i = mop2(MOP_FP2_MOV, FA0, XB0);
      L_FP12MUL + 11: i = mop2(MOP_FP2_MOV, FA1, XB1);
      L_FP12MUL + 12: i = mop2(MOP_FP2_MOV, FA2, XB2);
      L_FP12MUL + 13: i = mop2(MOP_FP2_MOV, FB0, YB0);
      L_FP12MUL + 14: i = mop2(MOP_FP2_MOV, FB1, YB1);
      L_FP12MUL + 15: i = mop2(MOP_FP2_MOV, FB2, YB2);
      L_FP12MUL + 16: i = call(L_F6MUL);
      L_FP12MUL + 17: i = mop2(MOP_FP2_MOV, W3, R0);
      L_FP12MUL + 18: i = mop2(MOP_FP2_MOV, W4, R1);
      L_FP12MUL + 19: i = mop2(MOP_FP2_MOV, W5, R2);
      L_FP12MUL + 20: i = mop3(MOP_FP2_ADD, FA0, XA0, XB0);
      L_FP12MUL + 21: i = mop3(MOP_FP2_ADD, FA1, XA1, XB1);
      L_FP12MUL + 22: i = mop3(MOP_FP2_ADD, FA2, XA2, XB2);
      L_FP12MUL + 23: i = mop3(MOP_FP2_ADD, FB0, YA0, YB0);
      L_FP12MUL + 24: i = mop3(MOP_FP2_ADD, FB1, YA1, YB1);
      L_FP12MUL + 25: i = mop3(MOP_FP2_ADD, FB2, YA2, YB2);
      L_FP12MUL + 26: i = call(L_F6MUL);
      L_FP12MUL + 27: i = mop3(MOP_FP2_SUB, XB0, R0, W0);
      L_FP12MUL + 28: i = mop3(MOP_FP2_SUB, XB0, XB0, W3);
      L_FP12MUL + 29: i = mop3(MOP_FP2_SUB, XB1, R1, W1);
      L_FP12MUL + 30: i = mop3(MOP_FP2_SUB, XB1, XB1, W4);
      L_FP12MUL + 31: i = mop3(MOP_FP2_SUB, XB2, R2, W2);
      L_FP12MUL + 32: i = mop3(MOP_FP2_SUB, XB2, XB2, W5);
      L_FP12MUL + 33: i = mop2(MOP_FP2_MUL_XI, XA0, W5);
      L_FP12MUL + 34: i = mop3(MOP_FP2_ADD, XA0, XA0, W0);
      L_FP12MUL + 35: i = mop3(MOP_FP2_ADD, XA1, W1, W3);
      L_FP12MUL + 36: i = mop3(MOP_FP2_ADD, XA2, W2, W4);
      L_FP12MUL + 37: i = ret();

      // FROBENIUS of X, conj^k of every coefficient times gamma(k, j)
      L_FROB1 + 0:  i = mop2(MOP_FP2_CONJ, XA0, XA0);
      L_FROB1 + 1:  i = mop2(MOP_FP2_CONJ, XB0, XB0);
      L_FROB1 + 2:  i = mop2(MOP_FP2_CONJ, XA1, XA1);
      L_FROB1 + 3:  i = mop2(MOP_FP2_CONJ, XB1, XB1);
      L_FROB1 + 4:  i = mop2(MOP_FP2_CONJ, XA2, XA2);
      L_FROB1 + 5:  i = mop2(MOP_FP2_CONJ, XB2, XB2);
      L_FROB1 + 6:  i = mop3(MOP_FP2_MUL, XB0, XB0, frob(1, 1));
      L_FROB1 + 7:  i = mop3(MOP_FP2_MUL, XA1, XA1, frob(1, 2));
      L_FROB1 + 8:  i = mop3(MOP_FP2_MUL, XB1, XB1, frob(1, 3));
      L_FROB1 + 9:  i = mop3(MOP_FP2_MUL, XA2, XA2, frob(1, 4));
      L_FROB1 + 10: i = mop3(MOP_FP2_MUL, XB2, XB2, frob(1, 5));
      L_FROB1 + 11: i = ret();

      L_FROB2 + 0: i = mop3(MOP_FP2_MUL_FP, XB0, XB0, frob(2, 1));
      L_FROB2 + 1: i = mop3(MOP_FP2_MUL_FP, XA1, XA1, frob(2, 2));
      L_FROB2 + 2: i = mop3(MOP_FP2_MUL_FP, XB1, XB1, frob(2, 3));
      L_FROB2 + 3: i = mop3(MOP_FP2_MUL_FP, XA2, XA2, frob(2, 4));
      L_FROB2 + 4: i = mop3(MOP_FP2_MUL_FP, XB2, XB2, frob(2, 5));
      L_FROB2 + 5: i = ret();

      default: i = fail(ST_INVALID);
    endcase
    return i;
  endfunction

  // ENTRY POINTS
  function automatic logic [PC_W-1:0] entry(hbv_routine_e routine);
    return (routine == RT_PAIR_FINAL) ? PC_W'(L_FINAL) : PC_W'(L_MILLER);
  endfunction

  // SEQUENCER
  logic          [      PC_W-1:0] rom_addr;
  logic          [EXP_ADDR_W-1:0] exp_addr;
  logic          [MAX_CONTEXTS-1:0] core_idle;
  logic          [MAX_CONTEXTS-1:0] pages_idle;
  hbv_page_map_t                  page_map;

  hbv_seq_core #(
      .Cfg       (Cfg),
      .start_t   (start_t),
      .push_t    (push_t),
      .StackDepth(3)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_i      (start_i),
      .start_pc_i   (entry(start_i.routine)),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .idle_o       (core_idle),
      .rom_addr_o   (rom_addr),
      .rom_data_i   (pair_rom(rom_addr)),
      .exp_addr_o   (exp_addr),
      .exp_entry_i  (hbv_exp_rom(exp_addr)),
      .mop_valid_o  (mop_valid_o),
      .mop_o        (mop_o),
      .mop_space_i  (mop_space_i),
      .flags_i      (flags_i),
      .flag_busy_i  (flag_busy_i),
      .lb_valid_i   (lb_valid_i),
      .page_map_i   (page_map)
  );

  // POOL PAGES
  hbv_pair_pages #(
      .Cfg(Cfg)
  ) u_pages (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (page_req_valid_i),
      .req_ready_o  (page_req_ready_o),
      .req_i        (page_req_i),
      .grant_valid_o(page_grant_valid_o),
      .grant_o      (page_grant_o),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .page_map_o   (page_map),
      .owner_o      (page_owner_o),
      .idle_o       (pages_idle)
  );

  assign page_map_o = page_map;
  assign idle_o = core_idle & pages_idle;

  // ASSERTIONS
  if (L_END > 2 ** PC_W) begin : g_rom_size
    $error("pairing microcode does not fit the program counter");
  end

`ifndef SYNTHESIS
  a_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> start_i.routine inside {RT_PAIR_MILLER, RT_PAIR_FINAL});
  a_pair_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine == RT_PAIR_MILLER |->
      start_i.count != '0 && 32'(start_i.count) <= Cfg.num_pairs);
`endif

endmodule

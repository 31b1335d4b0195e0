// Microcode of the pairing unit, read as a table filled at elaboration.
package hbv_pair_microcode_pkg;

  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;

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


  // copy of f during the easy part
  localparam hbv_opnd_t CA0 = reg_opnd(52);
  localparam hbv_opnd_t CA1 = reg_opnd(54);
  localparam hbv_opnd_t CA2 = reg_opnd(56);
  localparam hbv_opnd_t CB0 = reg_opnd(58);
  localparam hbv_opnd_t CB1 = reg_opnd(60);
  localparam hbv_opnd_t CB2 = reg_opnd(62);

  // X = XA + XB w and Y = YA + YB w of the hard part. XA and YB sit in banks 0 and 1, XB and YA
  // in banks 2 and 3, so the products of X Y and of the cyclotomic squaring never read one bank
  // twice.
  localparam hbv_opnd_t XA0 = reg_opnd(0);
  localparam hbv_opnd_t XA1 = reg_opnd(4);
  localparam hbv_opnd_t XA2 = reg_opnd(8);
  localparam hbv_opnd_t XB0 = reg_opnd(2);
  localparam hbv_opnd_t XB1 = reg_opnd(6);
  localparam hbv_opnd_t XB2 = reg_opnd(10);
  localparam hbv_opnd_t YA0 = reg_opnd(14);
  localparam hbv_opnd_t YA1 = reg_opnd(18);
  localparam hbv_opnd_t YA2 = reg_opnd(22);
  localparam hbv_opnd_t YB0 = reg_opnd(12);
  localparam hbv_opnd_t YB1 = reg_opnd(16);
  localparam hbv_opnd_t YB2 = reg_opnd(20);

  // X Y: XA + XB and YA + YB, then the three Fp6 products
  localparam hbv_opnd_t SX0 = reg_opnd(24);
  localparam hbv_opnd_t SY0 = reg_opnd(26);
  localparam hbv_opnd_t T00 = reg_opnd(42);  // XA YA
  localparam hbv_opnd_t T01 = reg_opnd(40);
  localparam hbv_opnd_t T02 = reg_opnd(44);
  localparam hbv_opnd_t T10 = reg_opnd(46);  // XB YB
  localparam hbv_opnd_t T11 = reg_opnd(50);
  localparam hbv_opnd_t T12 = reg_opnd(54);
  localparam hbv_opnd_t T12XI = reg_opnd(36);
  localparam hbv_opnd_t ST0 = reg_opnd(48);  // (XA + XB)(YA + YB)
  localparam hbv_opnd_t ST1 = reg_opnd(56);
  localparam hbv_opnd_t ST2 = reg_opnd(60);
  localparam hbv_opnd_t SD1 = reg_opnd(38);
  localparam hbv_opnd_t SD2 = reg_opnd(58);

  // cyclotomic squaring, three Fp4 squarings of (f0, f3), (f1, f4), (f2, f5)
  localparam hbv_opnd_t CW0 = reg_opnd(26);
  localparam hbv_opnd_t CW1 = reg_opnd(24);
  localparam hbv_opnd_t CW2 = reg_opnd(28);
  localparam hbv_opnd_t CW3 = reg_opnd(30);
  localparam hbv_opnd_t CW4 = reg_opnd(32);
  localparam hbv_opnd_t CW5 = reg_opnd(36);
  localparam hbv_opnd_t CV0 = reg_opnd(34);
  localparam hbv_opnd_t CV1 = reg_opnd(40);
  localparam hbv_opnd_t CV2 = reg_opnd(44);

  // test for one
  localparam hbv_opnd_t TEST0 = reg_opnd(24);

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

  // MILLER LOOP REGISTERS
  // f sits in banks 0 and 1 (index 4k), and every operand it meets in a product sits in banks 2
  // and 3, so no product of the loop reads two registers of one bank.
  localparam hbv_opnd_t F0 = reg_opnd(0);
  localparam hbv_opnd_t F1 = reg_opnd(4);
  localparam hbv_opnd_t F2 = reg_opnd(8);
  localparam hbv_opnd_t F3 = reg_opnd(12);
  localparam hbv_opnd_t F4 = reg_opnd(16);
  localparam hbv_opnd_t F5 = reg_opnd(20);
  localparam hbv_opnd_t G0 = reg_opnd(2);  // 2 f0, for the squaring
  localparam hbv_opnd_t G1 = reg_opnd(6);
  localparam hbv_opnd_t G2 = reg_opnd(10);
  localparam hbv_opnd_t G3 = reg_opnd(14);
  localparam hbv_opnd_t G4 = reg_opnd(18);

  // line c0 + c2 w^2 + c3 w^3
  localparam hbv_opnd_t L0 = reg_opnd(22);
  localparam hbv_opnd_t L2 = reg_opnd(26);
  localparam hbv_opnd_t L3 = reg_opnd(30);
  localparam hbv_opnd_t XL2 = reg_opnd(34);  // xi c2
  localparam hbv_opnd_t XL3 = reg_opnd(38);  // xi c3

  // T and P of the current pair, Q for the addition
  localparam hbv_opnd_t TX = reg_opnd(24);
  localparam hbv_opnd_t TY = reg_opnd(28);
  localparam hbv_opnd_t TZ = reg_opnd(32);
  localparam hbv_opnd_t PXY = reg_opnd(42);
  localparam hbv_opnd_t PX = reg_opnd(42);  // -3 x of P after the set-up
  localparam hbv_opnd_t PY = reg_opnd(43);
  localparam hbv_opnd_t QX = reg_opnd(46);
  localparam hbv_opnd_t QY = reg_opnd(50);
  localparam hbv_opnd_t ONE2 = reg_opnd(54);

  // doubling temporaries
  localparam hbv_opnd_t DY2 = reg_opnd(46);  // 2Y
  localparam hbv_opnd_t DB = reg_opnd(50);  // Y^2
  localparam hbv_opnd_t DC = reg_opnd(36);  // Z^2
  localparam hbv_opnd_t DJ = reg_opnd(40);  // X^2
  localparam hbv_opnd_t DH = reg_opnd(44);  // 2YZ
  localparam hbv_opnd_t DXY = reg_opnd(48);  // 2XY
  localparam hbv_opnd_t DE = reg_opnd(52);  // 3b' Z^2
  localparam hbv_opnd_t DF = reg_opnd(56);  // 3E
  localparam hbv_opnd_t DE4 = reg_opnd(54);  // 4E
  localparam hbv_opnd_t DBMF = reg_opnd(58);  // B - F
  localparam hbv_opnd_t DBPF = reg_opnd(62);  // B + F
  localparam hbv_opnd_t DS = reg_opnd(60);  // (B + F)^2
  localparam hbv_opnd_t DG = reg_opnd(2);  // 12 E^2
  localparam hbv_opnd_t DBH = reg_opnd(6);  // B H

  // addition temporaries
  localparam hbv_opnd_t AT1 = reg_opnd(2);
  localparam hbv_opnd_t AT2 = reg_opnd(6);
  localparam hbv_opnd_t ATH = reg_opnd(44);  // theta = Y - y2 Z
  localparam hbv_opnd_t ALA = reg_opnd(48);  // lambda = X - x2 Z
  localparam hbv_opnd_t AC = reg_opnd(54);  // theta^2
  localparam hbv_opnd_t AD = reg_opnd(58);  // lambda^2
  localparam hbv_opnd_t AU = reg_opnd(10);
  localparam hbv_opnd_t AV = reg_opnd(36);
  localparam hbv_opnd_t AE = reg_opnd(62);  // lambda^3
  localparam hbv_opnd_t AF = reg_opnd(52);  // Z theta^2
  localparam hbv_opnd_t AG = reg_opnd(60);  // X lambda^2
  localparam hbv_opnd_t AG2 = reg_opnd(40);
  localparam hbv_opnd_t AH = reg_opnd(14);
  localparam hbv_opnd_t AGH = reg_opnd(18);  // G - H
  localparam hbv_opnd_t AW = reg_opnd(2);

  // Squaring products, split between the bank pairs so that no sum reads one bank twice.
  localparam hbv_opnd_t S00 = reg_opnd(24);
  localparam hbv_opnd_t S11 = reg_opnd(28);
  localparam hbv_opnd_t S22 = reg_opnd(22);
  localparam hbv_opnd_t S33 = reg_opnd(26);
  localparam hbv_opnd_t S44 = reg_opnd(32);
  localparam hbv_opnd_t S55 = reg_opnd(30);
  localparam hbv_opnd_t X01 = reg_opnd(34);
  localparam hbv_opnd_t X02 = reg_opnd(38);
  localparam hbv_opnd_t X03 = reg_opnd(42);
  localparam hbv_opnd_t X04 = reg_opnd(36);
  localparam hbv_opnd_t X05 = reg_opnd(40);
  localparam hbv_opnd_t X12 = reg_opnd(44);
  localparam hbv_opnd_t X13 = reg_opnd(46);
  localparam hbv_opnd_t X14 = reg_opnd(50);
  localparam hbv_opnd_t X15 = reg_opnd(48);
  localparam hbv_opnd_t X23 = reg_opnd(54);
  localparam hbv_opnd_t X24 = reg_opnd(52);
  localparam hbv_opnd_t X25 = reg_opnd(56);
  localparam hbv_opnd_t X34 = reg_opnd(58);
  localparam hbv_opnd_t X35 = reg_opnd(62);
  localparam hbv_opnd_t X45 = reg_opnd(60);

  // FLAGS
  localparam logic [FLAG_W-1:0] F_BAD = 3'd7;  // some pair has P or Q at (0, 0)
  localparam logic [FLAG_W-1:0] F_QX = 3'd0;
  localparam logic [FLAG_W-1:0] F_QY = 3'd1;
  localparam logic [FLAG_W-1:0] F_P = 3'd2;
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

  // SPARSE PRODUCT
  // f = f (c0 + c2 w^2 + c3 w^3): three products per coefficient, the wrapped ones by xi c2 and
  // xi c3. Eighteen products and twelve sums take fewer sequencer steps than the Karatsuba form.
  function automatic hbv_opnd_t coef(int unsigned k);
    return reg_opnd(4 * k);
  endfunction

  // Products of coefficient k. Coefficients 0 to 2 sum into f directly and 3 to 5 through their
  // second product, so that no sum reads two registers of one bank.
  function automatic hbv_opnd_t term(int unsigned k, int unsigned n);
    case (3 * k + n)
      0: return reg_opnd(24);
      1: return reg_opnd(2);
      2: return reg_opnd(6);
      3: return reg_opnd(28);
      4: return reg_opnd(10);
      5: return reg_opnd(14);
      6: return reg_opnd(32);
      7: return reg_opnd(18);
      8: return reg_opnd(42);
      9: return reg_opnd(36);
      10: return reg_opnd(46);
      11: return reg_opnd(40);
      12: return reg_opnd(44);
      13: return reg_opnd(50);
      14: return reg_opnd(48);
      15: return reg_opnd(52);
      16: return reg_opnd(54);
      default: return reg_opnd(56);
    endcase
  endfunction

  function automatic hbv_seq_instr_t sparse(int unsigned step);
    int unsigned k;
    if (step == 0) return mop2(MOP_FP2_MUL_XI, XL2, L2);
    if (step == 1) return mop2(MOP_FP2_MUL_XI, XL3, L3);
    if (step < 20) begin
      k = (step - 2) % 6;
      case ((step - 2) / 6)
        0: return mop3(MOP_FP2_MUL, term(k, 0), coef(k), L0);
        1: return mop3(MOP_FP2_MUL, term(k, 1), coef((k + 4) % 6), (k >= 2) ? L2 : XL2);
        default: return mop3(MOP_FP2_MUL, term(k, 2), coef((k + 3) % 6), (k >= 3) ? L3 : XL3);
      endcase
    end
    k = (step - 20) / 2;
    if (k < 3) begin
      if (step % 2 == 0) return mop3(MOP_FP2_ADD, coef(k), term(k, 0), term(k, 1));
      return mop3(MOP_FP2_ADD, coef(k), coef(k), term(k, 2));
    end
    if (step % 2 == 0) return mop3(MOP_FP2_ADD, term(k, 1), term(k, 0), term(k, 1));
    return mop3(MOP_FP2_ADD, coef(k), term(k, 1), term(k, 2));
  endfunction

  // FP6 PRODUCTS OF X Y
  // Schoolbook product u v of Fp6 values at index u, u + 4, u + 8 and likewise v: nine products
  // into the registers of the set (u0v0, u0v1, u0v2, u1v0, ..., u2v2), then eight sums that
  // leave the result in its first three.
  localparam int unsigned SetXAYA = 0;
  localparam int unsigned SetXBYB = 1;
  localparam int unsigned SetSum = 2;

  function automatic hbv_opnd_t product_reg(int unsigned set, int unsigned n);
    case (set)
      SetXAYA: begin
        case (n)
          0: return reg_opnd(42);
          1: return reg_opnd(40);
          2: return reg_opnd(44);
          3: return reg_opnd(46);
          4: return reg_opnd(54);
          5: return reg_opnd(36);
          6: return reg_opnd(58);
          7: return reg_opnd(38);
          default: return reg_opnd(50);
        endcase
      end
      SetXBYB: begin
        case (n)
          0: return reg_opnd(46);
          1: return reg_opnd(50);
          2: return reg_opnd(54);
          3: return reg_opnd(48);
          4: return reg_opnd(56);
          5: return reg_opnd(36);
          6: return reg_opnd(60);
          7: return reg_opnd(38);
          default: return reg_opnd(52);
        endcase
      end
      default: begin
        case (n)
          0: return reg_opnd(48);
          1: return reg_opnd(56);
          2: return reg_opnd(60);
          3: return reg_opnd(58);
          4: return reg_opnd(2);
          5: return reg_opnd(38);
          6: return reg_opnd(6);
          7: return reg_opnd(52);
          default: return reg_opnd(62);
        endcase
      end
    endcase
  endfunction

  function automatic hbv_seq_instr_t f6_product(int unsigned step, int unsigned u, int unsigned v,
                                                int unsigned set);
    case (step)
      9:  return mop3(MOP_FP2_ADD, product_reg(set, 5), product_reg(set, 5), product_reg(set, 7));
      10: return mop2(MOP_FP2_MUL_XI, product_reg(set, 5), product_reg(set, 5));
      11: return mop3(MOP_FP2_ADD, product_reg(set, 0), product_reg(set, 0), product_reg(set, 5));
      12: return mop2(MOP_FP2_MUL_XI, product_reg(set, 8), product_reg(set, 8));
      13: return mop3(MOP_FP2_ADD, product_reg(set, 1), product_reg(set, 1), product_reg(set, 3));
      14: return mop3(MOP_FP2_ADD, product_reg(set, 1), product_reg(set, 1), product_reg(set, 8));
      15: return mop3(MOP_FP2_ADD, product_reg(set, 2), product_reg(set, 2), product_reg(set, 4));
      16: return mop3(MOP_FP2_ADD, product_reg(set, 2), product_reg(set, 2), product_reg(set, 6));
      default: begin
        return mop3(MOP_FP2_MUL, product_reg(set, step), reg_opnd(u + 4 * (step / 3)),
                    reg_opnd(v + 4 * (step % 3)));
      end
    endcase
  endfunction

  // ROUTINE LAYOUT
  localparam int unsigned SparseSteps = 32;
  localparam int unsigned L_MILLER = 0;
  localparam int unsigned L_INIT = L_MILLER + 5;
  localparam int unsigned L_START = L_INIT + 14;
  localparam int unsigned L_ENTRY = L_START + 12;
  localparam int unsigned L_BIT = L_ENTRY + 1;
  localparam int unsigned L_SQUARE = L_BIT + 1;
  localparam int unsigned L_PAIR = L_SQUARE + 46;
  localparam int unsigned L_PAIR_SPARSE = L_PAIR + 28;
  localparam int unsigned L_PAIR_END = L_PAIR_SPARSE + SparseSteps;
  localparam int unsigned L_ADD_PASS = L_PAIR_END + 3;
  localparam int unsigned L_ADD_PAIR = L_ADD_PASS + 2;
  localparam int unsigned L_ADD_SPARSE = L_ADD_PAIR + 35;
  localparam int unsigned L_ADD_END = L_ADD_SPARSE + SparseSteps;
  localparam int unsigned L_CONJ = L_ADD_END + 2;
  localparam int unsigned L_INFINITY = L_CONJ + 6;
  localparam int unsigned L_F6MUL = L_INFINITY + 1;
  localparam int unsigned L_FINAL = L_F6MUL + 24;
  localparam int unsigned L_INV_LOOP = L_FINAL + 51;
  localparam int unsigned L_INV_END = L_INV_LOOP + 3;
  localparam int unsigned L_HARD = L_INV_END + 29;
  localparam int unsigned L_TEST = L_HARD + 28;
  localparam int unsigned L_EXPX = L_TEST + 16;
  localparam int unsigned L_EXPX_ENTRY = L_EXPX + 8;
  localparam int unsigned L_CYCSQR = L_EXPX_ENTRY + 1;
  localparam int unsigned L_EXPX_END = L_CYCSQR + 36;
  localparam int unsigned L_COPY_XY = L_EXPX_END + 1;
  localparam int unsigned L_STORE_X = L_COPY_XY + 7;
  localparam int unsigned L_LOAD_Y = L_STORE_X + 7;
  localparam int unsigned L_CONJ_X = L_LOAD_Y + 7;
  localparam int unsigned L_CONJ_Y = L_CONJ_X + 4;
  localparam int unsigned L_FP12MUL = L_CONJ_Y + 4;
  localparam int unsigned L_FP12MUL_XAYA = L_FP12MUL + 6;
  localparam int unsigned L_FP12MUL_XBYB = L_FP12MUL_XAYA + 17;
  localparam int unsigned L_FP12MUL_XA = L_FP12MUL_XBYB + 17;
  localparam int unsigned L_FP12MUL_SUM = L_FP12MUL_XA + 4;
  localparam int unsigned L_FP12MUL_XB = L_FP12MUL_SUM + 17;
  localparam int unsigned L_FROB1 = L_FP12MUL_XB + 7;
  localparam int unsigned L_FROB2 = L_FROB1 + 12;
  localparam int unsigned L_END = L_FROB2 + 6;

  // MICROCODE
  function automatic hbv_seq_instr_t pair_rom(logic [PC_W-1:0] pc);
    hbv_seq_instr_t i;
    int unsigned a;
    a = 32'(pc);
    case (a)
      // MILLER LOOP, pair count less one in counter 1
      L_MILLER + 0: i = set_pair(0);
      L_MILLER + 1: i = set_loop_count(1'b1);
      L_MILLER + 2: i = loop(mop2(MOP_MOV, ONE2, K_ONE), 1'b1, L_MILLER + 3);
      L_MILLER + 3: i = mop2(MOP_MOV, hi(ONE2), K_ZERO);
      L_MILLER + 4: i = flag_op(F_BAD, F_BAD, F_BAD, 4'b0000);

      // T = (Qx, Qy, 1) and P.x replaced by -3 P.x in every pair. Earlier phases end a job whose
      // P or Q is infinity, so P or Q at (0, 0) here fails the job with INFINITY.
      L_INIT + 0:  i = cond(pair_load(MOP_FP2_LOAD, QX, PW_QX), COND_ZERO, F_QX);
      L_INIT + 1:  i = cond(pair_load(MOP_FP2_LOAD, QY, PW_QY), COND_ZERO, F_QY);
      L_INIT + 2:  i = cond(pair_load(MOP_FP2_LOAD, PXY, PW_PX), COND_ZERO, F_P);
      L_INIT + 3:  i = pair_store(MOP_FP2_STORE, PW_TX, QX);
      L_INIT + 4:  i = pair_store(MOP_FP2_STORE, PW_TY, QY);
      L_INIT + 5:  i = pair_store(MOP_FP2_STORE, PW_TZ, ONE2);
      L_INIT + 6:  i = mop2(MOP_X3, PX, PX);
      L_INIT + 7:  i = mop2(MOP_NEG, PX, PX);
      L_INIT + 8:  i = pair_store(MOP_STORE, PW_PX, PX);
      L_INIT + 9:  i = flag_op(F_QX, F_QX, F_QY, TRUTH_AND);
      L_INIT + 10: i = flag_op(F_BAD, F_BAD, F_P, TRUTH_OR);
      L_INIT + 11: i = flag_op(F_BAD, F_BAD, F_QX, TRUTH_OR);
      L_INIT + 12: i = loop(next_pair(), 1'b1, L_INIT);
      L_INIT + 13: i = branch(F_BAD, 1'b1, L_INFINITY);

      // f = 1, and the first bit after the leading one of |x| needs no squaring
      L_START + 0:  i = set_loop_count(1'b1);
      L_START + 1:  i = loop(mop2(MOP_MOV, F0, K_ONE), 1'b1, L_START + 2);
      L_START + 2:  i = mop2(MOP_MOV, hi(F0), K_ZERO);
      L_START + 3:  i = mop3(MOP_FP2_SUB, F1, F1, F1);
      L_START + 4:  i = mop3(MOP_FP2_SUB, F2, F2, F2);
      L_START + 5:  i = mop3(MOP_FP2_SUB, F3, F3, F3);
      L_START + 6:  i = mop3(MOP_FP2_SUB, F4, F4, F4);
      L_START + 7:  i = mop3(MOP_FP2_SUB, F5, F5, F5);
      L_START + 8:  i = exp_init(EXP_X_ABS);
      L_START + 9:  i = exp_step(L_CONJ);
      L_START + 10: i = exp_step(L_CONJ);
      L_START + 11: i = then_jump(set_pair(0), L_PAIR);

      // One digit entry: its bits with a doubling in every pair, then an addition pass when the
      // digit is set. Counter 0 holds the bits left in the entry.
      L_ENTRY: i = exp_step(L_CONJ);
      L_BIT:   i = set_loop_count(1'b1);

      // SQUARE f, h_k = sum of f_i f_j over i + j = k mod 6, wrapped terms times xi
      L_SQUARE + 0:  i = loop(mop2(MOP_FP2_X2, G0, F0), 1'b1, L_SQUARE + 1);
      L_SQUARE + 1:  i = mop2(MOP_FP2_X2, G1, F1);
      L_SQUARE + 2:  i = mop2(MOP_FP2_X2, G2, F2);
      L_SQUARE + 3:  i = mop2(MOP_FP2_X2, G3, F3);
      L_SQUARE + 4:  i = mop2(MOP_FP2_X2, G4, F4);
      L_SQUARE + 5:  i = mop2(MOP_FP2_SQR, S00, F0);
      L_SQUARE + 6:  i = mop2(MOP_FP2_SQR, S11, F1);
      L_SQUARE + 7:  i = mop2(MOP_FP2_SQR, S22, F2);
      L_SQUARE + 8:  i = mop2(MOP_FP2_SQR, S33, F3);
      L_SQUARE + 9:  i = mop2(MOP_FP2_SQR, S44, F4);
      L_SQUARE + 10: i = mop2(MOP_FP2_SQR, S55, F5);
      L_SQUARE + 11: i = mop3(MOP_FP2_MUL, X01, F1, G0);
      L_SQUARE + 12: i = mop3(MOP_FP2_MUL, X02, F2, G0);
      L_SQUARE + 13: i = mop3(MOP_FP2_MUL, X03, F3, G0);
      L_SQUARE + 14: i = mop3(MOP_FP2_MUL, X04, F4, G0);
      L_SQUARE + 15: i = mop3(MOP_FP2_MUL, X05, F5, G0);
      L_SQUARE + 16: i = mop3(MOP_FP2_MUL, X12, F2, G1);
      L_SQUARE + 17: i = mop3(MOP_FP2_MUL, X13, F3, G1);
      L_SQUARE + 18: i = mop3(MOP_FP2_MUL, X14, F4, G1);
      L_SQUARE + 19: i = mop3(MOP_FP2_MUL, X15, F5, G1);
      L_SQUARE + 20: i = mop3(MOP_FP2_MUL, X23, F3, G2);
      L_SQUARE + 21: i = mop3(MOP_FP2_MUL, X24, F4, G2);
      L_SQUARE + 22: i = mop3(MOP_FP2_MUL, X25, F5, G2);
      L_SQUARE + 23: i = mop3(MOP_FP2_MUL, X34, F4, G3);
      L_SQUARE + 24: i = mop3(MOP_FP2_MUL, X35, F5, G3);
      L_SQUARE + 25: i = mop3(MOP_FP2_MUL, X45, F5, G4);

      L_SQUARE + 26: i = mop3(MOP_FP2_ADD, S33, S33, X15);
      L_SQUARE + 27: i = mop3(MOP_FP2_ADD, S33, S33, X24);
      L_SQUARE + 28: i = mop2(MOP_FP2_MUL_XI, S33, S33);
      L_SQUARE + 29: i = mop3(MOP_FP2_ADD, F0, S00, S33);
      L_SQUARE + 30: i = mop3(MOP_FP2_ADD, X25, X25, X34);
      L_SQUARE + 31: i = mop2(MOP_FP2_MUL_XI, X25, X25);
      L_SQUARE + 32: i = mop3(MOP_FP2_ADD, F1, X01, X25);
      L_SQUARE + 33: i = mop3(MOP_FP2_ADD, S44, S44, X35);
      L_SQUARE + 34: i = mop2(MOP_FP2_MUL_XI, S44, S44);
      L_SQUARE + 35: i = mop3(MOP_FP2_ADD, X02, X02, S11);
      L_SQUARE + 36: i = mop3(MOP_FP2_ADD, F2, X02, S44);
      L_SQUARE + 37: i = mop2(MOP_FP2_MUL_XI, X45, X45);
      L_SQUARE + 38: i = mop3(MOP_FP2_ADD, X03, X03, X12);
      L_SQUARE + 39: i = mop3(MOP_FP2_ADD, F3, X03, X45);
      L_SQUARE + 40: i = mop2(MOP_FP2_MUL_XI, S55, S55);
      L_SQUARE + 41: i = mop3(MOP_FP2_ADD, X04, X04, X13);
      L_SQUARE + 42: i = mop3(MOP_FP2_ADD, X04, X04, S22);
      L_SQUARE + 43: i = mop3(MOP_FP2_ADD, F4, X04, S55);
      L_SQUARE + 44: i = mop3(MOP_FP2_ADD, X05, X05, X14);
      L_SQUARE + 45: i = mop3(MOP_FP2_ADD, F5, X05, X23);

      // DOUBLING STEP of T with its line at P, homogeneous, T scaled by 4. The line is
      // (B - E, -3 X^2 x, 2YZ y) with -3x from the pair store.
      L_PAIR + 0:  i = pair_load(MOP_FP2_LOAD, TX, PW_TX);
      L_PAIR + 1:  i = pair_load(MOP_FP2_LOAD, TY, PW_TY);
      L_PAIR + 2:  i = pair_load(MOP_FP2_LOAD, TZ, PW_TZ);
      L_PAIR + 3:  i = pair_load(MOP_FP2_LOAD, PXY, PW_PX);
      L_PAIR + 4:  i = mop2(MOP_FP2_X2, DY2, TY);
      L_PAIR + 5:  i = mop2(MOP_FP2_SQR, DB, TY);
      L_PAIR + 6:  i = mop2(MOP_FP2_SQR, DC, TZ);
      L_PAIR + 7:  i = mop2(MOP_FP2_SQR, DJ, TX);
      L_PAIR + 8:  i = mop3(MOP_FP2_MUL, DH, TZ, DY2);
      L_PAIR + 9:  i = mop3(MOP_FP2_MUL, DXY, TX, DY2);
      L_PAIR + 10: i = mop3(MOP_FP2_MUL, DE, DC, K_B3);
      L_PAIR + 11: i = mop3(MOP_FP2_MUL_FP, L2, DJ, PX);
      L_PAIR + 12: i = mop3(MOP_FP2_MUL_FP, L3, DH, PY);
      L_PAIR + 13: i = mop2(MOP_FP2_X3, DF, DE);
      L_PAIR + 14: i = mop3(MOP_FP2_SUB, L0, DB, DE);
      L_PAIR + 15: i = mop3(MOP_FP2_ADD, DBPF, DB, DF);
      L_PAIR + 16: i = mop3(MOP_FP2_SUB, DBMF, DB, DF);
      L_PAIR + 17: i = mop3(MOP_FP2_MUL, TX, DXY, DBMF);
      L_PAIR + 18: i = mop2(MOP_FP2_SQR, DS, DBPF);
      L_PAIR + 19: i = mop2(MOP_FP2_X4, DE4, DE);
      L_PAIR + 20: i = mop3(MOP_FP2_MUL, DG, DF, DE4);
      L_PAIR + 21: i = mop3(MOP_FP2_MUL, DBH, DB, DH);
      L_PAIR + 22: i = mop3(MOP_FP2_SUB, TY, DS, DG);
      L_PAIR + 23: i = mop2(MOP_FP2_X4, TZ, DBH);
      L_PAIR + 24: i = pair_store(MOP_FP2_STORE, PW_TX, TX);
      L_PAIR + 25: i = pair_store(MOP_FP2_STORE, PW_TY, TY);
      L_PAIR + 26: i = pair_store(MOP_FP2_STORE, PW_TZ, TZ);
      L_PAIR + 27: i = next_pair();
      L_PAIR_END + 0: i = loop(set_pair(0), 1'b0, L_BIT);
      L_PAIR_END + 1: i = skip_zero(call(L_ADD_PASS));
      L_PAIR_END + 2: i = jump(L_ENTRY);

      // ADDITION STEP of Q to T with its line at P, the line scaled by 3 for the -3x in the store
      L_ADD_PASS + 0: i = set_loop_count(1'b1);
      L_ADD_PASS + 1: i = loop(ctrl(SEQ_NOP, 0, 0), 1'b1, L_ADD_PAIR);
      L_ADD_PAIR + 0:  i = pair_load(MOP_FP2_LOAD, TX, PW_TX);
      L_ADD_PAIR + 1:  i = pair_load(MOP_FP2_LOAD, TY, PW_TY);
      L_ADD_PAIR + 2:  i = pair_load(MOP_FP2_LOAD, TZ, PW_TZ);
      L_ADD_PAIR + 3:  i = pair_load(MOP_FP2_LOAD, QX, PW_QX);
      L_ADD_PAIR + 4:  i = pair_load(MOP_FP2_LOAD, QY, PW_QY);
      L_ADD_PAIR + 5:  i = pair_load(MOP_FP2_LOAD, PXY, PW_PX);
      L_ADD_PAIR + 6:  i = mop3(MOP_FP2_MUL, AT1, TZ, QY);
      L_ADD_PAIR + 7:  i = mop3(MOP_FP2_MUL, AT2, TZ, QX);
      L_ADD_PAIR + 8:  i = mop3(MOP_FP2_SUB, ATH, TY, AT1);
      L_ADD_PAIR + 9:  i = mop3(MOP_FP2_SUB, ALA, TX, AT2);
      L_ADD_PAIR + 10: i = mop2(MOP_FP2_SQR, AC, ATH);
      L_ADD_PAIR + 11: i = mop2(MOP_FP2_SQR, AD, ALA);
      L_ADD_PAIR + 12: i = mop3(MOP_FP2_MUL_FP, L2, ATH, PX);
      L_ADD_PAIR + 13: i = mop3(MOP_FP2_MUL_FP, L3, ALA, PY);
      L_ADD_PAIR + 14: i = mop3(MOP_FP2_MUL, AU, ALA, QY);
      L_ADD_PAIR + 15: i = mop3(MOP_FP2_MUL, AV, ATH, QX);
      L_ADD_PAIR + 16: i = mop3(MOP_FP2_MUL, AE, ALA, AD);
      L_ADD_PAIR + 17: i = mop3(MOP_FP2_MUL, AF, TZ, AC);
      L_ADD_PAIR + 18: i = mop3(MOP_FP2_MUL, AG, TX, AD);
      L_ADD_PAIR + 19: i = mop2(MOP_FP2_X3, L3, L3);
      L_ADD_PAIR + 20: i = mop3(MOP_FP2_SUB, L0, AV, AU);
      L_ADD_PAIR + 21: i = mop2(MOP_FP2_X3, L0, L0);
      L_ADD_PAIR + 22: i = mop3(MOP_FP2_ADD, AH, AE, AF);
      L_ADD_PAIR + 23: i = mop2(MOP_FP2_X2, AG2, AG);
      L_ADD_PAIR + 24: i = mop3(MOP_FP2_SUB, AH, AH, AG2);
      L_ADD_PAIR + 25: i = mop3(MOP_FP2_MUL, TX, ALA, AH);
      L_ADD_PAIR + 26: i = mop3(MOP_FP2_SUB, AGH, AG, AH);
      L_ADD_PAIR + 27: i = mop3(MOP_FP2_MUL, TZ, TZ, AE);
      L_ADD_PAIR + 28: i = mop3(MOP_FP2_MUL, AW, TY, AE);
      L_ADD_PAIR + 29: i = mop3(MOP_FP2_MUL, TY, ATH, AGH);
      L_ADD_PAIR + 30: i = mop3(MOP_FP2_SUB, TY, TY, AW);
      L_ADD_PAIR + 31: i = pair_store(MOP_FP2_STORE, PW_TX, TX);
      L_ADD_PAIR + 32: i = pair_store(MOP_FP2_STORE, PW_TY, TY);
      L_ADD_PAIR + 33: i = pair_store(MOP_FP2_STORE, PW_TZ, TZ);
      L_ADD_PAIR + 34: i = next_pair();
      L_ADD_END + 0:   i = set_pair(0);
      L_ADD_END + 1:   i = ret();

      // x is negative, so f is conjugated once at the end, into the registers of the final
      // exponentiation
      L_CONJ + 0: i = mop2(MOP_FP2_NEG, FB2, F5);
      L_CONJ + 1: i = mop2(MOP_FP2_NEG, FB1, F3);
      L_CONJ + 2: i = mop2(MOP_FP2_NEG, FB0, F1);
      L_CONJ + 3: i = mop2(MOP_FP2_MOV, FA1, F2);
      L_CONJ + 4: i = mop2(MOP_FP2_MOV, FA0, F0);
      L_CONJ + 5: i = done();
      L_INFINITY: i = fail(ST_INFINITY);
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
      L_FINAL + 0:  i = mop2(MOP_FP2_MOV, CA0, FA0);
      L_FINAL + 1:  i = mop2(MOP_FP2_MOV, CA1, FA1);
      L_FINAL + 2:  i = mop2(MOP_FP2_MOV, CA2, FA2);
      L_FINAL + 3:  i = mop2(MOP_FP2_MOV, CB0, FB0);
      L_FINAL + 4:  i = mop2(MOP_FP2_MOV, CB1, FB1);
      L_FINAL + 5:  i = mop2(MOP_FP2_MOV, CB2, FB2);
      L_FINAL + 6:  i = mop2(MOP_FP2_MOV, FB0, FA0);
      L_FINAL + 7:  i = mop2(MOP_FP2_MOV, FB1, FA1);
      L_FINAL + 8:  i = mop2(MOP_FP2_MOV, FB2, FA2);
      L_FINAL + 9:  i = call(L_F6MUL);
      L_FINAL + 10: i = mop2(MOP_FP2_MOV, W0, R0);
      L_FINAL + 11: i = mop2(MOP_FP2_MOV, W1, R1);
      L_FINAL + 12: i = mop2(MOP_FP2_MOV, W2, R2);
      L_FINAL + 13: i = mop2(MOP_FP2_MOV, FA0, CB0);
      L_FINAL + 14: i = mop2(MOP_FP2_MOV, FA1, CB1);
      L_FINAL + 15: i = mop2(MOP_FP2_MOV, FA2, CB2);
      L_FINAL + 16: i = mop2(MOP_FP2_MOV, FB0, CB0);
      L_FINAL + 17: i = mop2(MOP_FP2_MOV, FB1, CB1);
      L_FINAL + 18: i = mop2(MOP_FP2_MOV, FB2, CB2);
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
      L_INV_END + 5:  i = mop2(MOP_FP2_MOV, FA0, CA0);
      L_INV_END + 6:  i = mop2(MOP_FP2_MOV, FA1, CA1);
      L_INV_END + 7:  i = mop2(MOP_FP2_MOV, FA2, CA2);
      L_INV_END + 8:  i = mop2(MOP_FP2_MOV, FB0, W0);
      L_INV_END + 9:  i = mop2(MOP_FP2_MOV, FB1, W1);
      L_INV_END + 10: i = mop2(MOP_FP2_MOV, FB2, W2);
      L_INV_END + 11: i = call(L_F6MUL);
      L_INV_END + 12: i = mop2(MOP_FP2_MOV, XA0, R0);
      L_INV_END + 13: i = mop2(MOP_FP2_MOV, XA1, R1);
      L_INV_END + 14: i = mop2(MOP_FP2_MOV, XA2, R2);
      L_INV_END + 15: i = mop2(MOP_FP2_MOV, FA0, CB0);
      L_INV_END + 16: i = mop2(MOP_FP2_MOV, FA1, CB1);
      L_INV_END + 17: i = mop2(MOP_FP2_MOV, FA2, CB2);
      L_INV_END + 18: i = call(L_F6MUL);
      L_INV_END + 19: i = mop2(MOP_FP2_NEG, XB0, R0);
      L_INV_END + 20: i = mop2(MOP_FP2_NEG, XB1, R1);
      L_INV_END + 21: i = mop2(MOP_FP2_NEG, XB2, R2);
      L_INV_END + 22: i = mop2(MOP_FP2_MOV, YA0, CA0);
      L_INV_END + 23: i = mop2(MOP_FP2_MOV, YA1, CA1);
      L_INV_END + 24: i = mop2(MOP_FP2_MOV, YA2, CA2);
      L_INV_END + 25: i = mop2(MOP_FP2_NEG, YB0, CB0);
      L_INV_END + 26: i = mop2(MOP_FP2_NEG, YB1, CB1);
      L_INV_END + 27: i = mop2(MOP_FP2_NEG, YB2, CB2);
      L_INV_END + 28: i = call(L_FP12MUL);

      // g = X^(p^2) X
      L_HARD + 0: i = call(L_COPY_XY);
      L_HARD + 1: i = call(L_FROB2);
      L_HARD + 2: i = call(L_FP12MUL);

      // HARD PART to the power 3 (p^4 - p^2 + 1) / r = (x - 1)^2 (x + p) (x^2 + p^2 - 1) + 3.
      // The factor 3 is prime to r and leaves the test for one unchanged. The conjugate is the
      // inverse here, so g^(x - 1) = conj(g^(|x| + 1)) and b = g^((x - 1)^2) = g^((|x| + 1)^2).
      // Pair 0 keeps g and pair 1 keeps c.
      L_HARD + 3: i = set_pair(0);
      L_HARD + 4: i = call(L_STORE_X);
      L_HARD + 5: i = call(L_EXPX);
      L_HARD + 6: i = call(L_FP12MUL);
      L_HARD + 7: i = call(L_EXPX);
      L_HARD + 8: i = call(L_FP12MUL);

      // c = b^x b^p, Y still holds b after the exponentiation
      L_HARD + 9:  i = call(L_EXPX);
      L_HARD + 10: i = call(L_CONJ_X);
      L_HARD + 11: i = call(L_FROB1);
      L_HARD + 12: i = call(L_FP12MUL);
      L_HARD + 13: i = set_pair(1);
      L_HARD + 14: i = call(L_STORE_X);

      // d = c^(x^2) c^(p^2) conj(c)
      L_HARD + 15: i = call(L_EXPX);
      L_HARD + 16: i = call(L_EXPX);
      L_HARD + 17: i = call(L_LOAD_Y);
      L_HARD + 18: i = call(L_FROB2);
      L_HARD + 19: i = call(L_FP12MUL);
      L_HARD + 20: i = call(L_LOAD_Y);
      L_HARD + 21: i = call(L_CONJ_Y);
      L_HARD + 22: i = call(L_FP12MUL);

      // d g^3
      L_HARD + 23: i = set_pair(0);
      L_HARD + 24: i = call(L_LOAD_Y);
      L_HARD + 25: i = call(L_FP12MUL);
      L_HARD + 26: i = call(L_FP12MUL);
      L_HARD + 27: i = call(L_FP12MUL);

      // TEST FOR ONE
      L_TEST + 0:  i = cond(mop3(MOP_SUB, TEST0, XA0, K_ONE), COND_ZERO, 3'd0);
      L_TEST + 1:  i = cond(mop2(MOP_MOV, hi(TEST0), hi(XA0)), COND_ZERO, 3'd1);
      L_TEST + 2:  i = cond(mop2(MOP_FP2_MOV, reg_opnd(26), XA1), COND_ZERO, 3'd2);
      L_TEST + 3:  i = cond(mop2(MOP_FP2_MOV, reg_opnd(28), XA2), COND_ZERO, 3'd3);
      L_TEST + 4:  i = cond(mop2(MOP_FP2_MOV, reg_opnd(30), XB0), COND_ZERO, 3'd4);
      L_TEST + 5:  i = cond(mop2(MOP_FP2_MOV, reg_opnd(32), XB1), COND_ZERO, 3'd5);
      L_TEST + 6:  i = cond(mop2(MOP_FP2_MOV, reg_opnd(34), XB2), COND_ZERO, 3'd6);
      L_TEST + 7:  i = flag_op(3'd0, 3'd0, 3'd1, TRUTH_AND);
      L_TEST + 8:  i = flag_op(3'd2, 3'd2, 3'd3, TRUTH_AND);
      L_TEST + 9:  i = flag_op(3'd4, 3'd4, 3'd5, TRUTH_AND);
      L_TEST + 10: i = flag_op(3'd0, 3'd0, 3'd2, TRUTH_AND);
      L_TEST + 11: i = flag_op(3'd4, 3'd4, 3'd6, TRUTH_AND);
      L_TEST + 12: i = flag_op(F_ONE, 3'd0, 3'd4, TRUTH_AND);
      L_TEST + 13: i = branch(F_ONE, 1'b0, L_TEST + 15);
      L_TEST + 14: i = done();
      L_TEST + 15: i = fail(ST_INVALID);

      // X = X^|x| with Y = X, one cyclotomic squaring of X per bit, three Fp4 squarings each
      L_EXPX + 0: i = mop2(MOP_FP2_MOV, YA0, XA0);
      L_EXPX + 1: i = mop2(MOP_FP2_MOV, YA1, XA1);
      L_EXPX + 2: i = mop2(MOP_FP2_MOV, YA2, XA2);
      L_EXPX + 3: i = mop2(MOP_FP2_MOV, YB0, XB0);
      L_EXPX + 4: i = mop2(MOP_FP2_MOV, YB1, XB1);
      L_EXPX + 5: i = mop2(MOP_FP2_MOV, YB2, XB2);
      L_EXPX + 6: i = exp_init(EXP_X_ABS);
      L_EXPX + 7: i = exp_step(L_EXPX_END);
      L_EXPX_ENTRY: i = exp_step(L_EXPX_END);
      L_CYCSQR + 0:  i = mop2(MOP_FP2_SQR, CW0, XA0);
      L_CYCSQR + 1:  i = mop2(MOP_FP2_SQR, CW1, XB1);
      L_CYCSQR + 2:  i = mop3(MOP_FP2_MUL, CW2, XA0, XB1);
      L_CYCSQR + 3:  i = mop2(MOP_FP2_SQR, CW3, XB0);
      L_CYCSQR + 4:  i = mop2(MOP_FP2_SQR, CW4, XA2);
      L_CYCSQR + 5:  i = mop3(MOP_FP2_MUL, CW5, XB0, XA2);
      L_CYCSQR + 6:  i = mop2(MOP_FP2_SQR, CV0, XA1);
      L_CYCSQR + 7:  i = mop2(MOP_FP2_SQR, CV1, XB2);
      L_CYCSQR + 8:  i = mop3(MOP_FP2_MUL, CV2, XA1, XB2);
      L_CYCSQR + 9:  i = mop2(MOP_FP2_MUL_XI, CW1, CW1);
      L_CYCSQR + 10: i = mop3(MOP_FP2_ADD, CW0, CW0, CW1);
      L_CYCSQR + 11: i = mop2(MOP_FP2_MUL_XI, CW4, CW4);
      L_CYCSQR + 12: i = mop3(MOP_FP2_ADD, CW3, CW3, CW4);
      L_CYCSQR + 13: i = mop2(MOP_FP2_MUL_XI, CV1, CV1);
      L_CYCSQR + 14: i = mop3(MOP_FP2_ADD, CV0, CV0, CV1);
      L_CYCSQR + 15: i = mop3(MOP_FP2_SUB, XA0, CW0, XA0);
      L_CYCSQR + 16: i = mop2(MOP_FP2_X2, XA0, XA0);
      L_CYCSQR + 17: i = mop3(MOP_FP2_ADD, XA0, XA0, CW0);
      L_CYCSQR + 18: i = mop2(MOP_FP2_X3, CW2, CW2);
      L_CYCSQR + 19: i = mop3(MOP_FP2_ADD, XB1, XB1, CW2);
      L_CYCSQR + 20: i = mop2(MOP_FP2_X2, XB1, XB1);
      L_CYCSQR + 21: i = mop3(MOP_FP2_SUB, XA1, CW3, XA1);
      L_CYCSQR + 22: i = mop2(MOP_FP2_X2, XA1, XA1);
      L_CYCSQR + 23: i = mop3(MOP_FP2_ADD, XA1, XA1, CW3);
      L_CYCSQR + 24: i = mop2(MOP_FP2_X3, CW5, CW5);
      L_CYCSQR + 25: i = mop3(MOP_FP2_ADD, XB2, XB2, CW5);
      L_CYCSQR + 26: i = mop2(MOP_FP2_X2, XB2, XB2);
      L_CYCSQR + 27: i = mop2(MOP_FP2_MUL_XI, CV2, CV2);
      L_CYCSQR + 28: i = mop2(MOP_FP2_X3, CV2, CV2);
      L_CYCSQR + 29: i = mop3(MOP_FP2_ADD, XB0, XB0, CV2);
      L_CYCSQR + 30: i = mop2(MOP_FP2_X2, XB0, XB0);
      L_CYCSQR + 31: i = mop3(MOP_FP2_SUB, XA2, CV0, XA2);
      L_CYCSQR + 32: i = mop2(MOP_FP2_X2, XA2, XA2);
      L_CYCSQR + 33: i = loop(mop3(MOP_FP2_ADD, XA2, XA2, CV0), 1'b0, L_CYCSQR);
      L_CYCSQR + 34: i = skip_zero(call(L_FP12MUL));
      L_CYCSQR + 35: i = jump(L_EXPX_ENTRY);
      L_EXPX_END: i = ret();

      // MOVES OF X AND Y
      L_COPY_XY + 0: i = mop2(MOP_FP2_MOV, YA0, XA0);
      L_COPY_XY + 1: i = mop2(MOP_FP2_MOV, YA1, XA1);
      L_COPY_XY + 2: i = mop2(MOP_FP2_MOV, YA2, XA2);
      L_COPY_XY + 3: i = mop2(MOP_FP2_MOV, YB0, XB0);
      L_COPY_XY + 4: i = mop2(MOP_FP2_MOV, YB1, XB1);
      L_COPY_XY + 5: i = mop2(MOP_FP2_MOV, YB2, XB2);
      L_COPY_XY + 6: i = ret();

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

      // FP12 PRODUCT X = X Y, Karatsuba over Fp6: XA YA + v XB YB and
      // (XA + XB)(YA + YB) - XA YA - XB YB
      L_FP12MUL + 0: i = mop3(MOP_FP2_ADD, SX0, XA0, XB0);
      L_FP12MUL + 1: i = mop3(MOP_FP2_ADD, reg_opnd(28), XA1, XB1);
      L_FP12MUL + 2: i = mop3(MOP_FP2_ADD, reg_opnd(32), XA2, XB2);
      L_FP12MUL + 3: i = mop3(MOP_FP2_ADD, SY0, YA0, YB0);
      L_FP12MUL + 4: i = mop3(MOP_FP2_ADD, reg_opnd(30), YA1, YB1);
      L_FP12MUL + 5: i = mop3(MOP_FP2_ADD, reg_opnd(34), YA2, YB2);
      L_FP12MUL_XA + 0:  i = mop2(MOP_FP2_MUL_XI, T12XI, T12);
      L_FP12MUL_XA + 1:  i = mop3(MOP_FP2_ADD, XA0, T00, T12XI);
      L_FP12MUL_XA + 2:  i = mop3(MOP_FP2_ADD, XA1, T01, T10);
      L_FP12MUL_XA + 3:  i = mop3(MOP_FP2_ADD, XA2, T02, T11);
      L_FP12MUL_XB + 0:  i = mop3(MOP_FP2_SUB, ST0, ST0, T10);
      L_FP12MUL_XB + 1:  i = mop3(MOP_FP2_SUB, XB0, ST0, T00);
      L_FP12MUL_XB + 2:  i = mop3(MOP_FP2_SUB, SD1, ST1, T11);
      L_FP12MUL_XB + 3:  i = mop3(MOP_FP2_SUB, XB1, SD1, T01);
      L_FP12MUL_XB + 4:  i = mop3(MOP_FP2_SUB, SD2, ST2, T12);
      L_FP12MUL_XB + 5:  i = mop3(MOP_FP2_SUB, XB2, SD2, T02);
      L_FP12MUL_XB + 6:  i = ret();

      // FROBENIUS of Y, conj^k of every coefficient times gamma(k, j)
      L_FROB1 + 0:  i = mop2(MOP_FP2_CONJ, YA0, YA0);
      L_FROB1 + 1:  i = mop2(MOP_FP2_CONJ, YB0, YB0);
      L_FROB1 + 2:  i = mop2(MOP_FP2_CONJ, YA1, YA1);
      L_FROB1 + 3:  i = mop2(MOP_FP2_CONJ, YB1, YB1);
      L_FROB1 + 4:  i = mop2(MOP_FP2_CONJ, YA2, YA2);
      L_FROB1 + 5:  i = mop2(MOP_FP2_CONJ, YB2, YB2);
      L_FROB1 + 6:  i = mop3(MOP_FP2_MUL, YB0, YB0, frob(1, 1));
      L_FROB1 + 7:  i = mop3(MOP_FP2_MUL, YA1, YA1, frob(1, 2));
      L_FROB1 + 8:  i = mop3(MOP_FP2_MUL, YB1, YB1, frob(1, 3));
      L_FROB1 + 9:  i = mop3(MOP_FP2_MUL, YA2, YA2, frob(1, 4));
      L_FROB1 + 10: i = mop3(MOP_FP2_MUL, YB2, YB2, frob(1, 5));
      L_FROB1 + 11: i = ret();

      L_FROB2 + 0: i = mop3(MOP_FP2_MUL_FP, YB0, YB0, frob(2, 1));
      L_FROB2 + 1: i = mop3(MOP_FP2_MUL_FP, YA1, YA1, frob(2, 2));
      L_FROB2 + 2: i = mop3(MOP_FP2_MUL_FP, YB1, YB1, frob(2, 3));
      L_FROB2 + 3: i = mop3(MOP_FP2_MUL_FP, YA2, YA2, frob(2, 4));
      L_FROB2 + 4: i = mop3(MOP_FP2_MUL_FP, YB2, YB2, frob(2, 5));
      L_FROB2 + 5: i = ret();

      default: begin
        i = fail(ST_INVALID);
        if (a >= L_PAIR_SPARSE && a < L_PAIR_END) begin
          i = sparse(a - L_PAIR_SPARSE);
          if (a == L_PAIR_END - 1) i = loop(i, 1'b1, L_PAIR);
        end
        if (a >= L_ADD_SPARSE && a < L_ADD_END) begin
          i = sparse(a - L_ADD_SPARSE);
          if (a == L_ADD_END - 1) i = loop(i, 1'b1, L_ADD_PAIR);
        end
        if (a >= L_FP12MUL_XAYA && a < L_FP12MUL_XBYB) begin
          i = f6_product(a - L_FP12MUL_XAYA, 32'(XA0.index), 32'(YA0.index), SetXAYA);
        end
        if (a >= L_FP12MUL_XBYB && a < L_FP12MUL_XA) begin
          i = f6_product(a - L_FP12MUL_XBYB, 32'(XB0.index), 32'(YB0.index), SetXBYB);
        end
        if (a >= L_FP12MUL_SUM && a < L_FP12MUL_XB) begin
          i = f6_product(a - L_FP12MUL_SUM, 32'(SX0.index), 32'(SY0.index), SetSum);
        end
      end
    endcase
    return i;
  endfunction

  // ENTRY POINTS
  function automatic logic [PC_W-1:0] pair_entry(hbv_routine_e routine);
    return (routine == RT_PAIR_FINAL) ? PC_W'(L_FINAL) : PC_W'(L_MILLER);
  endfunction

  // TABLE
  function automatic hbv_seq_rom_t pair_rom_table();
    hbv_seq_rom_t words;
    for (int unsigned a = 0; a < ROM_WORDS; a++) words[a] = pair_rom(PC_W'(a));
    return words;
  endfunction

endpackage

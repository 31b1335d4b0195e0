// Map unit: hash_to_field and two simplified SWU maps in lockstep, onto E2 or onto E1.
module hbv_map
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;
#(
    parameter hbv_cfg_t Cfg     = HBV_CFG_DEFAULT,
    parameter type      start_t = hbv_start_t,
    parameter type      push_t  = hbv_mop_push_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_valid_i,
    output logic                                start_ready_o,
    input  start_t                              start_i,
    input  logic                                flush_valid_i,
    input  logic   [                 CTX_W-1:0] flush_ctx_i,
    output logic   [          MAX_CONTEXTS-1:0] idle_o,
    output logic                                mop_valid_o,
    output push_t                               mop_o,
    input  logic   [          MAX_CONTEXTS-1:0] mop_space_i,
    input  logic   [MAX_CONTEXTS*NUM_FLAGS-1:0] flags_i,
    input  logic   [          MAX_CONTEXTS-1:0] flag_busy_i,
    input  logic   [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid_i,
    input  hbv_page_map_t                       page_map_i
);

  // REGISTERS OF ONE MAP
  // Dual instructions run each map in turn, the second 24 registers and 4 flags further on.
  // The window table sits in even register pairs and the accumulator in an odd one.
  localparam int unsigned MapRegs = 24;
  localparam int unsigned MapFlags = 4;

  localparam hbv_opnd_t U = reg_opnd(0);  // u, then X of the mapped point
  localparam hbv_opnd_t TV3 = reg_opnd(2);  // tv3, then x numerator
  localparam hbv_opnd_t TV4 = reg_opnd(4);  // tv4, the x denominator
  localparam hbv_opnd_t SU = reg_opnd(6);  // sqrt_ratio u, then Y
  localparam hbv_opnd_t SV = reg_opnd(10);  // sqrt_ratio v, then Z
  localparam hbv_opnd_t V7 = reg_opnd(14);  // v^7
  localparam hbv_opnd_t T1 = reg_opnd(8);  // odd powers of the base
  localparam hbv_opnd_t T3 = reg_opnd(12);
  localparam hbv_opnd_t T5 = reg_opnd(16);
  localparam hbv_opnd_t T7 = reg_opnd(20);
  localparam hbv_opnd_t W = reg_opnd(18);  // scratch
  localparam hbv_opnd_t ACC = reg_opnd(22);  // exponent accumulator

  // isogeny names for the same registers
  localparam hbv_opnd_t XN = TV3;
  localparam hbv_opnd_t XD = TV4;
  localparam hbv_opnd_t YM = T3;
  localparam hbv_opnd_t XD2 = SU;
  localparam hbv_opnd_t XD3 = SV;
  localparam hbv_opnd_t XNUM = V7;
  localparam hbv_opnd_t XDEN = T5;
  localparam hbv_opnd_t YNUM = T7;
  localparam hbv_opnd_t YDEN = ACC;

  // mapped points, homogeneous projective
  localparam hbv_opnd_t X1 = reg_opnd(0);
  localparam hbv_opnd_t Y1 = reg_opnd(6);
  localparam hbv_opnd_t Z1 = reg_opnd(10);
  localparam hbv_opnd_t X2 = reg_opnd(0 + MapRegs);
  localparam hbv_opnd_t Y2 = reg_opnd(6 + MapRegs);
  localparam hbv_opnd_t Z2 = reg_opnd(10 + MapRegs);

  // sum, left for the g2 unit, and the temporaries of the addition
  localparam hbv_opnd_t X3 = reg_opnd(48);
  localparam hbv_opnd_t Y3 = reg_opnd(50);
  localparam hbv_opnd_t Z3 = reg_opnd(52);
  localparam hbv_opnd_t S0 = reg_opnd(54);
  localparam hbv_opnd_t S1 = reg_opnd(56);
  localparam hbv_opnd_t S2 = reg_opnd(58);
  localparam hbv_opnd_t S3 = reg_opnd(60);
  localparam hbv_opnd_t S4 = reg_opnd(62);

  // FLAGS OF ONE MAP
  localparam logic [FLAG_W-1:0] F_EXC = 3'd0;  // tv2 is zero
  localparam logic [FLAG_W-1:0] F_QR = 3'd1;  // gx1 is square
  localparam logic [FLAG_W-1:0] F_E1 = 3'd2;
  localparam logic [FLAG_W-1:0] F_SGN = 3'd3;  // sgn0(u)
  localparam logic [FLAG_W-1:0] F_INF = F_EXC;  // image Z is zero, after the map

  // CONSTANTS
  localparam hbv_opnd_t K_ZERO = const_opnd(C_ZERO);
  localparam hbv_opnd_t K_ONE = const_opnd(C_MONT_ONE);
  localparam hbv_opnd_t K_RAW_ONE = const_opnd(C_RAW_ONE);
  localparam hbv_opnd_t K_R2 = const_opnd(C_R2);
  localparam hbv_opnd_t K_R2_HI = const_opnd(C_R2_2P256);
  localparam hbv_opnd_t K_A = const_opnd(C_SWU_A);
  localparam hbv_opnd_t K_B = const_opnd(C_SWU_B);
  localparam hbv_opnd_t K_Z = const_opnd(C_SWU_Z);
  localparam hbv_opnd_t K_C6 = const_opnd(C_SQRT_C);
  localparam hbv_opnd_t K_C7 = const_opnd(C_SQRT_C + 7'd2);

  function automatic hbv_opnd_t iso(logic [CONST_W-1:0] table_base, int unsigned degree);
    return const_opnd(table_base + CONST_W'(2 * degree));
  endfunction

  // REGISTERS OF ONE G1 MAP
  // Fp values take one register each. The window table again sits in every other register with
  // the accumulator in a bank of its own.
  localparam hbv_opnd_t G1_U = reg_opnd(0);
  localparam hbv_opnd_t G1_TV1 = reg_opnd(1);
  localparam hbv_opnd_t G1_TV2 = reg_opnd(2);
  localparam hbv_opnd_t G1_TV3 = reg_opnd(3);
  localparam hbv_opnd_t G1_W = reg_opnd(4);  // scratch
  localparam hbv_opnd_t G1_TV4 = reg_opnd(5);  // tv4, the x denominator
  localparam hbv_opnd_t G1_GX = reg_opnd(6);  // sqrt_ratio u
  localparam hbv_opnd_t G1_GV = reg_opnd(7);  // sqrt_ratio v
  localparam hbv_opnd_t G1_XN = reg_opnd(8);  // x numerator
  localparam hbv_opnd_t G1_UV = reg_opnd(10);
  localparam hbv_opnd_t G1_YF = reg_opnd(11);  // tv1 u c2
  localparam hbv_opnd_t G1_YM = reg_opnd(12);  // y of the map
  localparam hbv_opnd_t G1_XA = reg_opnd(13);  // tv1 tv3
  localparam hbv_opnd_t G1_POW = reg_opnd(14);  // xd^t
  localparam hbv_opnd_t G1_SQ = reg_opnd(15);  // square of the base
  localparam hbv_opnd_t G1_T1 = reg_opnd(16);  // odd powers of the base
  localparam hbv_opnd_t G1_T3 = reg_opnd(18);
  localparam hbv_opnd_t G1_T5 = reg_opnd(20);
  localparam hbv_opnd_t G1_T7 = reg_opnd(22);
  localparam hbv_opnd_t G1_ACC = reg_opnd(17);  // exponent accumulator, then y1
  localparam hbv_opnd_t G1_YN = reg_opnd(19);  // y when gx1 is not square
  localparam hbv_opnd_t G1_YNEG = reg_opnd(21);
  localparam hbv_opnd_t G1_CAN = reg_opnd(23);  // canonical values for sgn0

  // isogeny accumulators and terms, in registers free after the root
  localparam hbv_opnd_t G1_XNUM = reg_opnd(9);
  localparam hbv_opnd_t G1_XDEN = G1_UV;
  localparam hbv_opnd_t G1_YDEN = G1_YF;
  localparam hbv_opnd_t G1_YNUM = G1_T7;
  localparam hbv_opnd_t G1_XNUM_T = G1_T1;
  localparam hbv_opnd_t G1_XDEN_T = G1_SQ;
  localparam hbv_opnd_t G1_YNUM_T = G1_T5;
  localparam hbv_opnd_t G1_YDEN_T = G1_XA;
  localparam hbv_opnd_t G1_XDZ = G1_T3;  // xden xd
  localparam hbv_opnd_t G1_YW = G1_TV3;  // y xden xd

  // image on E1, homogeneous projective
  localparam hbv_opnd_t G1_X = reg_opnd(HASH_G1_IMAGE0);
  localparam hbv_opnd_t G1_Y = reg_opnd(HASH_G1_IMAGE0 + 1);
  localparam hbv_opnd_t G1_Z = reg_opnd(HASH_G1_IMAGE0 + 2);

  // FLAGS OF ONE G1 MAP
  localparam logic [FLAG_W-1:0] F_G1_EXC = 3'd0;  // tv2 is zero
  localparam logic [FLAG_W-1:0] F_G1_QR = 3'd1;  // gx1 is square
  localparam logic [FLAG_W-1:0] F_G1_SGN_U = 3'd2;
  localparam logic [FLAG_W-1:0] F_G1_SGN_Y = 3'd3;
  localparam logic [FLAG_W-1:0] F_G1_E1 = F_G1_SGN_Y;
  localparam logic [FLAG_W-1:0] F_G1_INF = F_G1_EXC;  // image Z is zero

  // G1 CONSTANTS
  localparam hbv_opnd_t K_G1_A = const_opnd(C_G1_SWU_A);
  localparam hbv_opnd_t K_G1_B = const_opnd(C_G1_SWU_B);
  localparam hbv_opnd_t K_G1_Z = const_opnd(C_G1_SWU_Z);
  localparam hbv_opnd_t K_G1_C2 = const_opnd(C_G1_SQRT_C2);

  function automatic hbv_opnd_t g1_xnum(logic [CONST_W-1:0] degree);
    return const_opnd(C_G1_ISO_XNUM + degree);
  endfunction

  function automatic hbv_opnd_t g1_xden(logic [CONST_W-1:0] degree);
    return const_opnd(C_G1_ISO_XDEN + degree);
  endfunction

  function automatic hbv_opnd_t g1_ynum(logic [CONST_W-1:0] degree);
    return const_opnd(C_G1_ISO_YNUM + degree);
  endfunction

  function automatic hbv_opnd_t g1_yden(logic [CONST_W-1:0] degree);
    return const_opnd(C_G1_ISO_YDEN + degree);
  endfunction

  // ROUTINE LAYOUT
  localparam int unsigned L_HASH = 0;
  localparam int unsigned L_SWU = L_HASH + 21;
  localparam int unsigned L_EXP = L_SWU + 32;
  localparam int unsigned L_ROOT = L_SWU + 35;
  localparam int unsigned L_ISO = L_SWU + 79;
  localparam int unsigned L_SUM = L_ISO + 43;
  localparam int unsigned L_G1_HASH = L_SUM + 37;
  localparam int unsigned L_G1_SWU = L_G1_HASH + 8;
  localparam int unsigned L_G1_EXP = L_G1_SWU + 31;
  localparam int unsigned L_G1_ROOT = L_G1_EXP + 3;
  localparam int unsigned L_G1_ISO = L_G1_ROOT + 9;
  localparam int unsigned L_G1_OUT = L_G1_ISO + 169;

  // MICROCODE
  function automatic hbv_seq_instr_t map_rom(logic [PC_W-1:0] pc);
    hbv_seq_instr_t i;
    case (32'(pc))
      // HASH_TO_FIELD
      L_HASH + 0:  i = wait_lb('h00ff);
      L_HASH + 1:  i = mop2(MOP_LOAD, reg_opnd(8), lb_opnd(0));
      L_HASH + 2:  i = mop2(MOP_LOAD, reg_opnd(9), lb_opnd(1));
      L_HASH + 3:  i = mop2(MOP_LOAD, reg_opnd(10), lb_opnd(2));
      L_HASH + 4:  i = mop2(MOP_LOAD, reg_opnd(11), lb_opnd(3));
      L_HASH + 5:  i = mop2(MOP_LOAD, reg_opnd(12), lb_opnd(4));
      L_HASH + 6:  i = mop2(MOP_LOAD, reg_opnd(13), lb_opnd(5));
      L_HASH + 7:  i = mop2(MOP_LOAD, reg_opnd(14), lb_opnd(6));
      L_HASH + 8:  i = mop2(MOP_LOAD, reg_opnd(15), lb_opnd(7));
      L_HASH + 9:  i = mop3(MOP_MUL, reg_opnd(8), reg_opnd(8), K_R2_HI);
      L_HASH + 10: i = mop3(MOP_MUL, reg_opnd(9), reg_opnd(9), K_R2);
      L_HASH + 11: i = mop3(MOP_MUL, reg_opnd(10), reg_opnd(10), K_R2_HI);
      L_HASH + 12: i = mop3(MOP_MUL, reg_opnd(11), reg_opnd(11), K_R2);
      L_HASH + 13: i = mop3(MOP_MUL, reg_opnd(12), reg_opnd(12), K_R2_HI);
      L_HASH + 14: i = mop3(MOP_MUL, reg_opnd(13), reg_opnd(13), K_R2);
      L_HASH + 15: i = mop3(MOP_MUL, reg_opnd(14), reg_opnd(14), K_R2_HI);
      L_HASH + 16: i = mop3(MOP_MUL, reg_opnd(15), reg_opnd(15), K_R2);
      L_HASH + 17: i = mop3(MOP_ADD, U, reg_opnd(8), reg_opnd(9));
      L_HASH + 18: i = mop3(MOP_ADD, hi(U), reg_opnd(10), reg_opnd(11));
      L_HASH + 19: i = mop3(MOP_ADD, reg_opnd(MapRegs), reg_opnd(12), reg_opnd(13));
      L_HASH + 20: i = mop3(MOP_ADD, reg_opnd(MapRegs + 1), reg_opnd(14), reg_opnd(15));

      // SIMPLIFIED SWU
      L_SWU + 0:  i = dual(mop2(MOP_FP2_SQR, W, U));
      L_SWU + 1:  i = dual(mop3(MOP_FP2_MUL, W, W, K_Z));
      L_SWU + 2:  i = dual(mop2(MOP_FP2_SQR, SU, W));
      L_SWU + 3:  i = dual(cond(mop3(MOP_FP2_ADD, SU, SU, W), COND_ZERO, F_EXC));
      L_SWU + 4:  i = dual(mop3(MOP_ADD, TV3, SU, K_ONE));
      L_SWU + 5:  i = dual(mop2(MOP_MOV, hi(TV3), hi(SU)));
      L_SWU + 6:  i = dual(mop3(MOP_FP2_MUL, TV3, TV3, K_B));
      L_SWU + 7:  i = dual(mop2(MOP_FP2_NEG, TV4, SU));
      L_SWU + 8:  i = dual(sel(mop3(MOP_FP2_SEL, TV4, K_Z, TV4), F_EXC));
      L_SWU + 9:  i = dual(mop3(MOP_FP2_MUL, TV4, TV4, K_A));
      L_SWU + 10: i = dual(mop2(MOP_FP2_SQR, SU, TV3));
      L_SWU + 11: i = dual(mop2(MOP_FP2_SQR, SV, TV4));
      L_SWU + 12: i = dual(mop3(MOP_FP2_MUL, W, SV, K_A));
      L_SWU + 13: i = dual(mop3(MOP_FP2_ADD, SU, SU, W));
      L_SWU + 14: i = dual(mop3(MOP_FP2_MUL, SU, SU, TV3));
      L_SWU + 15: i = dual(mop3(MOP_FP2_MUL, SV, SV, TV4));
      L_SWU + 16: i = dual(mop3(MOP_FP2_MUL, W, SV, K_B));
      L_SWU + 17: i = dual(mop3(MOP_FP2_ADD, SU, SU, W));

      // sqrt_ratio(SU, SV): v^7, v^15 and the window table of b = u v^15
      L_SWU + 18: i = dual(mop2(MOP_FP2_SQR, W, SV));
      L_SWU + 19: i = dual(mop3(MOP_FP2_MUL, V7, W, SV));
      L_SWU + 20: i = dual(mop2(MOP_FP2_SQR, W, W));
      L_SWU + 21: i = dual(mop3(MOP_FP2_MUL, V7, V7, W));
      L_SWU + 22: i = dual(mop2(MOP_FP2_SQR, W, V7));
      L_SWU + 23: i = dual(mop3(MOP_FP2_MUL, W, W, SV));
      L_SWU + 24: i = dual(mop3(MOP_FP2_MUL, T1, SU, W));
      L_SWU + 25: i = dual(mop2(MOP_FP2_SQR, ACC, T1));
      L_SWU + 26: i = dual(mop3(MOP_FP2_MUL, T3, T1, ACC));
      L_SWU + 27: i = dual(mop3(MOP_FP2_MUL, T5, T3, ACC));
      L_SWU + 28: i = dual(mop3(MOP_FP2_MUL, T7, T5, ACC));

      // b^c3 by sliding windows
      L_SWU + 29: i = exp_init(EXP_SQRT_RATIO);
      L_SWU + 30: i = exp_step(L_EXP);
      L_SWU + 31: i = dual(offset(mop2(MOP_FP2_MOV, ACC, T1), OFS_NONE, OFS_DIGIT_FP2, OFS_NONE));
      L_EXP + 0:  i = exp_step(L_ROOT);
      L_EXP + 1:  i = dual(loop(mop2(MOP_FP2_SQR, ACC, ACC), 1'b0, L_EXP + 1));
      L_EXP + 2: begin
        i = dual(offset(mop3(MOP_FP2_MUL, ACC, ACC, T1), OFS_NONE, OFS_NONE, OFS_DIGIT_FP2));
        i = then_jump(skip_zero(i), L_EXP);
      end

      // sqrt_ratio tail, c1 = 3
      L_ROOT + 0:  i = dual(mop3(MOP_FP2_MUL, ACC, ACC, V7));
      L_ROOT + 1:  i = dual(mop3(MOP_FP2_MUL, T1, ACC, SV));
      L_ROOT + 2:  i = dual(mop3(MOP_FP2_MUL, T3, ACC, SU));
      L_ROOT + 3:  i = dual(mop3(MOP_FP2_MUL, T5, T3, T1));
      L_ROOT + 4:  i = dual(mop2(MOP_FP2_SQR, T7, T5));
      L_ROOT + 5:  i = dual(mop2(MOP_FP2_SQR, T7, T7));
      L_ROOT + 6:  i = dual(mop3(MOP_SUB, T7, T7, K_ONE));
      L_ROOT + 7:  i = dual(cond(mop2(MOP_FP2_MOV, ACC, T7), COND_ZERO, F_QR));
      L_ROOT + 8:  i = dual(mop3(MOP_FP2_MUL, T1, T3, K_C7));
      L_ROOT + 9:  i = dual(mop3(MOP_FP2_MUL, T7, T5, K_C6));
      L_ROOT + 10: i = dual(sel(mop3(MOP_FP2_SEL, T3, T3, T1), F_QR));
      L_ROOT + 11: i = dual(sel(mop3(MOP_FP2_SEL, T5, T5, T7), F_QR));
      L_ROOT + 12: i = dual(mop2(MOP_FP2_SQR, W, K_C6));
      L_ROOT + 13: i = dual(mop2(MOP_FP2_SQR, T7, T5));
      L_ROOT + 14: i = dual(mop3(MOP_SUB, T7, T7, K_ONE));
      L_ROOT + 15: i = dual(cond(mop2(MOP_FP2_MOV, ACC, T7), COND_ZERO, F_E1));
      L_ROOT + 16: i = dual(mop3(MOP_FP2_MUL, T1, T3, K_C6));
      L_ROOT + 17: i = dual(mop3(MOP_FP2_MUL, T7, T5, W));
      L_ROOT + 18: i = dual(sel(mop3(MOP_FP2_SEL, T3, T3, T1), F_E1));
      L_ROOT + 19: i = dual(sel(mop3(MOP_FP2_SEL, T5, T5, T7), F_E1));
      L_ROOT + 20: i = dual(mop3(MOP_SUB, T5, T5, K_ONE));
      L_ROOT + 21: i = dual(cond(mop2(MOP_FP2_MOV, ACC, T5), COND_ZERO, F_E1));
      L_ROOT + 22: i = dual(mop3(MOP_FP2_MUL, T1, T3, W));
      L_ROOT + 23: i = dual(sel(mop3(MOP_FP2_SEL, T3, T3, T1), F_E1));

      // x and y of the map
      L_ROOT + 24: i = dual(mop2(MOP_FP2_SQR, W, U));
      L_ROOT + 25: i = dual(mop3(MOP_FP2_MUL, W, W, K_Z));
      L_ROOT + 26: i = dual(mop3(MOP_FP2_MUL, ACC, W, TV3));
      L_ROOT + 27: i = dual(mop3(MOP_FP2_MUL, W, W, U));
      L_ROOT + 28: i = dual(mop3(MOP_FP2_MUL, W, W, T3));
      L_ROOT + 29: i = dual(sel(mop3(MOP_FP2_SEL, TV3, TV3, ACC), F_QR));
      L_ROOT + 30: i = dual(sel(mop3(MOP_FP2_SEL, T3, T3, W), F_QR));

      // sign of y from sgn0 of canonical u and y
      L_ROOT + 31: i = dual(cond(mop3(MOP_MUL, ACC, U, K_RAW_ONE), COND_ODD, F_EXC));
      L_ROOT + 32: i = dual(cond(mop2(MOP_MOV, hi(ACC), U), COND_ZERO, F_QR));
      L_ROOT + 33: i = dual(cond(mop3(MOP_MUL, V7, hi(U), K_RAW_ONE), COND_ODD, F_E1));
      L_ROOT + 34: i = dual(flag_op(F_QR, F_QR, F_E1, TRUTH_AND));
      L_ROOT + 35: i = dual(flag_op(F_SGN, F_EXC, F_QR, TRUTH_OR));
      L_ROOT + 36: i = dual(cond(mop3(MOP_MUL, ACC, T3, K_RAW_ONE), COND_ODD, F_EXC));
      L_ROOT + 37: i = dual(cond(mop2(MOP_MOV, hi(ACC), T3), COND_ZERO, F_QR));
      L_ROOT + 38: i = dual(cond(mop3(MOP_MUL, V7, hi(T3), K_RAW_ONE), COND_ODD, F_E1));
      L_ROOT + 39: i = dual(flag_op(F_QR, F_QR, F_E1, TRUTH_AND));
      L_ROOT + 40: i = dual(flag_op(F_EXC, F_EXC, F_QR, TRUTH_OR));
      L_ROOT + 41: i = dual(flag_op(F_E1, F_SGN, F_EXC, TRUTH_XNOR));
      L_ROOT + 42: i = dual(mop2(MOP_FP2_NEG, W, T3));
      L_ROOT + 43: i = dual(sel(mop3(MOP_FP2_SEL, T3, T3, W), F_E1));

      // 3-ISOGENY, x = XN / XD kept as a fraction
      L_ISO + 0:  i = dual(mop2(MOP_FP2_SQR, XD2, XD));
      L_ISO + 1:  i = dual(mop3(MOP_FP2_MUL, XD3, XD2, XD));
      L_ISO + 2:  i = dual(mop3(MOP_FP2_MUL, XNUM, XN, iso(C_ISO_XNUM, 3)));
      L_ISO + 3:  i = dual(mop3(MOP_FP2_MUL, T1, XD, iso(C_ISO_XNUM, 2)));
      L_ISO + 4:  i = dual(mop3(MOP_FP2_ADD, XNUM, XNUM, T1));
      L_ISO + 5:  i = dual(mop3(MOP_FP2_MUL, XNUM, XNUM, XN));
      L_ISO + 6:  i = dual(mop3(MOP_FP2_MUL, T1, XD2, iso(C_ISO_XNUM, 1)));
      L_ISO + 7:  i = dual(mop3(MOP_FP2_ADD, XNUM, XNUM, T1));
      L_ISO + 8:  i = dual(mop3(MOP_FP2_MUL, XNUM, XNUM, XN));
      L_ISO + 9:  i = dual(mop3(MOP_FP2_MUL, T1, XD3, iso(C_ISO_XNUM, 0)));
      L_ISO + 10: i = dual(mop3(MOP_FP2_ADD, XNUM, XNUM, T1));
      L_ISO + 11: i = dual(mop3(MOP_FP2_MUL, XDEN, XD, iso(C_ISO_XDEN, 1)));
      L_ISO + 12: i = dual(mop3(MOP_FP2_ADD, XDEN, XDEN, XN));
      L_ISO + 13: i = dual(mop3(MOP_FP2_MUL, XDEN, XDEN, XN));
      L_ISO + 14: i = dual(mop3(MOP_FP2_MUL, T1, XD2, iso(C_ISO_XDEN, 0)));
      L_ISO + 15: i = dual(mop3(MOP_FP2_ADD, XDEN, XDEN, T1));
      L_ISO + 16: i = dual(mop3(MOP_FP2_MUL, YNUM, XN, iso(C_ISO_YNUM, 3)));
      L_ISO + 17: i = dual(mop3(MOP_FP2_MUL, T1, XD, iso(C_ISO_YNUM, 2)));
      L_ISO + 18: i = dual(mop3(MOP_FP2_ADD, YNUM, YNUM, T1));
      L_ISO + 19: i = dual(mop3(MOP_FP2_MUL, YNUM, YNUM, XN));
      L_ISO + 20: i = dual(mop3(MOP_FP2_MUL, T1, XD2, iso(C_ISO_YNUM, 1)));
      L_ISO + 21: i = dual(mop3(MOP_FP2_ADD, YNUM, YNUM, T1));
      L_ISO + 22: i = dual(mop3(MOP_FP2_MUL, YNUM, YNUM, XN));
      L_ISO + 23: i = dual(mop3(MOP_FP2_MUL, T1, XD3, iso(C_ISO_YNUM, 0)));
      L_ISO + 24: i = dual(mop3(MOP_FP2_ADD, YNUM, YNUM, T1));
      L_ISO + 25: i = dual(mop3(MOP_FP2_MUL, YDEN, XD, iso(C_ISO_YDEN, 2)));
      L_ISO + 26: i = dual(mop3(MOP_FP2_ADD, YDEN, YDEN, XN));
      L_ISO + 27: i = dual(mop3(MOP_FP2_MUL, YDEN, YDEN, XN));
      L_ISO + 28: i = dual(mop3(MOP_FP2_MUL, T1, XD2, iso(C_ISO_YDEN, 1)));
      L_ISO + 29: i = dual(mop3(MOP_FP2_ADD, YDEN, YDEN, T1));
      L_ISO + 30: i = dual(mop3(MOP_FP2_MUL, YDEN, YDEN, XN));
      L_ISO + 31: i = dual(mop3(MOP_FP2_MUL, T1, XD3, iso(C_ISO_YDEN, 0)));
      L_ISO + 32: i = dual(mop3(MOP_FP2_ADD, YDEN, YDEN, T1));

      // (X : Y : Z) = (xnum yden : y ynum xden xd : xden xd yden)
      L_ISO + 33: i = dual(mop3(MOP_FP2_MUL, W, XDEN, XD));
      L_ISO + 34: i = dual(mop3(MOP_FP2_MUL, X1, XNUM, YDEN));
      L_ISO + 35: i = dual(mop3(MOP_FP2_MUL, Z1, W, YDEN));
      L_ISO + 36: i = dual(mop3(MOP_FP2_MUL, T1, YM, YNUM));
      L_ISO + 37: i = dual(mop3(MOP_FP2_MUL, Y1, T1, W));

      // A point of the kernel leaves (0 : 0 : 0), which the addition cannot take, so it is
      // rewritten as (0 : 1 : 0).
      L_ISO + 38: i = dual(cond(mop2(MOP_FP2_MOV, W, Z1), COND_ZERO, F_INF));
      L_ISO + 39: i = dual(sel(mop3(MOP_SEL, X1, K_ZERO, X1), F_INF));
      L_ISO + 40: i = dual(sel(mop3(MOP_SEL, hi(X1), K_ZERO, hi(X1)), F_INF));
      L_ISO + 41: i = dual(sel(mop3(MOP_SEL, Y1, K_ONE, Y1), F_INF));
      L_ISO + 42: i = dual(sel(mop3(MOP_SEL, hi(Y1), K_ZERO, hi(Y1)), F_INF));

      // COMPLETE ADDITION ON E2, b3 = 12 (1 + i)
      L_SUM + 0:  i = mop3(MOP_FP2_MUL, S0, X1, X2);
      L_SUM + 1:  i = mop3(MOP_FP2_MUL, S1, Y1, Y2);
      L_SUM + 2:  i = mop3(MOP_FP2_MUL, S2, Z1, Z2);
      L_SUM + 3:  i = mop3(MOP_FP2_ADD, S3, X1, Y1);
      L_SUM + 4:  i = mop3(MOP_FP2_ADD, S4, X2, Y2);
      L_SUM + 5:  i = mop3(MOP_FP2_MUL, S3, S3, S4);
      L_SUM + 6:  i = mop3(MOP_FP2_ADD, S4, S0, S1);
      L_SUM + 7:  i = mop3(MOP_FP2_SUB, S3, S3, S4);
      L_SUM + 8:  i = mop3(MOP_FP2_ADD, S4, Y1, Z1);
      L_SUM + 9:  i = mop3(MOP_FP2_ADD, X3, Y2, Z2);
      L_SUM + 10: i = mop3(MOP_FP2_MUL, S4, S4, X3);
      L_SUM + 11: i = mop3(MOP_FP2_ADD, X3, S1, S2);
      L_SUM + 12: i = mop3(MOP_FP2_SUB, S4, S4, X3);
      L_SUM + 13: i = mop3(MOP_FP2_ADD, X3, X1, Z1);
      L_SUM + 14: i = mop3(MOP_FP2_ADD, Y3, X2, Z2);
      L_SUM + 15: i = mop3(MOP_FP2_MUL, X3, X3, Y3);
      L_SUM + 16: i = mop3(MOP_FP2_ADD, Y3, S0, S2);
      L_SUM + 17: i = mop3(MOP_FP2_SUB, Y3, X3, Y3);
      L_SUM + 18: i = mop2(MOP_FP2_X3, S0, S0);
      L_SUM + 19: i = mop2(MOP_FP2_MUL_XI, S2, S2);
      L_SUM + 20: i = mop2(MOP_FP2_X4, S2, S2);
      L_SUM + 21: i = mop2(MOP_FP2_X3, S2, S2);
      L_SUM + 22: i = mop3(MOP_FP2_ADD, Z3, S1, S2);
      L_SUM + 23: i = mop3(MOP_FP2_SUB, S1, S1, S2);
      L_SUM + 24: i = mop2(MOP_FP2_MUL_XI, Y3, Y3);
      L_SUM + 25: i = mop2(MOP_FP2_X4, Y3, Y3);
      L_SUM + 26: i = mop2(MOP_FP2_X3, Y3, Y3);
      L_SUM + 27: i = mop3(MOP_FP2_MUL, X3, S4, Y3);
      L_SUM + 28: i = mop3(MOP_FP2_MUL, S2, S3, S1);
      L_SUM + 29: i = mop3(MOP_FP2_SUB, X3, S2, X3);
      L_SUM + 30: i = mop3(MOP_FP2_MUL, Y3, Y3, S0);
      L_SUM + 31: i = mop3(MOP_FP2_MUL, S1, S1, Z3);
      L_SUM + 32: i = mop3(MOP_FP2_ADD, Y3, S1, Y3);
      L_SUM + 33: i = mop3(MOP_FP2_MUL, S0, S0, S3);
      L_SUM + 34: i = mop3(MOP_FP2_MUL, Z3, Z3, S4);
      L_SUM + 35: i = mop3(MOP_FP2_ADD, Z3, Z3, S0);
      L_SUM + 36: i = done();

      // G1 HASH_TO_FIELD
      L_G1_HASH + 0: i = wait_lb((1 << HASH_G1_LB_WORDS) - 1);
      L_G1_HASH + 1: i = mop2(MOP_LOAD, reg_opnd(8), lb_opnd(0));
      L_G1_HASH + 2: i = mop2(MOP_LOAD, reg_opnd(9), lb_opnd(1));
      L_G1_HASH + 3: i = mop2(MOP_LOAD, reg_opnd(8 + MapRegs), lb_opnd(2));
      L_G1_HASH + 4: i = mop2(MOP_LOAD, reg_opnd(9 + MapRegs), lb_opnd(3));
      L_G1_HASH + 5: i = dual(mop3(MOP_MUL, reg_opnd(8), reg_opnd(8), K_R2_HI));
      L_G1_HASH + 6: i = dual(mop3(MOP_MUL, reg_opnd(9), reg_opnd(9), K_R2));
      L_G1_HASH + 7: i = dual(mop3(MOP_ADD, G1_U, reg_opnd(8), reg_opnd(9)));

      // SIMPLIFIED SWU OVER FP
      L_G1_SWU + 0:  i = dual(mop3(MOP_MUL, G1_TV1, G1_U, K_G1_Z));
      L_G1_SWU + 1:  i = dual(cond(mop3(MOP_MUL, G1_CAN, G1_U, K_RAW_ONE), COND_ODD, F_G1_SGN_U));
      L_G1_SWU + 2:  i = dual(mop3(MOP_MUL, G1_TV1, G1_TV1, G1_U));
      L_G1_SWU + 3:  i = dual(mop3(MOP_MUL_SD, G1_TV2, G1_TV1, K_ZERO));
      L_G1_SWU + 4:  i = dual(mop3(MOP_MUL, G1_YF, G1_TV1, G1_U));
      L_G1_SWU + 5:  i = dual(cond(mop3(MOP_ADD, G1_TV2, G1_TV2, G1_TV1), COND_ZERO, F_G1_EXC));
      L_G1_SWU + 6:  i = dual(mop3(MOP_ADD, G1_TV3, G1_TV2, K_ONE));
      L_G1_SWU + 7:  i = dual(mop2(MOP_NEG, G1_TV4, G1_TV2));
      L_G1_SWU + 8:  i = dual(mop3(MOP_MUL, G1_TV3, G1_TV3, K_G1_B));
      L_G1_SWU + 9:  i = dual(mop3(MOP_MUL, G1_YF, G1_YF, K_G1_C2));
      L_G1_SWU + 10: i = dual(sel(mop3(MOP_SEL, G1_TV4, K_G1_Z, G1_TV4), F_G1_EXC));
      L_G1_SWU + 11: i = dual(mop3(MOP_MUL, G1_TV4, G1_TV4, K_G1_A));
      L_G1_SWU + 12: i = dual(mop3(MOP_MUL_SD, G1_GX, G1_TV3, K_ZERO));
      L_G1_SWU + 13: i = dual(mop3(MOP_MUL, G1_XA, G1_TV1, G1_TV3));
      L_G1_SWU + 14: i = dual(mop3(MOP_MUL_SD, G1_GV, G1_TV4, K_ZERO));
      L_G1_SWU + 15: i = dual(mop3(MOP_MUL, G1_W, G1_GV, K_G1_A));
      L_G1_SWU + 16: i = dual(mop3(MOP_MUL, G1_GV, G1_GV, G1_TV4));
      L_G1_SWU + 17: i = dual(mop3(MOP_ADD, G1_GX, G1_GX, G1_W));
      L_G1_SWU + 18: i = dual(mop3(MOP_MUL, G1_W, G1_GV, K_G1_B));
      L_G1_SWU + 19: i = dual(mop3(MOP_MUL, G1_GX, G1_GX, G1_TV3));
      L_G1_SWU + 20: i = dual(mop3(MOP_MUL_SD, G1_T5, G1_GV, K_ZERO));
      L_G1_SWU + 21: i = dual(mop3(MOP_ADD, G1_GX, G1_GX, G1_W));

      // sqrt_ratio(GX, GV): table of b = u v^3
      L_G1_SWU + 22: i = dual(mop3(MOP_MUL, G1_UV, G1_GX, G1_GV));
      L_G1_SWU + 23: i = dual(mop3(MOP_MUL, G1_T1, G1_T5, G1_UV));
      L_G1_SWU + 24: i = dual(mop3(MOP_MUL_SD, G1_SQ, G1_T1, K_ZERO));
      L_G1_SWU + 25: i = dual(mop3(MOP_MUL, G1_T3, G1_T1, G1_SQ));
      L_G1_SWU + 26: i = dual(mop3(MOP_MUL, G1_T5, G1_T3, G1_SQ));
      L_G1_SWU + 27: i = dual(mop3(MOP_MUL, G1_T7, G1_T5, G1_SQ));

      // b^((p-3)/4) by sliding windows
      L_G1_SWU + 28: i = exp_init(EXP_SQRT_FP2);
      L_G1_SWU + 29: i = exp_step(L_G1_EXP);
      L_G1_SWU + 30: begin
        i = dual(offset(mop2(MOP_MOV, G1_ACC, G1_T1), OFS_NONE, OFS_DIGIT_FP, OFS_NONE));
      end
      L_G1_EXP + 0:  i = exp_step(L_G1_ROOT);
      L_G1_EXP + 1:  i = dual(loop(mop3(MOP_MUL_SD, G1_ACC, G1_ACC, K_ZERO), 1'b0, L_G1_EXP + 1));
      L_G1_EXP + 2: begin
        i = dual(offset(mop3(MOP_MUL, G1_ACC, G1_ACC, G1_T1), OFS_NONE, OFS_NONE, OFS_DIGIT_FP));
        i = then_jump(skip_zero(i), L_G1_EXP);
      end

      // The non-square y is y1 times tv1 u c2, so one product follows y1 on either branch.
      L_G1_ROOT + 0: i = dual(mop3(MOP_MUL, G1_ACC, G1_ACC, G1_UV));
      L_G1_ROOT + 1: i = dual(mop3(MOP_MUL_SD, G1_W, G1_ACC, K_ZERO));
      L_G1_ROOT + 2: i = dual(mop3(MOP_MUL, G1_YN, G1_ACC, G1_YF));
      L_G1_ROOT + 3: i = dual(mop3(MOP_MUL, G1_W, G1_W, G1_GV));
      L_G1_ROOT + 4: i = dual(cond(mop3(MOP_SUB, G1_W, G1_W, G1_GX), COND_ZERO, F_G1_QR));
      L_G1_ROOT + 5: i = dual(sel(mop3(MOP_SEL, G1_XN, G1_TV3, G1_XA), F_G1_QR));
      L_G1_ROOT + 6: i = dual(sel(mop3(MOP_SEL, G1_YM, G1_ACC, G1_YN), F_G1_QR));

      // sgn0 of the canonical y, applied during the isogeny
      L_G1_ROOT + 7: i = dual(cond(mop3(MOP_MUL, G1_CAN, G1_YM, K_RAW_ONE), COND_ODD, F_G1_SGN_Y));
      L_G1_ROOT + 8: i = dual(mop2(MOP_NEG, G1_YNEG, G1_YM));

      // 11-ISOGENY, homogeneous Horner steps on x = XN / XD
      // xd^1 terms
      L_G1_ISO + 0:  i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_TV4, g1_xden(9)));
      L_G1_ISO + 1:  i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_TV4, g1_yden(14)));
      L_G1_ISO + 2:  i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_TV4, g1_xnum(10)));
      L_G1_ISO + 3:  i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_TV4, g1_ynum(14)));
      L_G1_ISO + 4:  i = dual(mop3(MOP_MUL, G1_XNUM, G1_XN, g1_xnum(11)));
      L_G1_ISO + 5:  i = dual(mop3(MOP_MUL, G1_YNUM, G1_XN, g1_ynum(15)));
      L_G1_ISO + 6:  i = dual(mop3(MOP_MUL_SD, G1_POW, G1_TV4, K_ZERO));
      L_G1_ISO + 7:  i = dual(mop3(MOP_ADD, G1_XDEN, G1_XN, G1_XDEN_T));
      L_G1_ISO + 8:  i = dual(mop3(MOP_ADD, G1_YDEN, G1_XN, G1_YDEN_T));
      L_G1_ISO + 9:  i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 10: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^2 terms
      L_G1_ISO + 11: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 12: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 13: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 14: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 15: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(8)));
      L_G1_ISO + 16: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(13)));
      L_G1_ISO + 17: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(9)));
      L_G1_ISO + 18: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(13)));
      L_G1_ISO + 19: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 20: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 21: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 22: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 23: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^3 terms
      L_G1_ISO + 24: i = dual(flag_op(F_G1_E1, F_G1_SGN_U, F_G1_E1, TRUTH_XNOR));
      L_G1_ISO + 25: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 26: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 27: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 28: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 29: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(7)));
      L_G1_ISO + 30: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(12)));
      L_G1_ISO + 31: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(8)));
      L_G1_ISO + 32: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(12)));
      L_G1_ISO + 33: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 34: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 35: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 36: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 37: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^4 terms
      L_G1_ISO + 38: i = dual(sel(mop3(MOP_SEL, G1_YM, G1_YM, G1_YNEG), F_G1_E1));
      L_G1_ISO + 39: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 40: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 41: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 42: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 43: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(6)));
      L_G1_ISO + 44: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(11)));
      L_G1_ISO + 45: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(7)));
      L_G1_ISO + 46: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(11)));
      L_G1_ISO + 47: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 48: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 49: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 50: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 51: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^5 terms
      L_G1_ISO + 52: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 53: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 54: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 55: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 56: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(5)));
      L_G1_ISO + 57: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(10)));
      L_G1_ISO + 58: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(6)));
      L_G1_ISO + 59: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(10)));
      L_G1_ISO + 60: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 61: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 62: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 63: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 64: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^6 terms
      L_G1_ISO + 65: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 66: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 67: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 68: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 69: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(4)));
      L_G1_ISO + 70: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(9)));
      L_G1_ISO + 71: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(5)));
      L_G1_ISO + 72: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(9)));
      L_G1_ISO + 73: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 74: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 75: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 76: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 77: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^7 terms
      L_G1_ISO + 78: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 79: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 80: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 81: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 82: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(3)));
      L_G1_ISO + 83: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(8)));
      L_G1_ISO + 84: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(4)));
      L_G1_ISO + 85: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(8)));
      L_G1_ISO + 86: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 87: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 88: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 89: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 90: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^8 terms
      L_G1_ISO + 91:  i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 92:  i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 93:  i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 94:  i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 95:  i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(2)));
      L_G1_ISO + 96:  i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(7)));
      L_G1_ISO + 97:  i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(3)));
      L_G1_ISO + 98:  i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(7)));
      L_G1_ISO + 99:  i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 100: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 101: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 102: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 103: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^9 terms
      L_G1_ISO + 104: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 105: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 106: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 107: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 108: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(1)));
      L_G1_ISO + 109: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(6)));
      L_G1_ISO + 110: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(2)));
      L_G1_ISO + 111: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(6)));
      L_G1_ISO + 112: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 113: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 114: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 115: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 116: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^10 terms
      L_G1_ISO + 117: i = dual(mop3(MOP_MUL, G1_XDEN, G1_XDEN, G1_XN));
      L_G1_ISO + 118: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 119: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 120: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 121: i = dual(mop3(MOP_MUL, G1_XDEN_T, G1_POW, g1_xden(0)));
      L_G1_ISO + 122: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(5)));
      L_G1_ISO + 123: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(1)));
      L_G1_ISO + 124: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(5)));
      L_G1_ISO + 125: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 126: i = dual(mop3(MOP_ADD, G1_XDEN, G1_XDEN, G1_XDEN_T));
      L_G1_ISO + 127: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 128: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 129: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^11 terms
      L_G1_ISO + 130: i = dual(mop3(MOP_MUL, G1_XDZ, G1_XDEN, G1_TV4));
      L_G1_ISO + 131: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 132: i = dual(mop3(MOP_MUL, G1_XNUM, G1_XNUM, G1_XN));
      L_G1_ISO + 133: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 134: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(4)));
      L_G1_ISO + 135: i = dual(mop3(MOP_MUL, G1_XNUM_T, G1_POW, g1_xnum(0)));
      L_G1_ISO + 136: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(4)));
      L_G1_ISO + 137: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 138: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 139: i = dual(mop3(MOP_ADD, G1_XNUM, G1_XNUM, G1_XNUM_T));
      L_G1_ISO + 140: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^12 terms
      L_G1_ISO + 141: i = dual(mop3(MOP_MUL, G1_YW, G1_YM, G1_XDZ));
      L_G1_ISO + 142: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 143: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 144: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(3)));
      L_G1_ISO + 145: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(3)));
      L_G1_ISO + 146: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 147: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 148: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^13 terms
      L_G1_ISO + 149: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 150: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 151: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(2)));
      L_G1_ISO + 152: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(2)));
      L_G1_ISO + 153: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 154: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 155: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^14 terms
      L_G1_ISO + 156: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 157: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 158: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(1)));
      L_G1_ISO + 159: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(1)));
      L_G1_ISO + 160: i = dual(mop3(MOP_MUL, G1_POW, G1_POW, G1_TV4));
      L_G1_ISO + 161: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 162: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // xd^15 terms
      L_G1_ISO + 163: i = dual(mop3(MOP_MUL, G1_YDEN, G1_YDEN, G1_XN));
      L_G1_ISO + 164: i = dual(mop3(MOP_MUL, G1_YNUM, G1_YNUM, G1_XN));
      L_G1_ISO + 165: i = dual(mop3(MOP_MUL, G1_YDEN_T, G1_POW, g1_yden(0)));
      L_G1_ISO + 166: i = dual(mop3(MOP_MUL, G1_YNUM_T, G1_POW, g1_ynum(0)));
      L_G1_ISO + 167: i = dual(mop3(MOP_ADD, G1_YDEN, G1_YDEN, G1_YDEN_T));
      L_G1_ISO + 168: i = dual(mop3(MOP_ADD, G1_YNUM, G1_YNUM, G1_YNUM_T));

      // (X : Y : Z) = (xnum yden : y ynum xden xd : xden xd yden)
      L_G1_OUT + 0: i = dual(mop3(MOP_MUL, G1_X, G1_XNUM, G1_YDEN));
      L_G1_OUT + 1: i = dual(cond(mop3(MOP_MUL, G1_Z, G1_XDZ, G1_YDEN), COND_ZERO, F_G1_INF));
      L_G1_OUT + 2: i = dual(mop3(MOP_MUL, G1_Y, G1_YNUM, G1_YW));

      // kernel point to (0 : 1 : 0)
      L_G1_OUT + 3: i = dual(sel(mop3(MOP_SEL, G1_X, K_ZERO, G1_X), F_G1_INF));
      L_G1_OUT + 4: i = dual(sel(mop3(MOP_SEL, G1_Y, K_ONE, G1_Y), F_G1_INF));
      L_G1_OUT + 5: i = done();

      default: i = fail(ST_INVALID);
    endcase
    return i;
  endfunction

  function automatic hbv_seq_rom_t map_rom_table();
    hbv_seq_rom_t words;
    for (int unsigned a = 0; a < ROM_WORDS; a++) words[a] = map_rom(PC_W'(a));
    return words;
  endfunction

  localparam hbv_seq_word_t MapRom[ROM_WORDS] = map_rom_table();

  // SEQUENCER
  logic [      PC_W-1:0] start_pc;
  logic [      PC_W-1:0] rom_addr;
  logic [EXP_ADDR_W-1:0] exp_addr;

  assign start_pc = (start_i.routine == RT_MAP_G1) ? PC_W'(L_G1_HASH) : PC_W'(L_HASH);

  // The map routine makes no calls, so the sequencer has no return stack.
  hbv_seq_core #(
      .Cfg           (Cfg),
      .start_t       (start_t),
      .push_t        (push_t),
      .StackDepth    (0),
      .DualRegOffset (MapRegs),
      .DualFlagOffset(MapFlags)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_i      (start_i),
      .start_pc_i   (start_pc),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .idle_o       (idle_o),
      .rom_addr_o   (rom_addr),
      .rom_data_i   (hbv_seq_instr_t'(MapRom[rom_addr])),
      .exp_addr_o   (exp_addr),
      .exp_entry_i  (hbv_exp_rom(exp_addr)),
      .mop_valid_o  (mop_valid_o),
      .mop_o        (mop_o),
      .mop_space_i  (mop_space_i),
      .flags_i      (flags_i),
      .flag_busy_i  (flag_busy_i),
      .lb_valid_i   (lb_valid_i),
      .page_map_i   (page_map_i),
      .scalar_valid_i(1'b0),
      .scalar_i      ('0)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The simulator's table is compared with run-time calls of the microcode function.
  initial begin
    for (int unsigned a = 0; a < ROM_WORDS; a++) begin
      a_table_word : assert (MapRom[a] == hbv_seq_word_t'(map_rom(PC_W'(a))));
    end
  end

  a_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> start_i.routine inside {RT_HASH_MAP, RT_MAP_G1});

  // A dual instruction keeps every register operand of the first map below the second map's.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dual_in_map(hbv_seq_instr_t instr);
    hbv_opnd_t operands[3];
    hbv_seq_ofs_e offsets[3];
    logic fp2;
    operands = '{instr.mop.dst, instr.mop.src_a, instr.mop.src_b};
    offsets = '{instr.ofs_dst, instr.ofs_a, instr.ofs_b};
    fp2 = hbv_mop_slots(instr.mop.op) != 2'd1;
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned last;
      last = 32'(operands[k].index) + 32'(fp2);
      if (offsets[k] == OFS_DIGIT_FP) last += 6;
      if (offsets[k] == OFS_DIGIT_FP2) last += 12;
      if (operands[k].space == SPACE_REG && last >= MapRegs) return 1'b0;
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    for (int unsigned a = 0; a < ROM_WORDS; a++) begin
      if (map_rom(PC_W'(a)).dual) begin
        a_dual_in_map : assert (dual_in_map(map_rom(PC_W'(a))));
      end
    end
  end
`endif

endmodule

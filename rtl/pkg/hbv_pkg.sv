// Configuration, encodings and unit interface types shared by every Hodder-BLS unit.
package hbv_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_contexts;  // jobs in flight, at most MAX_CONTEXTS
    int unsigned num_pairs;     // pairs of one multi-pairing
    logic        has_pairing;
    logic        has_g1;
  } hbv_cfg_t;

  localparam hbv_cfg_t HBV_CFG_DEFAULT = '{
      num_contexts: 16,
      num_pairs: 128,
      has_pairing: 1'b1,
      has_g1: 1'b1
  };

  localparam hbv_cfg_t HBV_CFG_NO_PAIRING = '{
      num_contexts: 16,
      num_pairs: 128,
      has_pairing: 1'b0,
      has_g1: 1'b1
  };

  localparam hbv_cfg_t HBV_CFG_NO_G1 = '{
      num_contexts: 16,
      num_pairs: 128,
      has_pairing: 1'b1,
      has_g1: 1'b0
  };

  localparam hbv_cfg_t HBV_CFG_LAYOUT = '{
      num_contexts: 4,
      num_pairs: 128,
      has_pairing: 1'b1,
      has_g1: 1'b1
  };

  // Batch verification needs both the pairing and the G1 unit, and only such a build has the DRBG.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hbv_has_batch(hbv_cfg_t cfg);
    return cfg.has_pairing && cfg.has_g1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // VERSION
  localparam int unsigned VERSION_MAJOR = 1;
  localparam int unsigned VERSION_MINOR = 2;

  // SIZES
  localparam int unsigned MAX_CONTEXTS = 16;
  localparam int unsigned CTX_W = 4;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned NUM_REGS = 64;
  localparam int unsigned REG_W = 6;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned NUM_CONSTS = 192;
  localparam int unsigned CONST_W = 8;
  localparam int unsigned CONST_LOADED_BASE = 64;  // entries 64..191 are host loaded
  localparam int unsigned CONST_LOADED = NUM_CONSTS - CONST_LOADED_BASE;
  localparam int unsigned LB_SLOTS = 16;
  localparam int unsigned LB_SLOT_W = 4;
  localparam int unsigned NUM_FLAGS = 8;
  localparam int unsigned FLAG_W = 3;
  localparam int unsigned PAIR_WORDS = 12;  // T 6, Q 4, P 2
  localparam int unsigned PAIR_WORD_W = 4;
  localparam int unsigned PRIVATE_PAIRS = 2;
  localparam int unsigned POOL_PAIRS = 128;
  localparam int unsigned POOL_PAGES = 16;
  localparam int unsigned PAGE_PAIRS = 8;
  localparam int unsigned PAIR_SLOTS = MAX_CONTEXTS * PRIVATE_PAIRS + POOL_PAIRS;
  localparam int unsigned PAIR_SLOT_W = 8;
  localparam int unsigned PAGE_W = 4;
  localparam int unsigned PAGE_COUNT_W = 5;  // pages held by one job, 0..16
  localparam int unsigned OPND_INDEX_W = 12;
  localparam int unsigned MOP_QUEUE_DEPTH = 8;

  localparam int unsigned TAG_W = 8;
  localparam int unsigned RING_ENTRIES = 256;
  localparam int unsigned RING_IDX_W = 8;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned MSG_MAX_BYTES = 4096;
  localparam int unsigned MSG_LEN_W = 16;
  localparam int unsigned COUNT_W = 8;  // n of a descriptor, 1..128
  localparam int unsigned DST_SLOTS = 8;
  localparam int unsigned DST_SLOT_W = 3;
  localparam int unsigned DST_MAX_BYTES = 255;

  // AXI
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_READS = 8;
  localparam int unsigned AXI_MAX_WRITES = 4;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // FIELD
  localparam int unsigned FP_W = 384;
  localparam int unsigned FP_BITS = 381;
  localparam int unsigned FP_BYTES = 48;
  typedef logic [FP_W-1:0] fp_t;

  localparam fp_t P = 384'h1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab;
  localparam fp_t MONT_ONE = 384'h15f65ec3fa80e4935c071a97a256ec6d77ce5853705257455f48985753c758baebf4000bc40c0002760900000002fffd;
  localparam fp_t MONT_R2 = 384'h11988fe592cae3aa9a793e85b519952d67eb88a9939d83c08de5476c4c95b6d50a76e6a609d104f1f4df1f341c341746;
  localparam fp_t P_NEG_INV = 384'hceb06106feaafc9468b316fee268cf5819ecca0e8eb2db4c16ef2ef0c8e30b48286adb92d9d113e889f3fffcfffcfffd;
  localparam fp_t HALF_P = 384'h0d0088f51cbff34d258dd3db21a5d66bb23ba5c279c2895fb39869507b587b120f55ffff58a9ffffdcff7fffffffd555;

  // LATENCIES
  localparam int unsigned XPORT_RD_ADDR = 1;  // issue to the read address at the macros
  localparam int unsigned XPORT_RD_DATA = 1;  // operand mux to the lane input
  localparam int unsigned ORF_RD_LAT = XPORT_RD_ADDR + 1 + XPORT_RD_DATA;  // issue to operands at the lane input
  localparam int unsigned MUL_LAT = 24;  // multiply lane input to write-back
  localparam int unsigned LIN_LAT = 4;  // linear lane input to write-back
  localparam int unsigned XPORT_WR = 1;  // lane output to the macro write and the scheduler
  localparam int unsigned ORF_FWD = 1 + XPORT_WR;  // bank writes after a read that its lane request still takes
  localparam int unsigned MUL_WB_LAT = ORF_RD_LAT + MUL_LAT + XPORT_WR;  // issue to bank write
  localparam int unsigned LIN_WB_LAT = ORF_RD_LAT + LIN_LAT + XPORT_WR;  // issue to bank or pair-store write

  // OPERAND STORE READ PORTS OF ONE LANE
  localparam int unsigned ORF_PORT_CONST = NUM_BANKS;  // banks take ports 0..NUM_BANKS-1
  localparam int unsigned ORF_PORT_LB = NUM_BANKS + 1;
  localparam int unsigned ORF_PORT_PAIR = NUM_BANKS + 2;
  localparam int unsigned ORF_PORTS = NUM_BANKS + 3;
  localparam int unsigned ORF_PORT_W = 3;

  // FIXED CONSTANT TABLE (Montgomery form unless marked raw)
  localparam logic [CONST_W-1:0] C_ZERO = 8'd0;
  localparam logic [CONST_W-1:0] C_MONT_ONE = 8'd1;
  localparam logic [CONST_W-1:0] C_R2 = 8'd2;  // raw R^2 mod p
  localparam logic [CONST_W-1:0] C_R2_2P256 = 8'd3;  // raw 2^256 R^2 mod p
  localparam logic [CONST_W-1:0] C_RAW_ONE = 8'd4;  // raw 1, leaves Montgomery form
  localparam logic [CONST_W-1:0] C_B_G1 = 8'd5;  // 4
  localparam logic [CONST_W-1:0] C_B3_G1 = 8'd6;  // 12
  localparam logic [CONST_W-1:0] C_B_G2 = 8'd8;  // Fp2 pair 4(1+i)
  localparam logic [CONST_W-1:0] C_B3_G2 = 8'd10;  // Fp2 pair 12(1+i)
  localparam logic [CONST_W-1:0] C_PSI_X = 8'd12;  // Fp2 pair
  localparam logic [CONST_W-1:0] C_PSI_Y = 8'd14;  // Fp2 pair
  localparam logic [CONST_W-1:0] C_PSI2_X = 8'd16;  // Fp
  localparam logic [CONST_W-1:0] C_PSI2_Y = 8'd17;  // Fp
  localparam logic [CONST_W-1:0] C_BETA = 8'd18;  // cube root of unity in Fp
  localparam logic [CONST_W-1:0] C_G1_X = 8'd20;
  localparam logic [CONST_W-1:0] C_G1_Y = 8'd21;
  localparam logic [CONST_W-1:0] C_FROB = 8'd32;  // Fp12 Frobenius coefficients, 32..63

  // LOADED CONSTANT TABLE (host writes Montgomery form)
  localparam logic [CONST_W-1:0] C_SWU_A = 8'd64;  // Fp2 pair A'
  localparam logic [CONST_W-1:0] C_SWU_B = 8'd66;  // Fp2 pair B'
  localparam logic [CONST_W-1:0] C_SWU_Z = 8'd68;  // Fp2 pair Z
  localparam logic [CONST_W-1:0] C_ISO_XNUM = 8'd70;  // 4 Fp2, k_(1,0..3)
  localparam logic [CONST_W-1:0] C_ISO_XDEN = 8'd78;  // 2 Fp2, k_(2,0..1), monic
  localparam logic [CONST_W-1:0] C_ISO_YNUM = 8'd82;  // 4 Fp2, k_(3,0..3)
  localparam logic [CONST_W-1:0] C_ISO_YDEN = 8'd90;  // 3 Fp2, k_(4,0..2), monic
  localparam logic [CONST_W-1:0] C_SQRT_C = 8'd96;  // Z-derived sqrt_ratio constants, 96..111

  // G1 part of the loaded table, Fp values, leading ones of the denominators implied
  localparam logic [CONST_W-1:0] C_G1_SWU_A = 8'd128;
  localparam logic [CONST_W-1:0] C_G1_SWU_B = 8'd129;
  localparam logic [CONST_W-1:0] C_G1_SWU_Z = 8'd130;
  localparam logic [CONST_W-1:0] C_G1_SQRT_C2 = 8'd131;  // sqrt(-Z)
  localparam logic [CONST_W-1:0] C_G1_ISO_XNUM = 8'd132;  // k_(1,0..11)
  localparam logic [CONST_W-1:0] C_G1_ISO_XDEN = 8'd144;  // k_(2,0..9), monic degree 10
  localparam logic [CONST_W-1:0] C_G1_ISO_YNUM = 8'd154;  // k_(3,0..15)
  localparam logic [CONST_W-1:0] C_G1_ISO_YDEN = 8'd170;  // k_(4,0..14), monic degree 15

  // Parts of the loaded table: a job that uses a part needs every entry of it written.
  localparam int unsigned CONST_G2_FIRST = 64;
  localparam int unsigned CONST_G2_LAST = 99;
  localparam int unsigned CONST_G1_FIRST = 128;
  localparam int unsigned CONST_G1_LAST = 184;
  localparam int unsigned CONST_PARTS = 2;  // bits of the part-complete record
  localparam int unsigned CONST_PART_G2 = 0;
  localparam int unsigned CONST_PART_G1 = 1;

  // STATUS
  typedef enum logic [3:0] {
    ST_OK              = 4'd0,
    ST_INVALID         = 4'd1,
    ST_BAD_FLAGS       = 4'd2,
    ST_X_OUT_OF_RANGE  = 4'd3,
    ST_NOT_ON_CURVE    = 4'd4,
    ST_NOT_IN_SUBGROUP = 4'd5,
    ST_INFINITY        = 4'd6,
    ST_BAD_LENGTH      = 4'd7,
    ST_BAD_DST         = 4'd8,
    ST_BUS_ERROR       = 4'd9,
    ST_ABORTED         = 4'd10,
    ST_NO_CONSTANTS    = 4'd11,
    ST_NO_SEED         = 4'd12
  } hbv_status_e;

  // DESCRIPTOR OPCODES AND KEY FORMATS
  typedef enum logic [7:0] {
    OPC_HASH_G2     = 8'h01,
    OPC_VERIFY_FAST = 8'h02,
    OPC_VERIFY_AGG  = 8'h03,
    OPC_CHECK_G1    = 8'h04,
    OPC_CHECK_G2    = 8'h05,
    OPC_HASH_G1     = 8'h06,
    OPC_VERIFY_BATCH = 8'h07
  } hbv_opcode_e;

  localparam logic [7:0] KFMT_COMPRESSED = 8'd0;
  localparam logic [7:0] KFMT_AFFINE_TRUSTED = 8'd1;

  // Little-endian in memory, byte 0 in bits [7:0].
  typedef struct packed {
    logic [191:0]            reserved;
    logic [AXI_ADDR_W-1:0]   out_addr;
    logic [AXI_ADDR_W-1:0]   sig_addr;
    logic [AXI_ADDR_W-1:0]   key_addr;  // key, key table or pair records
    logic [AXI_ADDR_W-1:0]   msg_addr;
    logic [MSG_LEN_W-1:0]    msg_len;
    logic [15:0]             count;
    logic [7:0]              dst_slot;
    logic [7:0]              kfmt;
    logic [TAG_W-1:0]        tag;
    logic [7:0]              opcode;
  } hbv_desc_t;

  typedef struct packed {
    logic [87:0]           reserved_hi;
    logic [RING_IDX_W-1:0] ring_index;  // submission ring entry of the job
    logic [15:0]           reserved_lo;
    logic [7:0]            status;
    logic [TAG_W-1:0]      tag;
  } hbv_cpl_t;

  // VERIFY_AGG pair record, 32 bytes
  typedef struct packed {
    logic [111:0]          reserved;
    logic [MSG_LEN_W-1:0]  msg_len;
    logic [AXI_ADDR_W-1:0] msg_addr;
    logic [AXI_ADDR_W-1:0] key_addr;
  } hbv_pair_rec_t;

  // VERIFY_BATCH record, 32 bytes: the pair record with the signature pointer in bytes 24..31
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] sig_addr;
    logic [47:0]           reserved;
    logic [MSG_LEN_W-1:0]  msg_len;
    logic [AXI_ADDR_W-1:0] msg_addr;
    logic [AXI_ADDR_W-1:0] key_addr;
  } hbv_batch_rec_t;

  // OPERANDS
  typedef enum logic [2:0] {
    SPACE_REG   = 3'd0,  // index[5:0]
    SPACE_CONST = 3'd1,  // index[7:0]
    SPACE_LB    = 3'd2,  // index[3:0] load-buffer slot
    SPACE_PAIR  = 3'd3,  // index {pair slot[7:0], word[3:0]}
    SPACE_OUT   = 3'd4   // index[3:0] result word, destinations only
  } hbv_space_e;

  typedef struct packed {
    hbv_space_e              space;
    logic [OPND_INDEX_W-1:0] index;
  } hbv_opnd_t;

  // FLAG CONDITIONS
  typedef enum logic [2:0] {
    COND_NONE = 3'd0,
    COND_ZERO = 3'd1,  // result is zero (Fp2: both halves)
    COND_ODD  = 3'd2,  // result is odd, canonical only after a product by raw one
    COND_HIGH = 3'd3,  // result above (p-1)/2, same caveat
    COND_EQ   = 3'd4,  // linear lane, a equals b (Fp2: both halves)
    COND_SIGN = 3'd5,  // LOAD, sign side bit
    COND_INF  = 3'd6   // LOAD, infinity side bit
  } hbv_cond_e;

  // MACRO-OPERATIONS
  typedef enum logic [5:0] {
    // multiply lane
    MOP_MUL        = 6'h00,  // d = a b
    MOP_MUL_SD     = 6'h01,  // d = (a+b)(a-b)
    MOP_MUL_DBL    = 6'h02,  // d = 2 a b
    MOP_FP2_MUL    = 6'h03,  // three slots
    MOP_FP2_SQR    = 6'h04,  // two slots
    MOP_FP2_MUL_FP = 6'h05,  // d = (a0 b, a1 b)
    // linear lane, Fp
    MOP_ADD        = 6'h10,
    MOP_SUB        = 6'h11,
    MOP_NEG        = 6'h12,
    MOP_X2         = 6'h13,
    MOP_X3         = 6'h14,
    MOP_X4         = 6'h15,
    MOP_X8         = 6'h16,
    MOP_SEL        = 6'h17,  // d = flag_a ? a : b
    MOP_MOV        = 6'h18,
    MOP_LOAD       = 6'h19,  // d reg from a in LB or PAIR space
    MOP_STORE      = 6'h1a,  // d in PAIR or OUT space from reg a
    MOP_FLAG       = 6'h1b,  // flag_dst = truth[{flag_a, flag_b}]
    // linear lane, Fp2 (two slots)
    MOP_FP2_ADD    = 6'h20,
    MOP_FP2_SUB    = 6'h21,
    MOP_FP2_NEG    = 6'h22,
    MOP_FP2_X2     = 6'h23,
    MOP_FP2_X3     = 6'h24,
    MOP_FP2_X4     = 6'h25,
    MOP_FP2_X8     = 6'h26,
    MOP_FP2_SEL    = 6'h27,
    MOP_FP2_MOV    = 6'h28,
    MOP_FP2_CONJ   = 6'h29,  // (a0, -a1)
    MOP_FP2_MUL_XI = 6'h2a,  // a (1+i) = (a0-a1, a0+a1)
    MOP_FP2_LOAD   = 6'h2b,  // two consecutive source words
    MOP_FP2_STORE  = 6'h2c,  // two consecutive destination words
    // Legendre lane
    MOP_LEGENDRE   = 6'h30,  // a non-residue a fails the job with NOT_ON_CURVE
    // barriers
    MOP_DONE       = 6'h38,
    MOP_FAIL       = 6'h39
  } hbv_mop_e;

  typedef struct packed {
    hbv_mop_e          op;
    hbv_opnd_t         dst;
    hbv_opnd_t         src_a;
    hbv_opnd_t         src_b;
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
    logic [FLAG_W-1:0] flag_a;
    logic [FLAG_W-1:0] flag_b;
    logic [3:0]        truth;
    hbv_status_e       status;  // FAIL only
  } hbv_mop_t;

  typedef enum logic [1:0] {
    LANE_MUL  = 2'd0,
    LANE_LIN  = 2'd1,
    LANE_LEG  = 2'd2,
    LANE_NONE = 2'd3
  } hbv_lane_e;

  function automatic hbv_lane_e hbv_mop_lane(hbv_mop_e op);
    case (op)
      MOP_MUL, MOP_MUL_SD, MOP_MUL_DBL, MOP_FP2_MUL, MOP_FP2_SQR, MOP_FP2_MUL_FP: return LANE_MUL;
      MOP_LEGENDRE: return LANE_LEG;
      MOP_DONE, MOP_FAIL: return LANE_NONE;
      default: return LANE_LIN;
    endcase
  endfunction

  function automatic logic [1:0] hbv_mop_slots(hbv_mop_e op);
    case (op)
      MOP_FP2_MUL: return 2'd3;
      MOP_FP2_SQR, MOP_FP2_MUL_FP, MOP_FP2_ADD, MOP_FP2_SUB, MOP_FP2_NEG, MOP_FP2_X2, MOP_FP2_X3,
      MOP_FP2_X4, MOP_FP2_X8, MOP_FP2_SEL, MOP_FP2_MOV, MOP_FP2_CONJ, MOP_FP2_MUL_XI,
      MOP_FP2_LOAD, MOP_FP2_STORE:
      return 2'd2;
      default: return 2'd1;
    endcase
  endfunction

  // Two sources of one slot that share a read port take two cycles to read.
  function automatic logic hbv_src_conflict(hbv_opnd_t a, hbv_opnd_t b);
    if (a.space != b.space) return 1'b0;
    if (a.space == SPACE_REG) return a.index[BANK_W-1:0] == b.index[BANK_W-1:0];
    return 1'b1;
  endfunction

  // ONE LANE SLOT
  typedef enum logic [2:0] {
    MUL_AB        = 3'd0,  // a b
    MUL_SD        = 3'd1,  // (a+b)(a-b)
    MUL_DBL       = 3'd2,  // 2 a b
    MUL_FP2_LO    = 3'd3,  // a0 b0, held, no write
    MUL_FP2_HI    = 3'd4,  // a1 b1, writes a0 b0 - a1 b1
    MUL_FP2_CROSS = 3'd5   // held operands, writes (a0+a1)(b0+b1) - a0 b0 - a1 b1
  } hbv_mul_op_e;

  typedef enum logic [3:0] {
    LIN_ADD   = 4'd0,
    LIN_SUB   = 4'd1,
    LIN_NEG   = 4'd2,
    LIN_X2    = 4'd3,
    LIN_X3    = 4'd4,
    LIN_X4    = 4'd5,
    LIN_X8    = 4'd6,
    LIN_SEL   = 4'd7,
    LIN_MOV   = 4'd8,
    LIN_LOAD  = 4'd9,
    LIN_STORE = 4'd10,
    LIN_FLAG  = 4'd11
  } hbv_lin_op_e;

  function automatic logic hbv_lin_uses_b(hbv_lin_op_e op);
    return op inside {LIN_ADD, LIN_SUB, LIN_SEL};
  endfunction

  function automatic logic hbv_mul_uses_ab(hbv_mul_op_e op);
    return op != MUL_FP2_CROSS;
  endfunction

  // scheduler to operand store, operands by address
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    hbv_mul_op_e       op;
    logic              wr;
    logic [REG_W-1:0]  dst;
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
    hbv_opnd_t         src_a;  // REG or CONST
    hbv_opnd_t         src_b;
  } hbv_mul_issue_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [GEN_W-1:0]  gen;
    hbv_lin_op_e       op;
    hbv_opnd_t         dst;  // REG, or PAIR and OUT for STORE
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
    logic              flag_and;  // second slot of an Fp2 op, AND with the first slot's condition
    logic              sel;  // SEL selector value, or flag a of FLAG
    logic              sel_b;  // flag b of FLAG
    logic [3:0]        truth;
    hbv_opnd_t         src_a;  // REG, CONST, LB or PAIR
    hbv_opnd_t         src_b;
  } hbv_lin_issue_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    hbv_opnd_t        src_a;
  } hbv_leg_issue_t;

  // operand store to lanes, operands by value
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    hbv_mul_op_e       op;
    logic              wr;
    logic [REG_W-1:0]  dst;
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
    fp_t               a;
    fp_t               b;
  } hbv_mul_req_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [GEN_W-1:0]  gen;
    hbv_lin_op_e       op;
    hbv_opnd_t         dst;
    hbv_cond_e         cond;
    logic [FLAG_W-1:0] flag_dst;
    logic              flag_and;
    logic              sel;
    logic              sel_b;
    logic [3:0]        truth;
    logic              side_sign;  // LOAD from the load buffer
    logic              side_inf;
    fp_t               a;
    fp_t               b;
  } hbv_lin_req_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    fp_t              a;
  } hbv_leg_req_t;

  // lanes to operand store and scheduler
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic              wr;  // register written
    logic [REG_W-1:0]  dst;
    fp_t               data;
    logic              flag_wr;
    logic [FLAG_W-1:0] flag_dst;
    logic              flag_value;
  } hbv_wb_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    hbv_opnd_t        dst;  // PAIR or OUT
    fp_t              data;
  } hbv_store_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic             residue;  // zero counts as a residue
  } hbv_leg_rsp_t;

  // LOAD BUFFER AND CONSTANT WRITES
  localparam int unsigned LB_PRODUCERS = 2;
  localparam int unsigned LB_PRODUCER_PARSE = 0;  // index of each producer port
  localparam int unsigned LB_PRODUCER_XMD = 1;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [GEN_W-1:0]     gen;
    logic [LB_SLOT_W-1:0] slot;
    logic                 side_sign;
    logic                 side_inf;
    fp_t                  data;
  } hbv_lb_wr_t;

  typedef struct packed {
    logic [CONST_W-1:0] index;  // CONST_LOADED_BASE and above
    fp_t                data;
  } hbv_const_wr_t;

  // MICROCODE UNITS AND JOB TABLE
  typedef enum logic [4:0] {
    RT_HASH_MAP      = 5'd0,   // map: hash_to_field, two SWU maps, isogeny, sum
    RT_G2_CLEAR_OUT  = 5'd1,   // g2: cofactor clearing, affine, STORE out
    RT_G2_SCREEN     = 5'd2,   // g2: squareness screen of the signature
    RT_G2_DECOMP     = 5'd3,   // g2: signature decompression
    RT_G2_SUBGROUP   = 5'd4,   // g2: signature subgroup check
    RT_G1_SCREEN     = 5'd5,
    RT_G1_DECOMP     = 5'd6,
    RT_G1_SUBGROUP   = 5'd7,
    RT_G1_AGGREGATE  = 5'd8,
    RT_G1_AFFINE     = 5'd9,
    RT_PAIR_MILLER   = 5'd10,
    RT_PAIR_FINAL    = 5'd11,
    RT_G2_CLEAR_PAIR = 5'd12,  // g2: cofactor clearing, affine, STORE as Q of the pair
    RT_G1_PAIR_KEY   = 5'd13,  // g1: one key checked, STORE as P of the pair
    RT_G2_SIG_PAIR   = 5'd14,  // g2: signature subgroup check, STORE Q and P = -g1 of the pair
    RT_MAP_G1        = 5'd15,  // map: hash_to_field, two SWU maps over Fp, 11-isogeny
    RT_G1_HASH_OUT   = 5'd16,  // g1: sum of the images, cofactor clearing, affine, STORE out
    RT_G2_SCREEN_N   = 5'd17,  // g2: squareness screen of count signatures, one per batch record
    RT_G2_BATCH_CHECK = 5'd18, // g2: decompress, subgroup check, STORE affine sigma as Q of the pair
    RT_G2_BATCH_INIT = 5'd19,  // g2: signature sum (0 : 1 : 0) into the T words of pair 0
    RT_G2_BATCH_SIG  = 5'd20,  // g2: [r] sigma from Q of the pair, added into the sum of pair 0
    RT_G2_BATCH_SUM  = 5'd21,  // g2: sum in affine form as Q of pair 0 with P = -g1, INVALID at infinity
    RT_G1_BATCH_KEY  = 5'd22   // g1: [r] pk from P of the pair, affine, STORE P, INFINITY at infinity
  } hbv_routine_e;

  // Hand-off of a HASH_G1 context from the map unit to the G1 unit: the two isogeny images in
  // homogeneous projective coordinates on E1, (X : Y : Z) in registers n, n + 1 and n + 2, the
  // identity as (0 : 1 : 0).
  localparam int unsigned HASH_G1_IMAGE0 = 0;
  localparam int unsigned HASH_G1_IMAGE1 = 24;
  localparam int unsigned HASH_G1_LB_WORDS = 4;  // load-buffer slots 0..3 hold the expansion
  localparam int unsigned HASH_G2_LB_WORDS = 8;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [GEN_W-1:0]       gen;
    hbv_routine_e           routine;
    logic [COUNT_W-1:0]     count;  // keys or pairs, 1..128
    logic                   kfmt_affine;
    logic [PAIR_SLOT_W-1:0] pair;  // logical pair number of a STORE to the pair store
  } hbv_start_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    hbv_mop_t         mop;
  } hbv_mop_push_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             fail;
    hbv_status_e      status;
  } hbv_barrier_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    hbv_status_e      status;
  } hbv_fail_t;

  // SCALARS OF BATCH VERIFICATION
  // One request per batch record. The DRBG answers every request exactly once, in arrival
  // order: a scalar into the scalar registers of the G1 and G2 sequencers, or a failure to the
  // job table while it is not instantiated. A flushed context's request is withdrawn and a
  // result for it is dropped.
  localparam int unsigned SCALAR_W = 64;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
  } hbv_scalar_req_t;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [GEN_W-1:0]    gen;
    logic                fail;    // DRBG not instantiated, the job ends NO_SEED
    logic [SCALAR_W-1:0] scalar;  // leftmost 64 bits of the generate call, bit 63 set
  } hbv_scalar_rsp_t;

  // DRBG
  // Hash_DRBG over SHA-256. Byte k of a seed string is byte k mod 4 of seed word k / 4, and the
  // vectors below hold the first byte of the string in their top bits.
  localparam int unsigned DRBG_SEED_WORDS = 12;  // entropy input 0..7, nonce 8..11
  localparam int unsigned DRBG_ENTROPY_WORDS = 8;
  localparam int unsigned DRBG_SEEDLEN = 440;

  typedef enum logic [1:0] {
    DRBG_OP_NONE          = 2'd0,
    DRBG_OP_INSTANTIATE   = 2'd1,
    DRBG_OP_RESEED        = 2'd2,
    DRBG_OP_UNINSTANTIATE = 2'd3
  } hbv_drbg_op_e;

  typedef struct packed {
    hbv_drbg_op_e op;
    logic [255:0] entropy;
    logic [127:0] nonce;  // INSTANTIATE only
  } hbv_drbg_cmd_t;

  typedef struct packed {
    logic instantiated;
    logic busy;             // a command is running or waits for the current generate call
    logic reseed_required;  // the reseed counter passed the interval
    logic selftest_failed;  // sticky until an INSTANTIATE passes its known-answer test
  } hbv_drbg_status_t;

  typedef enum logic [1:0] {
    DRBG_EVENT_RESEED_REQUIRED = 2'd0,
    DRBG_EVENT_SELFTEST_FAILED = 2'd1
  } hbv_drbg_event_e;

  // HOST MEMORY CLIENTS
  typedef enum logic [1:0] {
    CLIENT_RING  = 2'd0,  // descriptor fetch and completion write
    CLIENT_PARSE = 2'd1,  // encodings, records, result write
    CLIENT_XMD   = 2'd2   // messages
  } hbv_client_e;

  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned RD_CREDITS = 8;  // beat slots of each read client

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    hbv_client_e           client;
    logic [AXI_ADDR_W-1:0] addr;  // any byte address
    logic [MSG_LEN_W-1:0]  len;   // bytes, 1..4096
  } hbv_rd_req_t;

  // Data is packed from the first requested byte; bytes is the count in this beat.
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    hbv_client_e           client;
    logic [AXI_DATA_W-1:0] data;
    logic [4:0]            bytes;
    logic                  last;
    logic                  err;
  } hbv_rd_beat_t;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    hbv_client_e           client;
    logic [AXI_ADDR_W-1:0] addr;  // any byte address
    logic [MSG_LEN_W-1:0]  len;   // bytes
  } hbv_wr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;  // packed from the first byte
    logic                  last;
  } hbv_wr_beat_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    hbv_client_e      client;
    logic             err;
  } hbv_wr_rsp_t;

  // PARSE COMMANDS
  typedef enum logic [2:0] {
    ENC_G1_COMPRESSED = 3'd0,  // 48 bytes
    ENC_G1_AFFINE     = 3'd1,  // 96 bytes, trusted keys
    ENC_G2_COMPRESSED = 3'd2,  // 96 bytes, signatures
    ENC_PAIR_RECORD   = 3'd3,  // 32 bytes
    ENC_BATCH_KEY     = 3'd4,  // 32-byte batch record, then the key it points to
    ENC_BATCH_SIG     = 3'd5,  // 32-byte batch record, then the signature it points to
    ENC_BATCH_RECORD  = 3'd6   // 32-byte batch record alone, for its message
  } hbv_enc_e;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    hbv_enc_e              enc;
    logic                  pass2;  // write the load buffer; pass 1 only checks
    logic [AXI_ADDR_W-1:0] addr;
    logic [COUNT_W-1:0]    count;
    logic [LB_SLOT_W-1:0]  slot;   // first load-buffer slot
    logic                  key_affine;  // format of the keys that pair records point to
  } hbv_parse_cmd_t;

  // Message of a VERIFY_AGG pair record, reported by the parser as the record is read.
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    logic [AXI_ADDR_W-1:0] msg_addr;
    logic [MSG_LEN_W-1:0]  msg_len;
  } hbv_record_t;

  // JOB TABLE COMMANDS AND REPORTS
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    logic [AXI_ADDR_W-1:0] msg_addr;
    logic [MSG_LEN_W-1:0]  msg_len;
    logic [DST_SLOT_W-1:0] dst_slot;
    logic                  g1;  // 128 bytes for hash to G1, else 256
  } hbv_xmd_start_t;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [GEN_W-1:0]      gen;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic                  g1;  // 96 bytes (x, y), else 192
  } hbv_out_req_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic             err;  // a write response of the result was SLVERR or DECERR
  } hbv_out_done_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
  } hbv_done_t;  // xmd and parse completion

  // PAIR STORE
  // A job numbers its pairs from 0. Pairs 0 and 1 are the context's private slots, and pair k
  // from 2 up is slot (k - 2) mod 8 of the ((k - 2) / 8)-th pool page granted to the job.
  // VERIFY_FAST and VERIFY_AGG put (-g1, signature) in pair 0 and their data pairs from 1 up.
  localparam int unsigned PAIR_SIG = 0;
  localparam int unsigned PAIR_FIRST_DATA = 1;
  localparam int unsigned POOL_BASE = MAX_CONTEXTS * PRIVATE_PAIRS;  // first pool slot

  // words of one pair slot, Montgomery form, Fp2 values c0 first
  localparam int unsigned PW_TX = 0;  // T homogeneous projective on the twist
  localparam int unsigned PW_TY = 2;
  localparam int unsigned PW_TZ = 4;
  localparam int unsigned PW_QX = 6;  // Q affine on the twist
  localparam int unsigned PW_QY = 8;
  localparam int unsigned PW_PX = 10;  // P affine on G1
  localparam int unsigned PW_PY = 11;

  // pool pages of each context in grant order
  typedef logic [MAX_CONTEXTS-1:0][POOL_PAGES-1:0][PAGE_W-1:0] hbv_page_map_t;

  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
  } hbv_page_owner_t;

  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [GEN_W-1:0]        gen;
    logic [PAGE_COUNT_W-1:0] pages;  // 1..16, all or nothing
  } hbv_page_req_t;

  // Physical pair slot of a job's pair number.
  function automatic logic [PAIR_SLOT_W-1:0] hbv_pair_slot(logic [CTX_W-1:0] ctx,
                                                           logic [PAIR_SLOT_W-1:0] pair,
                                                           hbv_page_map_t page_map);
    logic [PAIR_SLOT_W-2:0] pool;
    pool = pair[PAIR_SLOT_W-2:0] - (PAIR_SLOT_W - 1)'(PRIVATE_PAIRS);
    if (pair < PAIR_SLOT_W'(PRIVATE_PAIRS)) return {{(PAIR_SLOT_W - CTX_W - 1) {1'b0}}, ctx, pair[0]};
    return PAIR_SLOT_W'(POOL_BASE) + {1'b0, page_map[ctx][pool[6:3]], pool[2:0]};
  endfunction

  // Pool pages that a job of n data pairs needs besides its private slots.
  function automatic logic [PAGE_COUNT_W-1:0] hbv_pages_for(logic [COUNT_W-1:0] data_pairs);
    logic [COUNT_W:0] pool_pairs;
    pool_pairs = {1'b0, data_pairs} + 1'b1;  // with the signature pair
    if (pool_pairs <= (COUNT_W + 1)'(PRIVATE_PAIRS)) return '0;
    pool_pairs = pool_pairs - (COUNT_W + 1)'(PRIVATE_PAIRS) + (COUNT_W + 1)'(PAGE_PAIRS - 1);
    return PAGE_COUNT_W'(pool_pairs >> 3);
  endfunction

  // ERROR LOG CODES
  localparam logic [7:0] LOG_UNLOCK_REFUSED = 8'h01;
  localparam logic [7:0] LOG_CONST_WRITE_REFUSED = 8'h02;  // info[7:0] entry
  localparam logic [7:0] LOG_DST_COMMIT_REFUSED = 8'h03;  // info[2:0] slot
  localparam logic [7:0] LOG_SQ_FETCH_ERROR = 8'h04;  // info[7:0] ring index
  localparam logic [7:0] LOG_CQ_WRITE_ERROR = 8'h05;  // info[7:0] ring index
  localparam logic [7:0] LOG_ABORT_UNKNOWN_TAG = 8'h07;  // info[7:0] tag
  localparam logic [7:0] LOG_DRBG_REFUSED = 8'h08;  // info[1:0] command
  localparam logic [7:0] LOG_DRBG_RESEED_REQUIRED = 8'h09;
  localparam logic [7:0] LOG_DRBG_SELFTEST_FAILED = 8'h0a;

endpackage

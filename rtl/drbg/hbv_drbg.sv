// Hash_DRBG over SHA-256 that draws the scalars of batch verification.
module hbv_drbg
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg = HBV_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands and status
    input  logic                    cmd_valid_i,
    input  hbv_drbg_cmd_t           cmd_i,
    input  logic             [31:0] interval_i,
    output hbv_drbg_status_t        status_o,
    output logic                    event_valid_o,
    output hbv_drbg_event_e         event_o,

    // Scalar requests
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  hbv_scalar_req_t             req_i,
    input  logic                        flush_valid_i,
    input  logic            [CTX_W-1:0] flush_ctx_i,
    output logic                        rsp_valid_o,
    output hbv_scalar_rsp_t             rsp_o
);

  import hbv_drbg_kat_pkg::*;

  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned SeedW = DRBG_SEEDLEN;
  localparam int unsigned ChunkW = 64;
  localparam int unsigned Chunks = (SeedW + ChunkW - 1) / ChunkW;
  localparam int unsigned WideW = Chunks * ChunkW;
  localparam int unsigned DigestChunks = 256 / ChunkW;
  localparam int unsigned CountW = 33;  // reseed counter, up to an interval of 2^32 - 1 plus one
  localparam int unsigned DfTailW = 2 * 256 - SeedW;  // bits of the second Hash_df digest left out

  localparam logic [255:0] ShaInit = 256'h6a09e667_bb67ae85_3c6ef372_a54ff53a_510e527f_9b05688c_1f83d9ab_5be0cd19;
  localparam logic [31:0] DfBits = SeedW;  // no_of_bits_to_return of Hash_df
  localparam int unsigned SeedDfBits = 8 + 32 + 256 + 128;
  localparam int unsigned ReseedDfBits = 8 + 32 + 8 + SeedW + 256;
  localparam int unsigned ConstDfBits = 8 + 32 + 8 + SeedW;
  localparam int unsigned UpdateBits = 8 + SeedW;
  localparam logic [63:0] LenSeedDf = 64'(SeedDfBits);
  localparam logic [63:0] LenReseedDf = 64'(ReseedDfBits);
  localparam logic [63:0] LenConstDf = 64'(ConstDfBits);
  localparam logic [63:0] LenHashgen = 64'(SeedW);
  localparam logic [63:0] LenUpdate = 64'(UpdateBits);
  localparam logic [7:0] PadByte = 8'h80;
  localparam logic [7:0] PrefixConst = 8'h00;
  localparam logic [7:0] PrefixReseed = 8'h01;
  localparam logic [7:0] PrefixUpdate = 8'h03;

  typedef enum logic [3:0] {
    STEP_KAT_DF1,
    STEP_KAT_DF2,
    STEP_KAT_BLOCK,
    STEP_SEED_DF1,
    STEP_SEED_DF2,
    STEP_RESEED_DF1,
    STEP_RESEED_DF2,
    STEP_CONST_DF1,
    STEP_CONST_DF2,
    STEP_GEN_BLOCK,
    STEP_GEN_UPDATE
  } step_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_ROUNDS,
    ST_FINAL,
    ST_STEP,
    ST_ADD
  } state_e;

  // CONTROL STATE
  state_e state_q;
  step_e step_q;
  logic second_block_q;
  logic [5:0] round_q;
  logic round_wait_q;
  logic [2:0] chunk_q;
  logic [1:0] carry_q;

  logic cmd_pending_q;
  hbv_drbg_op_e cmd_op_q;
  logic instantiated_q;
  logic reseed_required_q;
  logic selftest_failed_q;
  logic [CountW-1:0] counter_q;

  logic event_valid_q;
  hbv_drbg_event_e event_q;
  logic rsp_valid_q;
  hbv_scalar_rsp_t rsp_q;

  // DATA STATE
  logic [WideW-1:0] v_q;  // V, top bits zero
  logic [WideW-1:0] c_q;  // C, top bits zero
  logic [255:0] df_first_q;  // first digest of a Hash_df
  logic [255:0] entropy_q;
  logic [127:0] nonce_q;
  logic [255:0] sha_q;
  logic [15:0][31:0] w_q;
  logic [255:0] digest;  // chaining value written after every block
  /* verilator lint_off UNUSEDSIGNAL */  // the checkers compare the whole block, a scalar takes 64 bits
  logic [255:0] call_block;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEST TABLE
  logic [Contexts-1:0] pending_q;
  logic [GEN_W-1:0] gen_q[Contexts];
  logic [Contexts-1:0] before_q[Contexts];  // pending requests that came earlier
  logic [CTX_W-1:0] call_ctx_q;
  logic [GEN_W-1:0] call_gen_q;
  logic call_withdrawn_q;

  // EVENTS OF THE CHECKERS
  logic call_start;
  logic call_done;
  logic call_stale;
  logic cmd_start;
  logic cmd_done;
  hbv_drbg_op_e cmd_op;
  logic cmd_pass;
  logic selftest_active;

  assign cmd_op = cmd_op_q;
  assign selftest_active = (state_q != ST_IDLE)
      && ((step_q == STEP_KAT_DF1) || (step_q == STEP_KAT_DF2) || (step_q == STEP_KAT_BLOCK));

  // OLDEST PENDING REQUEST
  logic [Contexts-1:0] head_onehot;
  logic                head_valid;
  logic [   CTX_W-1:0] head_ctx;
  logic [   GEN_W-1:0] head_gen;

  always_comb begin
    head_ctx = '0;
    head_gen = '0;
    for (int unsigned k = 0; k < Contexts; k++) begin
      head_onehot[k] = pending_q[k] && (before_q[k] == '0);
      if (head_onehot[k]) begin
        head_ctx = head_ctx | CTX_W'(k);
        head_gen = head_gen | gen_q[k];
      end
    end
  end

  assign head_valid = |head_onehot;

  // ANSWERS
  logic                flush_head;
  logic                flush_call;
  logic                fail_fire;
  logic                scalar_fire;
  logic                answer_fire;
  logic [   CTX_W-1:0] answer_ctx;
  logic                req_fire;
  logic [Contexts-1:0] req_onehot;
  logic [Contexts-1:0] clear_mask;

  assign flush_head = flush_valid_i && (flush_ctx_i == head_ctx);
  assign flush_call = flush_valid_i && (flush_ctx_i == call_ctx_q);

  // A request of a context that is being flushed in the same cycle is left for the next cycle, so
  // that no answer goes out for a withdrawn request.
  assign fail_fire = !instantiated_q && head_valid && !flush_head;
  assign call_stale = call_withdrawn_q || flush_call;
  assign scalar_fire = call_done && !call_stale;
  assign answer_fire = fail_fire || scalar_fire;
  assign answer_ctx = scalar_fire ? call_ctx_q : head_ctx;

  assign req_ready_o = 1'b1;
  assign req_fire = req_valid_i && req_ready_o;

  always_comb begin
    for (int unsigned k = 0; k < Contexts; k++) begin
      req_onehot[k] = req_fire && (req_i.ctx == CTX_W'(k));
      clear_mask[k] = (flush_valid_i && (flush_ctx_i == CTX_W'(k)))
          || (answer_fire && (answer_ctx == CTX_W'(k)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int unsigned k = 0; k < Contexts; k++) before_q[k] <= '0;
    end else begin
      pending_q <= (pending_q & ~clear_mask) | req_onehot;
      for (int unsigned k = 0; k < Contexts; k++) begin
        if (req_onehot[k]) before_q[k] <= pending_q & ~clear_mask & ~req_onehot;
        else before_q[k] <= before_q[k] & ~clear_mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Contexts; k++) begin
      if (req_onehot[k]) gen_q[k] <= req_i.gen;
    end
  end

  // COMPRESSION INPUT
  logic [   1023:0] message;
  logic [    511:0] block;
  logic [    255:0] seed_entropy;
  logic [    127:0] seed_nonce;
  logic [      7:0] df_count;
  logic             df_first;
  logic             two_blocks;
  logic [SeedW-1:0] v_seed;

  assign v_seed = v_q[SeedW-1:0];
  assign seed_entropy = selftest_active ? KAT_ENTROPY : entropy_q;
  assign seed_nonce = selftest_active ? KAT_NONCE : nonce_q;
  assign df_count = ((step_q == STEP_KAT_DF2) || (step_q == STEP_SEED_DF2)
      || (step_q == STEP_RESEED_DF2) || (step_q == STEP_CONST_DF2)) ? 8'd2 : 8'd1;
  assign df_first = (step_q == STEP_KAT_DF1) || (step_q == STEP_SEED_DF1)
      || (step_q == STEP_RESEED_DF1) || (step_q == STEP_CONST_DF1);

  always_comb begin
    two_blocks = 1'b1;
    case (step_q)
      STEP_KAT_DF1, STEP_KAT_DF2, STEP_SEED_DF1, STEP_SEED_DF2: begin
        two_blocks = 1'b0;
        message = {df_count, DfBits, seed_entropy, seed_nonce, PadByte, 16'h0, LenSeedDf, 512'h0};
      end
      STEP_RESEED_DF1, STEP_RESEED_DF2: begin
        message = {df_count, DfBits, PrefixReseed, v_seed, entropy_q, PadByte, 208'h0, LenReseedDf};
      end
      STEP_CONST_DF1, STEP_CONST_DF2: begin
        message = {df_count, DfBits, PrefixConst, v_seed, PadByte, 464'h0, LenConstDf};
      end
      STEP_KAT_BLOCK, STEP_GEN_BLOCK: begin
        two_blocks = 1'b0;
        message = {v_seed, PadByte, LenHashgen, 512'h0};
      end
      default: begin
        message = {PrefixUpdate, v_seed, PadByte, 504'h0, LenUpdate};
      end
    endcase
  end

  assign block = second_block_q ? message[511:0] : message[1023:512];

  // ROUNDS
  logic        round_issue;
  logic        wb_valid;
  logic        wb_stream;
  logic [31:0] wb_a;
  logic [31:0] wb_e;
  logic [31:0] wb_w;

  assign round_issue = (state_q == ST_ROUNDS) && !round_wait_q;

  hbv_sha256_round #(
      .StreamW(1)
  ) u_round (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (round_issue),
      .issue_stream_i(1'b0),
      .issue_round_i (round_q),
      .issue_state_i (sha_q),
      .issue_w0_i    (w_q[0]),
      .issue_w1_i    (w_q[1]),
      .issue_w9_i    (w_q[9]),
      .issue_w14_i   (w_q[14]),
      .wb_valid_o    (wb_valid),
      .wb_stream_o   (wb_stream),
      .wb_a_o        (wb_a),
      .wb_e_o        (wb_e),
      .wb_w_o        (wb_w)
  );

  logic [255:0] chain;
  logic [255:0] chain_sum;

  assign chain = second_block_q ? digest : ShaInit;

  for (genvar i = 0; i < 8; i++) begin : g_chain_sum
    assign chain_sum[32*i+:32] = chain[32*i+:32] + sha_q[32*i+:32];
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD) begin
      sha_q <= chain;
      for (int unsigned i = 0; i < 16; i++) w_q[i] <= block[511-32*i-:32];
    end else if (wb_valid) begin
      sha_q <= {wb_a, sha_q[255:160], wb_e, sha_q[127:32]};
      w_q[14:0] <= w_q[15:1];
      w_q[15] <= wb_w;
    end

    if (state_q == ST_FINAL) digest <= chain_sum;
  end

  // STATE UPDATE SUM
  // V + H(0x03 || V) + C + counter, one 64-bit chunk a cycle. V and C turn by one chunk each cycle
  // and are back in place after the last one.
  logic [ChunkW-1:0] hash_chunk;
  logic [ChunkW-1:0] count_chunk;
  logic [ChunkW+1:0] chunk_sum;
  logic [ChunkW-1:0] chunk_out;
  logic              last_chunk;

  assign hash_chunk = (32'(chunk_q) < DigestChunks) ? digest[ChunkW*32'(chunk_q[1:0])+:ChunkW] : '0;
  assign count_chunk = (chunk_q == '0) ? ChunkW'(counter_q) : '0;
  assign chunk_sum = (ChunkW + 2)'(v_q[ChunkW-1:0]) + (ChunkW + 2)'(c_q[ChunkW-1:0])
      + (ChunkW + 2)'(hash_chunk) + (ChunkW + 2)'(count_chunk) + (ChunkW + 2)'(carry_q);
  assign last_chunk = (32'(chunk_q) == Chunks - 1);
  assign chunk_out = last_chunk ? (chunk_sum[ChunkW-1:0] & ChunkW'({SeedW - ChunkW * (Chunks - 1){1'b1}}))
                                : chunk_sum[ChunkW-1:0];

  // SEQUENCE
  logic  kat_pass;
  logic  kat_fail;
  logic  reseed_hold;
  logic  seed_done;
  logic  state_clear;
  step_e step_after;

  assign kat_pass = (digest == KAT_BLOCK);
  assign cmd_start = (state_q == ST_IDLE) && cmd_pending_q;
  assign reseed_hold = (state_q == ST_IDLE) && !cmd_pending_q && instantiated_q
      && !reseed_required_q && head_valid && (counter_q > CountW'(interval_i));
  assign call_start = (state_q == ST_IDLE) && !cmd_pending_q && instantiated_q
      && !reseed_required_q && head_valid && (counter_q <= CountW'(interval_i));
  assign call_done = (state_q == ST_ADD) && last_chunk;
  assign kat_fail = (state_q == ST_STEP) && (step_q == STEP_KAT_BLOCK) && !kat_pass;
  assign seed_done = (state_q == ST_STEP) && (step_q == STEP_CONST_DF2);
  assign state_clear = kat_fail || (cmd_start && (cmd_op_q == DRBG_OP_UNINSTANTIATE));
  assign cmd_done = kat_fail || seed_done || (cmd_start && (cmd_op_q == DRBG_OP_UNINSTANTIATE));
  assign cmd_pass = cmd_done && (cmd_op_q == DRBG_OP_INSTANTIATE) && !kat_fail;

  always_comb begin
    step_after = step_q;
    case (step_q)
      STEP_KAT_DF1:    step_after = STEP_KAT_DF2;
      STEP_KAT_DF2:    step_after = STEP_KAT_BLOCK;
      STEP_KAT_BLOCK:  step_after = STEP_SEED_DF1;
      STEP_SEED_DF1:   step_after = STEP_SEED_DF2;
      STEP_SEED_DF2:   step_after = STEP_CONST_DF1;
      STEP_RESEED_DF1: step_after = STEP_RESEED_DF2;
      STEP_RESEED_DF2: step_after = STEP_CONST_DF1;
      STEP_CONST_DF1:  step_after = STEP_CONST_DF2;
      STEP_GEN_BLOCK:  step_after = STEP_GEN_UPDATE;
      default:         step_after = step_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      step_q         <= STEP_GEN_BLOCK;
      second_block_q <= 1'b0;
      round_q        <= '0;
      round_wait_q   <= 1'b0;
      chunk_q        <= '0;
      carry_q        <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          second_block_q <= 1'b0;
          if (cmd_start && (cmd_op_q == DRBG_OP_INSTANTIATE)) begin
            step_q  <= STEP_KAT_DF1;
            state_q <= ST_LOAD;
          end else if (cmd_start && (cmd_op_q == DRBG_OP_RESEED)) begin
            step_q  <= STEP_RESEED_DF1;
            state_q <= ST_LOAD;
          end else if (call_start) begin
            step_q  <= STEP_GEN_BLOCK;
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          round_q <= '0;
          state_q <= ST_ROUNDS;
        end
        ST_ROUNDS: begin
          if (round_issue) round_wait_q <= 1'b1;
          if (wb_valid) begin
            round_wait_q <= 1'b0;
            round_q      <= round_q + 6'd1;
            if (round_q == 6'd63) state_q <= ST_FINAL;
          end
        end
        ST_FINAL: begin
          if (two_blocks && !second_block_q) begin
            second_block_q <= 1'b1;
            state_q        <= ST_LOAD;
          end else begin
            state_q <= ST_STEP;
          end
        end
        ST_STEP: begin
          second_block_q <= 1'b0;
          step_q         <= step_after;
          chunk_q        <= '0;
          carry_q        <= '0;
          if (kat_fail || seed_done) state_q <= ST_IDLE;
          else if (step_q == STEP_GEN_UPDATE) state_q <= ST_ADD;
          else state_q <= ST_LOAD;
        end
        ST_ADD: begin
          chunk_q <= chunk_q + 3'd1;
          carry_q <= chunk_sum[ChunkW+1:ChunkW];
          if (last_chunk) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // WORKING STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q       <= '0;
      c_q       <= '0;
      counter_q <= '0;
    end else if (state_clear) begin
      v_q       <= '0;
      c_q       <= '0;
      counter_q <= '0;
    end else if (state_q == ST_ADD) begin
      v_q <= {chunk_out, v_q[WideW-1:ChunkW]};
      c_q <= {c_q[ChunkW-1:0], c_q[WideW-1:ChunkW]};
      if (last_chunk) counter_q <= counter_q + CountW'(1'b1);
    end else if (state_q == ST_STEP) begin
      case (step_q)
        STEP_KAT_DF2, STEP_SEED_DF2, STEP_RESEED_DF2: begin
          v_q <= WideW'({df_first_q, digest[255:DfTailW]});
        end
        STEP_CONST_DF2: begin
          c_q       <= WideW'({df_first_q, digest[255:DfTailW]});
          counter_q <= CountW'(1'b1);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_STEP) && df_first) df_first_q <= digest;
    if ((state_q == ST_STEP) && (step_q == STEP_GEN_BLOCK)) call_block <= digest;
  end

  // COMMANDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q     <= 1'b0;
      cmd_op_q          <= DRBG_OP_NONE;
      instantiated_q    <= 1'b0;
      reseed_required_q <= 1'b0;
      selftest_failed_q <= 1'b0;
    end else begin
      if (cmd_valid_i) begin
        cmd_pending_q <= 1'b1;
        cmd_op_q      <= cmd_i.op;
      end else if (cmd_done) begin
        cmd_pending_q <= 1'b0;
      end

      if (reseed_hold) reseed_required_q <= 1'b1;

      if (state_clear) begin
        instantiated_q    <= 1'b0;
        reseed_required_q <= 1'b0;
      end else if (seed_done) begin
        instantiated_q    <= 1'b1;
        reseed_required_q <= 1'b0;
      end

      if (kat_fail) selftest_failed_q <= 1'b1;
      else if (cmd_pass) selftest_failed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      entropy_q <= cmd_i.entropy;
      nonce_q   <= cmd_i.nonce;
    end
  end

  // CURRENT CALL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      call_withdrawn_q <= 1'b0;
    end else if (call_start) begin
      call_withdrawn_q <= flush_head;
    end else if (flush_call) begin
      call_withdrawn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (call_start) begin
      call_ctx_q <= head_ctx;
      call_gen_q <= head_gen;
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= DRBG_EVENT_RESEED_REQUIRED;
    end else begin
      rsp_valid_q   <= answer_fire;
      event_valid_q <= reseed_hold || kat_fail;
      if (kat_fail) event_q <= DRBG_EVENT_SELFTEST_FAILED;
      else if (reseed_hold) event_q <= DRBG_EVENT_RESEED_REQUIRED;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scalar_fire) begin
      rsp_q.ctx    <= call_ctx_q;
      rsp_q.gen    <= call_gen_q;
      rsp_q.fail   <= 1'b0;
      rsp_q.scalar <= call_block[255-:SCALAR_W] | {1'b1, {(SCALAR_W - 1) {1'b0}}};
    end else if (fail_fire) begin
      rsp_q.ctx    <= head_ctx;
      rsp_q.gen    <= head_gen;
      rsp_q.fail   <= 1'b1;
      rsp_q.scalar <= '0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  assign status_o.instantiated = instantiated_q;
  assign status_o.busy = cmd_pending_q;
  assign status_o.reseed_required = reseed_required_q;
  assign status_o.selftest_failed = selftest_failed_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> !cmd_pending_q && (cmd_i.op != DRBG_OP_NONE));
  a_reseed_instantiated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.op == DRBG_OP_RESEED) |-> instantiated_q);
  a_busy_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_valid_i |=> status_o.busy) and (cmd_pending_q |-> status_o.busy));
  a_busy_until_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.busy && !cmd_done |=> status_o.busy);
  a_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done |-> cmd_pending_q);
  a_req_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire |-> (32'(req_i.ctx) < Contexts) && !pending_q[req_i.ctx]
      && !(flush_valid_i && (flush_ctx_i == req_i.ctx)));
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_answer_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_fire |-> pending_q[answer_ctx]);
  a_one_answer_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fail_fire && scalar_fire));
  a_scalar_current_gen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scalar_fire |-> pending_q[call_ctx_q] && (gen_q[call_ctx_q] == call_gen_q));
  a_no_answer_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_fire |-> !(flush_valid_i && (flush_ctx_i == answer_ctx)));
  a_fail_uninstantiated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_fire |-> !instantiated_q);
  a_call_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      call_start |-> instantiated_q && !reseed_required_q && !cmd_pending_q
      && (counter_q <= CountW'(interval_i)));
  a_generate_instantiated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q != ST_IDLE) && ((step_q == STEP_GEN_BLOCK) || (step_q == STEP_GEN_UPDATE))
      |-> instantiated_q && !reseed_required_q);
  a_reseed_event_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reseed_hold |-> !reseed_required_q);
  logic [Contexts-1:0] before_stray;

  always_comb begin
    for (int unsigned k = 0; k < Contexts; k++) begin
      before_stray[k] = pending_q[k] && ((before_q[k] & ~pending_q) != '0);
    end
  end

  a_order_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) before_stray == '0);
  a_head_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      head_onehot
  ) && ((pending_q != '0) == head_valid));
  a_selftest_in_instantiate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      selftest_active |-> cmd_pending_q && (cmd_op == DRBG_OP_INSTANTIATE));
  a_round_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid |-> (state_q == ST_ROUNDS) && round_wait_q && !wb_stream);
  a_chunk_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == ST_ADD) |-> (32'(chunk_q) < Chunks));
  a_state_top_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q != ST_ADD) |-> (v_q[WideW-1:SeedW] == '0) && (c_q[WideW-1:SeedW] == '0));
  a_counter_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) instantiated_q |-> (counter_q != '0));
`endif

endmodule

// Microsequencer shared by the microcode units, advancing one context per cycle.
module hbv_seq_core
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
#(
    parameter hbv_cfg_t    Cfg            = HBV_CFG_DEFAULT,
    parameter type         start_t        = hbv_start_t,
    parameter type         push_t         = hbv_mop_push_t,
    parameter int unsigned StackDepth     = 2,
    parameter int unsigned DualRegOffset  = 24,
    parameter int unsigned DualFlagOffset = 4,
    parameter bit          HasScalar      = 1'b0,  // scalar register per context
    parameter int unsigned ScalarWindowW  = 2,     // bits of one ladder window
    parameter int unsigned ScalarStride   = 8      // registers between table entries
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // start of a routine
    input  logic                                        start_valid_i,
    output logic                                        start_ready_o,
    input  start_t                                      start_i,
    input  logic           [                  PC_W-1:0] start_pc_i,
    // flush of one context
    input  logic                                        flush_valid_i,
    input  logic           [                 CTX_W-1:0] flush_ctx_i,
    output logic           [          MAX_CONTEXTS-1:0] idle_o,
    // microcode and digit ROMs of the unit
    output logic           [                  PC_W-1:0] rom_addr_o,
    input  hbv_seq_instr_t                              rom_data_i,
    output logic           [            EXP_ADDR_W-1:0] exp_addr_o,
    input  hbv_exp_entry_t                              exp_entry_i,
    // push port of the scheduler
    output logic                                        mop_valid_o,
    output push_t                                       mop_o,
    input  logic           [          MAX_CONTEXTS-1:0] mop_space_i,
    input  logic           [MAX_CONTEXTS*NUM_FLAGS-1:0] flags_i,
    input  logic           [          MAX_CONTEXTS-1:0] flag_busy_i,
    input  logic           [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid_i,
    // pool pages of each context, for pair-store operands
    input  hbv_page_map_t                               page_map_i,
    // scalars of batch verification, failures ignored here
    input  logic                                        scalar_valid_i,
    input  hbv_scalar_rsp_t                             scalar_i
);

  localparam int unsigned SpW = (StackDepth > 0) ? $clog2(StackDepth + 1) : 1;

  localparam int unsigned ScalarWindows = SCALAR_W / ScalarWindowW;

  typedef enum logic [2:0] {
    WAIT_NONE   = 3'd0,
    WAIT_SPACE  = 3'd1,  // scheduler queue full
    WAIT_FLAG   = 3'd2,  // flag writer pending
    WAIT_LB     = 3'd3,  // load-buffer slots not yet valid
    WAIT_SCALAR = 3'd4   // scalar register not yet valid
  } wait_e;

  // CONTEXT TABLE
  logic [MAX_CONTEXTS-1:0] active_q;
  logic [MAX_CONTEXTS-1:0] busy_q;  // in the pipeline
  logic [MAX_CONTEXTS-1:0] half_q;  // first map of a dual instruction emitted
  wait_e wait_q[MAX_CONTEXTS];
  logic [PC_W-1:0] pc_q[MAX_CONTEXTS];
  logic [SpW-1:0] sp_q[MAX_CONTEXTS];
  logic [LOOP_W-1:0] loop_q[MAX_CONTEXTS][NUM_LOOPS];
  logic [EXP_ADDR_W-1:0] pos_q[MAX_CONTEXTS];
  logic [DIGIT_W-1:0] digit_q[MAX_CONTEXTS];
  logic [PAIR_SLOT_W-1:0] pair_q[MAX_CONTEXTS];
  logic [COUNT_W-1:0] count_q[MAX_CONTEXTS];
  logic [LB_SLOTS-1:0] lb_mask_q[MAX_CONTEXTS];
  logic [MAX_CONTEXTS-1:0] scalar_valid_q;
  logic [SCALAR_W-1:0] scalar_q[MAX_CONTEXTS];  // shifted left by one window per step

  // PIPELINE REGISTERS
  logic s1_valid_q;
  logic [CTX_W-1:0] s1_ctx_q;
  logic s2_valid_q;
  logic [CTX_W-1:0] s2_ctx_q;
  hbv_seq_instr_t s2_instr_q;
  hbv_exp_entry_t s2_entry_q;
  logic mop_valid_q;
  push_t mop_q;

  logic s1_kill;
  logic s2_kill;
  logic start_fire;

  assign start_ready_o = idle_o[start_i.ctx] && !(flush_valid_i && flush_ctx_i == start_i.ctx);
  assign start_fire = start_valid_i && start_ready_o;
  assign s1_kill = flush_valid_i && flush_ctx_i == s1_ctx_q;
  assign s2_kill = flush_valid_i && flush_ctx_i == s2_ctx_q;

  // PER-CONTEXT VIEWS OF FLAT PORTS
  logic [ LB_SLOTS-1:0] lb_valid[MAX_CONTEXTS];
  logic [NUM_FLAGS-1:0] flags   [MAX_CONTEXTS];

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      lb_valid[c] = lb_valid_i[c*LB_SLOTS+:LB_SLOTS];
      flags[c] = flags_i[c*NUM_FLAGS+:NUM_FLAGS];
    end
  end

  // READY CONTEXTS
  logic [MAX_CONTEXTS-1:0] ready;
  logic [MAX_CONTEXTS-1:0] ready_hi;
  logic [MAX_CONTEXTS-1:0] prio_mask_q;  // contexts after the last grant
  logic                    grant_valid;
  logic [       CTX_W-1:0] grant_ctx;

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      logic wait_ok;
      case (wait_q[c])
        WAIT_SPACE: wait_ok = mop_space_i[c];
        WAIT_FLAG: wait_ok = !flag_busy_i[c];
        WAIT_LB: wait_ok = &(lb_valid[c] | ~lb_mask_q[c]);
        WAIT_SCALAR: wait_ok = scalar_valid_q[c];
        default: wait_ok = 1'b1;
      endcase
      ready[c] = (c < Cfg.num_contexts) && active_q[c] && !busy_q[c] && wait_ok;
    end
  end

  // ROUND-ROBIN GRANT
  function automatic logic [CTX_W-1:0] lowest_set(logic [MAX_CONTEXTS-1:0] bits);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int c = MAX_CONTEXTS - 1; c >= 0; c--) begin
      if (bits[c]) index = CTX_W'(unsigned'(c));
    end
    return index;
  endfunction

  assign ready_hi = ready & prio_mask_q;
  assign grant_valid = |ready;
  assign grant_ctx = (|ready_hi) ? lowest_set(ready_hi) : lowest_set(ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '0;
    end else if (grant_valid) begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        prio_mask_q[c] <= (c > grant_ctx);
      end
    end
  end

  // STAGE 1: ROM READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
    end else begin
      s1_valid_q <= grant_valid && !(flush_valid_i && flush_ctx_i == grant_ctx);
      if (grant_valid) s1_ctx_q <= grant_ctx;
    end
  end

  assign rom_addr_o = pc_q[s1_ctx_q];
  assign exp_addr_o = pos_q[s1_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q   <= '0;
      s2_instr_q <= '0;
      s2_entry_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_kill;
      if (s1_valid_q) begin
        s2_ctx_q   <= s1_ctx_q;
        s2_instr_q <= rom_data_i;
        s2_entry_q <= exp_entry_i;
      end
    end
  end

  // STAGE 2: EXECUTE
  hbv_seq_instr_t               instr;
  logic           [  CTX_W-1:0] ctx;
  logic           [   PC_W-1:0] pc;
  logic           [    SpW-1:0] sp;
  logic           [   PC_W-1:0] return_pc;
  logic           [DIGIT_W-1:0] digit;
  logic           [ LOOP_W-1:0] loop_count;
  logic                         second;
  logic                         skip;
  logic                         emit;
  logic                         lb_ok;
  logic                         stall_space;
  logic                         stall_flag;
  logic                         stall_lb;
  logic                         stall_scalar;
  logic                         scalar_end;
  logic                         stall;
  logic                         first_half;
  logic                         advance;
  logic                         flag_value;
  logic           [   PC_W-1:0] next_pc;
  logic                         push;
  logic                         pop;
  logic                         loop_dec;
  logic                         finish;
  hbv_mop_t                     mop;

  assign instr = s2_instr_q;
  assign ctx = s2_ctx_q;
  assign pc = pc_q[ctx];
  assign sp = sp_q[ctx];
  assign digit = digit_q[ctx];
  assign loop_count = loop_q[ctx][instr.loop_sel];
  assign second = half_q[ctx];
  assign skip = instr.skip_zero && (digit == '0);
  assign emit = (instr.op == SEQ_MOP) && !skip;
  assign lb_ok = &(lb_valid[ctx] | ~instr.imm[LB_SLOTS-1:0]);
  assign flag_value = flags[ctx][instr.mop.flag_a];

  assign stall_space = emit && !mop_space_i[ctx];
  assign stall_flag = (instr.op == SEQ_BRANCH) && flag_busy_i[ctx];
  assign stall_lb = (instr.op == SEQ_WAIT_LB) && !lb_ok;
  assign stall_scalar = (instr.op == SEQ_WAIT_SCALAR) && !scalar_valid_q[ctx];
  assign scalar_end = pos_q[ctx] == EXP_ADDR_W'(ScalarWindows);
  assign stall = stall_space || stall_flag || stall_lb || stall_scalar;
  assign first_half = emit && instr.dual && !second;
  assign advance = s2_valid_q && !s2_kill && !stall;

  function automatic hbv_opnd_t adjust(hbv_opnd_t opnd, hbv_seq_ofs_e ofs, logic second_map,
                                       logic [DIGIT_W-1:0] window, logic [PAIR_SLOT_W-1:0] slot);
    hbv_opnd_t result;
    result = opnd;
    case (ofs)
      OFS_DIGIT_FP: result.index = opnd.index + OPND_INDEX_W'({window >> 1, 1'b0});
      OFS_DIGIT_FP2: result.index = opnd.index + OPND_INDEX_W'({window >> 1, 2'b00});
      OFS_PAIR: result.index = opnd.index + {slot, 4'b0000};
      OFS_SCALAR: result.index = opnd.index + OPND_INDEX_W'(window) * OPND_INDEX_W'(ScalarStride);
      default: result.index = opnd.index;
    endcase
    if (second_map && opnd.space == SPACE_REG) begin
      result.index = result.index + OPND_INDEX_W'(DualRegOffset);
    end
    return result;
  endfunction

  // The pair index is the job's pair number, and OFS_PAIR adds its physical slot.
  logic [PAIR_SLOT_W-1:0] pair_slot;

  assign pair_slot = hbv_pair_slot(ctx, pair_q[ctx], page_map_i);

  always_comb begin
    mop = instr.mop;
    mop.dst = adjust(instr.mop.dst, instr.ofs_dst, second, digit, pair_slot);
    mop.src_a = adjust(instr.mop.src_a, instr.ofs_a, second, digit, pair_slot);
    mop.src_b = adjust(instr.mop.src_b, instr.ofs_b, second, digit, pair_slot);
    if (second) begin
      mop.flag_dst = instr.mop.flag_dst + FLAG_W'(DualFlagOffset);
      mop.flag_a   = instr.mop.flag_a + FLAG_W'(DualFlagOffset);
      mop.flag_b   = instr.mop.flag_b + FLAG_W'(DualFlagOffset);
    end
  end

  // Sequencing of everything but the first map of a dual instruction.
  always_comb begin
    next_pc = pc + 1'b1;
    push = 1'b0;
    pop = 1'b0;
    loop_dec = 1'b0;
    finish = 1'b0;
    case (instr.op)
      SEQ_CALL: begin
        if (!skip) begin
          push = 1'b1;
          next_pc = instr.target;
        end
      end
      SEQ_RET: begin
        pop = 1'b1;
        next_pc = return_pc;
      end
      SEQ_EXP_STEP: begin
        if (s2_entry_q.stop) next_pc = instr.target;
      end
      SEQ_SCALAR_STEP: begin
        if (scalar_end) next_pc = instr.target;
      end
      SEQ_BRANCH: begin
        if (flag_value == instr.imm[0]) next_pc = instr.target;
      end
      default: begin
        finish = emit && (instr.mop.op == MOP_DONE || instr.mop.op == MOP_FAIL);
        case (instr.next)
          NEXT_JUMP: next_pc = instr.target;
          NEXT_LOOP: begin
            if (loop_count != '0) begin
              loop_dec = 1'b1;
              next_pc  = instr.target;
            end
          end
          default:   ;
        endcase
      end
    endcase
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mop_valid_q <= 1'b0;
      mop_q <= '0;
    end else begin
      mop_valid_q <= advance && emit;
      if (advance && emit) begin
        mop_q.ctx <= ctx;
        mop_q.mop <= mop;
      end
    end
  end

  // A push in the cycle of its own context's flush is dropped here to avoid racing the queue flush.
  assign mop_valid_o = mop_valid_q && !(flush_valid_i && flush_ctx_i == mop_q.ctx);
  assign mop_o = mop_q;

  // CONTEXT TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      busy_q   <= '0;
      half_q   <= '0;
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        wait_q[c]    <= WAIT_NONE;
        pc_q[c]      <= '0;
        sp_q[c]      <= '0;
        pos_q[c]     <= '0;
        digit_q[c]   <= '0;
        pair_q[c]    <= '0;
        count_q[c]   <= '0;
        lb_mask_q[c] <= '0;
        for (int unsigned l = 0; l < NUM_LOOPS; l++) loop_q[c][l] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (flush_valid_i && flush_ctx_i == CTX_W'(c)) begin
          active_q[c] <= 1'b0;
          busy_q[c]   <= 1'b0;
          half_q[c]   <= 1'b0;
          wait_q[c]   <= WAIT_NONE;
        end else if (start_fire && start_i.ctx == CTX_W'(c)) begin
          active_q[c]  <= 1'b1;
          half_q[c]    <= 1'b0;
          wait_q[c]    <= WAIT_NONE;
          pc_q[c]      <= start_pc_i;
          sp_q[c]      <= '0;
          pos_q[c]     <= '0;
          digit_q[c]   <= '0;
          pair_q[c]    <= start_i.pair;
          count_q[c]   <= start_i.count;
          lb_mask_q[c] <= '0;
          for (int unsigned l = 0; l < NUM_LOOPS; l++) loop_q[c][l] <= '0;
        end else begin
          if (grant_valid && grant_ctx == CTX_W'(c)) begin
            busy_q[c] <= 1'b1;
            wait_q[c] <= WAIT_NONE;
          end
          if (s2_valid_q && ctx == CTX_W'(c)) begin
            busy_q[c] <= 1'b0;
            if (stall) begin
              if (stall_space) wait_q[c] <= WAIT_SPACE;
              else if (stall_flag) wait_q[c] <= WAIT_FLAG;
              else if (stall_scalar) wait_q[c] <= WAIT_SCALAR;
              else wait_q[c] <= WAIT_LB;
              if (stall_lb) lb_mask_q[c] <= instr.imm[LB_SLOTS-1:0];
            end else if (first_half) begin
              half_q[c] <= 1'b1;
            end else begin
              half_q[c] <= 1'b0;
              pc_q[c]   <= next_pc;
              if (finish) active_q[c] <= 1'b0;
              if (push) sp_q[c] <= sp + 1'b1;
              if (pop) sp_q[c] <= sp - 1'b1;
              if (loop_dec) loop_q[c][instr.loop_sel] <= loop_count - 1'b1;
              case (instr.op)
                SEQ_SET: begin
                  loop_q[c][instr.loop_sel] <= instr.imm[IMM_W-1] ? count_q[c] : LOOP_W'(instr.imm);
                end
                SEQ_EXP_INIT: pos_q[c] <= EXP_ADDR_W'(instr.imm);
                SEQ_EXP_STEP: begin
                  if (!s2_entry_q.stop) begin
                    pos_q[c] <= pos_q[c] + 1'b1;
                    digit_q[c] <= s2_entry_q.digit;
                    loop_q[c][0] <= (s2_entry_q.squarings == '0) ? '0 : s2_entry_q.squarings - 1'b1;
                  end
                end
                SEQ_PAIR: begin
                  pair_q[c] <= instr.imm[IMM_W-1] ? pair_q[c] + 1'b1 : PAIR_SLOT_W'(instr.imm);
                end
                SEQ_SCALAR_STEP: begin
                  if (!scalar_end) begin
                    pos_q[c] <= pos_q[c] + 1'b1;
                    digit_q[c] <= DIGIT_W'(scalar_q[c][SCALAR_W-1-:ScalarWindowW]);
                  end
                end
                default: ;
              endcase
            end
          end
        end
      end
    end
  end

  // SCALAR REGISTERS
  if (HasScalar && !(ScalarWindowW inside {1, 2})) begin : g_window_check
    $error("hbv_seq_core: a scalar window must be 1 or 2 bits wide");
  end

  // Each step takes the top window and shifts the register, and the step that takes the last
  // window clears the valid bit, so that the next record's scalar can be written.
  logic scalar_take;
  logic scalar_last;

  assign scalar_take = advance && instr.op == SEQ_SCALAR_STEP && !scalar_end;
  assign scalar_last = pos_q[ctx] == EXP_ADDR_W'(ScalarWindows - 1);

  if (HasScalar) begin : g_scalar
    // The DRBG drops a stale result itself, so the generation is not compared here.
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_generation;
`pragma diagnostic pop
    assign unused_generation = ^scalar_i.gen;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scalar_valid_q <= '0;
        for (int unsigned c = 0; c < MAX_CONTEXTS; c++) scalar_q[c] <= '0;
      end else begin
        for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
          if (flush_valid_i && flush_ctx_i == CTX_W'(c)) begin
            scalar_valid_q[c] <= 1'b0;
          end else if (scalar_valid_i && !scalar_i.fail && scalar_i.ctx == CTX_W'(c)) begin
            scalar_valid_q[c] <= 1'b1;
            scalar_q[c] <= scalar_i.scalar;
          end else if (scalar_take && ctx == CTX_W'(c)) begin
            scalar_q[c] <= scalar_q[c] << ScalarWindowW;
            if (scalar_last) scalar_valid_q[c] <= 1'b0;
          end
        end
      end
    end
  end else begin : g_no_scalar
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_scalar;
`pragma diagnostic pop
    assign unused_scalar = ^{scalar_valid_i, scalar_i, scalar_last};
    assign scalar_valid_q = '0;
    always_comb begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) scalar_q[c] = '0;
    end
  end

  // RETURN STACK
  // An entry is picked by comparing the pointer with each index, so that a depth other than a
  // power of two never reads past the end. A unit without calls has no stack.
  if (StackDepth > 0) begin : g_stack
    logic [PC_W-1:0] stack_q [MAX_CONTEXTS][StackDepth];
    logic [ SpW-1:0] sp_prev;

    assign sp_prev = sp - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
          for (int unsigned d = 0; d < StackDepth; d++) stack_q[c][d] <= '0;
        end
      end else if (advance && !first_half && push) begin
        for (int unsigned d = 0; d < StackDepth; d++) begin
          if (sp == SpW'(d)) stack_q[ctx][d] <= pc + 1'b1;
        end
      end
    end

    always_comb begin
      return_pc = pc + 1'b1;
      for (int unsigned d = 0; d < StackDepth; d++) begin
        if (sp_prev == SpW'(d)) return_pc = stack_q[ctx][d];
      end
    end
  end else begin : g_no_stack
    assign return_pc = pc + 1'b1;
  end

  // IDLE CONTEXTS
  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      idle_o[c] = !active_q[c] && !busy_q[c] && !(mop_valid_q && mop_q.ctx == CTX_W'(c));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_has_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mop_valid_o |-> mop_space_i[mop_o.ctx]);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_fire |-> !active_q[start_i.ctx] && !busy_q[start_i.ctx]);
  a_start_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> 32'(start_i.ctx) < Cfg.num_contexts);
  a_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && !start_ready_o |=> start_valid_i && $stable(
      start_i
  ));
  a_stack_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && !first_half && push |-> int'(sp) < int'(StackDepth));
  a_stack_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sp) <= StackDepth);
  a_stack_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance && pop |-> sp != '0);
  a_branch_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && instr.op == SEQ_BRANCH |-> !flag_busy_i[ctx]);
  a_grant_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid |-> ready[grant_ctx]);
  a_s2_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> busy_q[s2_ctx_q] && active_q[s2_ctx_q]);
  a_scalar_write_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scalar_valid_i && !scalar_i.fail |-> !scalar_valid_q[scalar_i.ctx]);
  a_scalar_step_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scalar_take |-> scalar_valid_q[ctx]);
  a_dual_mop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && instr.dual |-> instr.op == SEQ_MOP);
`endif

endmodule

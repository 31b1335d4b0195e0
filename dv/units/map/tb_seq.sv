// Directed test of the microsequencer against an instruction-level model of its program.
module tb_seq;
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;

  localparam int unsigned Contexts = 6;
  localparam int unsigned Runs = 40;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned DualRegs = 24;
  localparam int unsigned DualFlags = 4;
  localparam logic [FLAG_W-1:0] BranchFlag = 3'd2;
  localparam int unsigned LbMask = 'h0300;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // PROGRAM
  localparam int unsigned L_MAIN = 0;
  localparam int unsigned L_SUB = 30;
  localparam int unsigned L_LEAF = 40;
  localparam int unsigned L_SECOND = 50;
  localparam int unsigned L_SCALAR = 60;

  function automatic hbv_seq_instr_t test_rom(logic [PC_W-1:0] pc);
    hbv_seq_instr_t i;
    case (32'(pc))
      L_MAIN + 0: i = set_loop(1'b1, 2);
      L_MAIN + 1: i = set_pair(5);
      L_MAIN + 2: begin
        i = offset(mop2(MOP_MOV, reg_opnd(1), pair_opnd(3)), OFS_NONE, OFS_PAIR, OFS_NONE);
        i = loop(i, 1'b1, L_MAIN + 2);
      end
      L_MAIN + 3: i = next_pair();
      L_MAIN + 4:
      i = offset(mop2(MOP_STORE, pair_opnd(1), reg_opnd(2)), OFS_PAIR, OFS_NONE, OFS_NONE);
      L_MAIN + 5: i = call(L_SUB);
      L_MAIN + 6: i = wait_lb(LbMask);
      L_MAIN + 7: i = branch(BranchFlag, 1'b1, L_MAIN + 10);
      L_MAIN + 8: i = mop2(MOP_MOV, reg_opnd(3), reg_opnd(0));
      L_MAIN + 9: i = jump(L_MAIN + 11);
      L_MAIN + 10: i = mop2(MOP_MOV, reg_opnd(4), reg_opnd(0));
      L_MAIN + 11: i = exp_init(EXP_X_ABS);
      L_MAIN + 12: i = exp_step(L_MAIN + 15);
      L_MAIN + 13: i = loop(mop2(MOP_FP2_SQR, reg_opnd(6), reg_opnd(6)), 1'b0, L_MAIN + 13);
      L_MAIN + 14: begin
        i = offset(
            mop3(
                MOP_FP2_MUL, reg_opnd(6), reg_opnd(6), reg_opnd(10)
            ),
            OFS_NONE,
            OFS_NONE,
            OFS_DIGIT_FP2
        );
        i = then_jump(skip_zero(i), L_MAIN + 12);
      end
      L_MAIN + 15: i = set_loop_count(1'b0);
      L_MAIN + 16: begin
        i = dual(
            cond(mop3(MOP_ADD, reg_opnd(7), reg_opnd(8), const_opnd(C_MONT_ONE)), COND_ZERO, 3'd1));
        i = loop(i, 1'b0, L_MAIN + 16);
      end
      L_MAIN + 17: i = call(L_SECOND);
      L_MAIN + 18: i = fail(ST_NOT_IN_SUBGROUP);
      L_SUB + 0: i = call(L_LEAF);
      L_SUB + 1: i = mop2(MOP_NEG, reg_opnd(9), reg_opnd(9));
      L_SUB + 2: i = ret();
      L_LEAF + 0: i = dual(sel(mop3(MOP_SEL, reg_opnd(11), reg_opnd(12), reg_opnd(13)), 3'd2));
      L_LEAF + 1: i = ret();
      L_SECOND + 0:
      i = offset(mop2(MOP_MOV, reg_opnd(14), reg_opnd(20)), OFS_NONE, OFS_DIGIT_FP, OFS_NONE);
      L_SECOND + 1: i = ret();

      // one marker, then each window of the scalar offsets a move, and a nonzero one adds a negate
      L_SCALAR + 0: i = mop2(MOP_MOV, reg_opnd(0), reg_opnd(0));
      L_SCALAR + 1: i = exp_init(0);
      L_SCALAR + 2: i = wait_scalar();
      L_SCALAR + 3: i = scalar_step(L_SCALAR + 7);
      L_SCALAR + 4:
      i = offset(mop2(MOP_MOV, reg_opnd(1), reg_opnd(2)), OFS_SCALAR, OFS_SCALAR, OFS_NONE);
      L_SCALAR + 5: i = skip_zero(mop2(MOP_NEG, reg_opnd(3), reg_opnd(3)));
      L_SCALAR + 6: i = jump(L_SCALAR + 3);
      L_SCALAR + 7: i = done();
      default: i = fail(ST_INVALID);
    endcase
    return i;
  endfunction

  // INSTRUCTION-LEVEL MODEL
  // Pool pages of context c in grant order: (c + k) mod 16.
  function automatic hbv_page_map_t test_page_map();
    hbv_page_map_t map;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      for (int unsigned k = 0; k < POOL_PAGES; k++) map[c][k] = PAGE_W'((c + k) % POOL_PAGES);
    end
    return map;
  endfunction

  localparam hbv_page_map_t PageMap = test_page_map();

  function automatic hbv_opnd_t model_opnd(hbv_opnd_t opnd, hbv_seq_ofs_e ofs, logic second,
                                           int unsigned digit, int unsigned ctx,
                                           int unsigned pair);
    int unsigned index;
    int unsigned slot;
    index = int'(opnd.index);
    if (pair < PRIVATE_PAIRS) slot = PRIVATE_PAIRS * ctx + pair;
    else slot = POOL_BASE + PAGE_PAIRS * PageMap[ctx][(pair - 2) / 8] + (pair - 2) % 8;
    if (ofs == OFS_DIGIT_FP) index += 2 * (digit / 2);
    if (ofs == OFS_DIGIT_FP2) index += 4 * (digit / 2);
    if (ofs == OFS_PAIR) index += 16 * slot;
    if (second && opnd.space == SPACE_REG) index += DualRegs;
    return '{space: opnd.space, index: OPND_INDEX_W'(index)};
  endfunction

  task automatic model_run(int unsigned ctx, int unsigned entry, int unsigned count, logic flag,
                           ref hbv_mop_t stream[$]);
    int unsigned pc;
    int unsigned stack[$];
    int unsigned loops[2];
    int unsigned pair;
    int unsigned pos;
    int unsigned digit;
    hbv_seq_instr_t i;
    hbv_exp_entry_t e;
    pc = entry;
    loops = '{0, 0};
    pair = 0;
    pos = 0;
    digit = 0;
    stream.delete();
    for (int unsigned step = 0; step < 10000; step++) begin
      int unsigned next;
      logic follow;
      i = test_rom(PC_W'(pc));
      next = pc + 1;
      follow = 1'b1;
      case (i.op)
        SEQ_MOP: begin
          if (!(i.skip_zero && digit == 0)) begin
            for (int unsigned h = 0; h < (i.dual ? 2 : 1); h++) begin
              hbv_mop_t m;
              m = i.mop;
              m.dst = model_opnd(i.mop.dst, i.ofs_dst, h == 1, digit, ctx, pair);
              m.src_a = model_opnd(i.mop.src_a, i.ofs_a, h == 1, digit, ctx, pair);
              m.src_b = model_opnd(i.mop.src_b, i.ofs_b, h == 1, digit, ctx, pair);
              if (h == 1) begin
                m.flag_dst += DualFlags;
                m.flag_a += DualFlags;
                m.flag_b += DualFlags;
              end
              stream.push_back(m);
            end
            if (i.mop.op inside {MOP_DONE, MOP_FAIL}) return;
          end
        end
        SEQ_CALL: begin
          follow = 1'b0;
          if (!(i.skip_zero && digit == 0)) begin
            stack.push_back(pc + 1);
            next = i.target;
          end
        end
        SEQ_RET: begin
          follow = 1'b0;
          next   = stack.pop_back();
        end
        SEQ_SET: loops[i.loop_sel] = i.imm[15] ? count : int'(i.imm[LOOP_W-1:0]);
        SEQ_PAIR: pair = i.imm[15] ? pair + 1 : int'(i.imm[PAIR_SLOT_W-1:0]);
        SEQ_EXP_INIT: pos = i.imm;
        SEQ_EXP_STEP: begin
          follow = 1'b0;
          e = hbv_exp_rom(EXP_ADDR_W'(pos));
          if (e.stop) begin
            next = i.target;
          end else begin
            pos++;
            digit = e.digit;
            loops[0] = (e.squarings == 0) ? 0 : e.squarings - 1;
          end
        end
        SEQ_BRANCH: begin
          follow = 1'b0;
          if (flag == i.imm[0]) next = i.target;
        end
        default: ;
      endcase
      if (follow && i.next == NEXT_JUMP) next = i.target;
      if (follow && i.next == NEXT_LOOP && loops[i.loop_sel] != 0) begin
        loops[i.loop_sel]--;
        next = i.target;
      end
      pc = next;
    end
    $fatal(1, "model did not finish");
  endtask

  // DEVICE UNDER TEST
  logic                                       start_valid;
  logic                                       start_ready;
  hbv_start_t                                 start;
  logic          [                  PC_W-1:0] start_pc;
  logic                                       flush_valid;
  logic          [                 CTX_W-1:0] flush_ctx;
  logic          [          MAX_CONTEXTS-1:0] idle;
  logic          [                  PC_W-1:0] rom_addr;
  logic          [            EXP_ADDR_W-1:0] exp_addr;
  logic                                       mop_valid;
  hbv_mop_push_t                              mop;
  logic          [          MAX_CONTEXTS-1:0] mop_space;
  logic          [MAX_CONTEXTS*NUM_FLAGS-1:0] flags;
  logic          [          MAX_CONTEXTS-1:0] flag_busy;
  logic          [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;

  hbv_seq_core #(
      .StackDepth    (3),
      .DualRegOffset (DualRegs),
      .DualFlagOffset(DualFlags)
  ) u_core (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_i      (start),
      .start_pc_i   (start_pc),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx),
      .idle_o       (idle),
      .rom_addr_o   (rom_addr),
      .rom_data_i   (test_rom(rom_addr)),
      .exp_addr_o   (exp_addr),
      .exp_entry_i  (hbv_exp_rom(exp_addr)),
      .mop_valid_o  (mop_valid),
      .mop_o        (mop),
      .mop_space_i  (mop_space),
      .flags_i      (flags),
      .flag_busy_i  (flag_busy),
      .lb_valid_i   (lb_valid),
      .page_map_i   (PageMap)
  );

  // SCHEDULER STAND-IN: queues that drain at random, random flag-writer activity
  int unsigned queue_count[MAX_CONTEXTS];
  logic        busy_q     [MAX_CONTEXTS];
  logic        flag_value [MAX_CONTEXTS];
  logic        lb_ready   [MAX_CONTEXTS];
  hbv_mop_t    received   [MAX_CONTEXTS] [$];
  int unsigned errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        queue_count[c] = 0;
        busy_q[c] = 1'b0;
      end
      mop_space <= '1;
      flag_busy <= '0;
    end else begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (queue_count[c] != 0 && $urandom_range(99) < 30) queue_count[c]--;
      end
      if (mop_valid) begin
        if (!mop_space[mop.ctx]) begin
          $display("ERROR push to context %0d without space", mop.ctx);
          errors++;
        end
        if (mop.mop.op == MOP_MOV && mop.mop.dst.index inside {3, 4} && !lb_ready[mop.ctx]) begin
          $display("ERROR context %0d passed its load-buffer wait early", mop.ctx);
          errors++;
        end
        queue_count[mop.ctx]++;
        received[mop.ctx].push_back(mop.mop);
      end
      if (flush_valid) queue_count[flush_ctx] = 0;
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if ($urandom_range(99) < 10) busy_q[c] = !busy_q[c];
        mop_space[c] <= queue_count[c] < QueueDepth;
        flag_busy[c] <= busy_q[c];
      end
    end
  end

  // While a flag writer is pending the flag shows the wrong value, so an early read takes the
  // wrong branch.
  always_comb begin
    flags = '0;
    lb_valid = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      flags[c*NUM_FLAGS+BranchFlag] = flag_busy[c] ? !flag_value[c] : flag_value[c];
      lb_valid[c*LB_SLOTS+8] = lb_ready[c];
      lb_valid[c*LB_SLOTS+9] = lb_ready[c];
    end
  end

  // SCALAR REGISTER
  // Two more cores run the scalar program, with windows of 1 and 2 bits and strides of 3 and 8.
  // The scalar port is driven as the DRBG drives it, and each case has its own cycle limit.
  localparam int unsigned ScalarCores = 2;
  localparam int unsigned ScalarLimit = 3000;
  localparam int unsigned ScalarStall = 100;  // cycles a started context must wait without a scalar
  localparam int unsigned ScalarContexts[2] = '{2, 5};
  localparam int unsigned OverwriteContext = 7;

  function automatic int unsigned scalar_width(int unsigned core);
    return core + 1;
  endfunction

  function automatic int unsigned scalar_stride(int unsigned core);
    return (core == 0) ? 3 : 8;
  endfunction

  function automatic int unsigned scalar_windows(int unsigned core);
    return SCALAR_W / scalar_width(core);
  endfunction

  logic                                       sc_start_valid [ScalarCores];
  logic                                       sc_start_ready [ScalarCores];
  hbv_start_t                                 sc_start       [ScalarCores];
  logic                                       sc_flush_valid [ScalarCores];
  logic          [                 CTX_W-1:0] sc_flush_ctx   [ScalarCores];
  logic          [          MAX_CONTEXTS-1:0] sc_idle        [ScalarCores];
  logic          [                  PC_W-1:0] sc_rom_addr    [ScalarCores];
  logic          [            EXP_ADDR_W-1:0] sc_exp_addr    [ScalarCores];
  logic                                       sc_mop_valid   [ScalarCores];
  hbv_mop_push_t                              sc_mop         [ScalarCores];
  logic                                       sc_scalar_valid[ScalarCores];
  hbv_scalar_rsp_t                            sc_scalar      [ScalarCores];
  logic                                       sc_lock        [ScalarCores];

  hbv_seq_core #(
      .StackDepth   (1),
      .HasScalar    (1'b1),
      .ScalarWindowW(1),
      .ScalarStride (3)
  ) u_scalar1 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_valid_i (sc_start_valid[0]),
      .start_ready_o (sc_start_ready[0]),
      .start_i       (sc_start[0]),
      .start_pc_i    (PC_W'(L_SCALAR)),
      .flush_valid_i (sc_flush_valid[0]),
      .flush_ctx_i   (sc_flush_ctx[0]),
      .idle_o        (sc_idle[0]),
      .rom_addr_o    (sc_rom_addr[0]),
      .rom_data_i    (test_rom(sc_rom_addr[0])),
      .exp_addr_o    (sc_exp_addr[0]),
      .exp_entry_i   (hbv_exp_rom(sc_exp_addr[0])),
      .mop_valid_o   (sc_mop_valid[0]),
      .mop_o         (sc_mop[0]),
      .mop_space_i   ('1),
      .flags_i       ('0),
      .flag_busy_i   ('0),
      .lb_valid_i    ('0),
      .page_map_i    (PageMap),
      .scalar_valid_i(sc_scalar_valid[0]),
      .scalar_i      (sc_scalar[0])
  );

  hbv_seq_core #(
      .StackDepth   (1),
      .HasScalar    (1'b1),
      .ScalarWindowW(2),
      .ScalarStride (8)
  ) u_scalar2 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_valid_i (sc_start_valid[1]),
      .start_ready_o (sc_start_ready[1]),
      .start_i       (sc_start[1]),
      .start_pc_i    (PC_W'(L_SCALAR)),
      .flush_valid_i (sc_flush_valid[1]),
      .flush_ctx_i   (sc_flush_ctx[1]),
      .idle_o        (sc_idle[1]),
      .rom_addr_o    (sc_rom_addr[1]),
      .rom_data_i    (test_rom(sc_rom_addr[1])),
      .exp_addr_o    (sc_exp_addr[1]),
      .exp_entry_i   (hbv_exp_rom(sc_exp_addr[1])),
      .mop_valid_o   (sc_mop_valid[1]),
      .mop_o         (sc_mop[1]),
      .mop_space_i   ('1),
      .flags_i       ('0),
      .flag_busy_i   ('0),
      .lb_valid_i    ('0),
      .page_map_i    (PageMap),
      .scalar_valid_i(sc_scalar_valid[1]),
      .scalar_i      (sc_scalar[1])
  );

  function automatic logic scalar_held(int unsigned core, int unsigned ctx);
    return (core == 0) ? u_scalar1.scalar_valid_q[ctx] : u_scalar2.scalar_valid_q[ctx];
  endfunction

  // Expected pushes of the scalar program for one scalar.
  function automatic void scalar_model(int unsigned core, logic [SCALAR_W-1:0] value,
                                       ref hbv_mop_t stream[$]);
    int unsigned width;
    int unsigned stride;
    width  = scalar_width(core);
    stride = scalar_stride(core);
    stream.delete();
    stream.push_back(test_rom(PC_W'(L_SCALAR)).mop);
    for (int unsigned k = 0; k < scalar_windows(core); k++) begin
      hbv_mop_t    m;
      int unsigned digit;
      digit = int'((value >> (SCALAR_W - width * (k + 1))) & ((64'd1 << width) - 1));
      m = test_rom(PC_W'(L_SCALAR + 4)).mop;
      m.dst.index = m.dst.index + OPND_INDEX_W'(digit * stride);
      m.src_a.index = m.src_a.index + OPND_INDEX_W'(digit * stride);
      stream.push_back(m);
      if (digit != 0) stream.push_back(test_rom(PC_W'(L_SCALAR + 5)).mop);
    end
    stream.push_back(test_rom(PC_W'(L_SCALAR + 7)).mop);
  endfunction

  // Pushes of the scalar cores. At the move of window k the valid bit must still be set, except
  // after the last window, whose step clears it.
  hbv_mop_t    sc_received[ScalarCores][MAX_CONTEXTS][$];
  int unsigned sc_window  [ScalarCores][MAX_CONTEXTS];

  always @(posedge clk) begin
    for (int unsigned core = 0; core < ScalarCores; core++) begin
      if (rst_n && sc_mop_valid[core]) begin
        int unsigned c;
        c = int'(sc_mop[core].ctx);
        sc_received[core][c].push_back(sc_mop[core].mop);
        if (sc_mop[core].mop.op == MOP_MOV && sc_mop[core].mop.dst.index != '0) begin
          if (scalar_held(core, c) != (sc_window[core][c] + 1 < scalar_windows(core))) begin
            $display("ERROR scalar core %0d context %0d: valid bit %0b at window %0d", core, c,
                     scalar_held(core, c), sc_window[core][c]);
            errors++;
          end
          sc_window[core][c]++;
        end
      end
    end
  end

  // Each core's ports are shared by its contexts, so each handshake holds the core's lock.
  task automatic sc_take(int unsigned core);
    while (sc_lock[core]) @(posedge clk);
    sc_lock[core] = 1'b1;
    @(negedge clk);
  endtask

  task automatic sc_write(int unsigned core, int unsigned ctx, logic [SCALAR_W-1:0] value,
                          logic fail);
    sc_take(core);
    sc_scalar_valid[core] = 1'b1;
    sc_scalar[core] = '{ctx: CTX_W'(ctx), gen: '0, fail: fail, scalar: value};
    @(negedge clk);
    sc_scalar_valid[core] = 1'b0;
    sc_lock[core] = 1'b0;
  endtask

  task automatic sc_run_start(int unsigned core, int unsigned ctx);
    sc_take(core);
    sc_received[core][ctx].delete();
    sc_window[core][ctx] = 0;
    sc_start_valid[core] = 1'b1;
    sc_start[core] = '{
        ctx: CTX_W'(ctx),
        gen: '0,
        routine: RT_G1_BATCH_KEY,
        count: '0,
        kfmt_affine: 1'b0,
        pair: '0
    };
    do @(posedge clk); while (!sc_start_ready[core]);
    @(negedge clk);
    sc_start_valid[core] = 1'b0;
    sc_lock[core] = 1'b0;
  endtask

  task automatic sc_run_flush(int unsigned core, int unsigned ctx);
    sc_take(core);
    sc_flush_valid[core] = 1'b1;
    sc_flush_ctx[core] = CTX_W'(ctx);
    @(negedge clk);
    sc_flush_valid[core] = 1'b0;
    sc_lock[core] = 1'b0;
  endtask

  task automatic sc_wait_idle(int unsigned core, int unsigned ctx, output logic ok);
    int unsigned waited;
    waited = 0;
    while (!sc_idle[core][ctx] && waited < ScalarLimit) begin
      @(posedge clk);
      waited++;
    end
    ok = sc_idle[core][ctx];
    repeat (2) @(posedge clk);
  endtask

  typedef enum int unsigned {
    SCALAR_FIRST,        // written before the start
    SCALAR_LATE,         // written while the routine waits for it
    SCALAR_FAIL_FIRST,   // a failure response, ignored, then the scalar
    SCALAR_FLUSH_IDLE,   // written, flushed before the start, then written again late
    SCALAR_FLUSH_LADDER  // flushed in mid-ladder, then a clean run
  } scalar_mode_e;

  // One case on one context. Every check failure is reported, and the case counts once.
  task automatic scalar_case(int unsigned core, int unsigned ctx, logic [SCALAR_W-1:0] value,
                             scalar_mode_e mode);
    hbv_mop_t expected[$];
    logic     ok;
    logic     idle_ok;
    string    name;
    name = $sformatf("scalar core %0d context %0d %s %h", core, ctx, mode.name(), value);
    ok = 1'b1;
    scalar_model(core, value, expected);
    if (scalar_held(core, ctx)) begin
      $display("FAIL %s: valid before the write", name);
      ok = 1'b0;
    end

    if (mode == SCALAR_FAIL_FIRST) begin
      sc_write(core, ctx, ~value, 1'b1);
      repeat (2) @(posedge clk);
      if (scalar_held(core, ctx)) begin
        $display("FAIL %s: a failure response set the valid bit", name);
        ok = 1'b0;
      end
    end
    if (mode == SCALAR_FLUSH_IDLE) begin
      sc_write(core, ctx, ~value, 1'b0);
      repeat (2) @(posedge clk);
      sc_run_flush(core, ctx);
      repeat (2) @(posedge clk);
      if (scalar_held(core, ctx)) begin
        $display("FAIL %s: valid after a flush", name);
        ok = 1'b0;
      end
    end

    if (mode inside {SCALAR_FIRST, SCALAR_FAIL_FIRST, SCALAR_FLUSH_LADDER}) begin
      sc_write(core, ctx, value, 1'b0);
      repeat ($urandom_range(20)) @(posedge clk);
      if (!scalar_held(core, ctx)) begin
        $display("FAIL %s: not valid after the write", name);
        ok = 1'b0;
      end
    end
    sc_run_start(core, ctx);

    if (mode inside {SCALAR_LATE, SCALAR_FLUSH_IDLE}) begin
      repeat (ScalarStall) @(posedge clk);
      if (sc_received[core][ctx].size() != 1 || sc_idle[core][ctx]) begin
        $display("FAIL %s: %0d pushes before the scalar, the marker alone expected", name,
                 sc_received[core][ctx].size());
        ok = 1'b0;
      end
      sc_write(core, ctx, value, 1'b0);
    end

    if (mode == SCALAR_FLUSH_LADDER) begin
      while (sc_window[core][ctx] < scalar_windows(core) / 2) @(posedge clk);
      sc_run_flush(core, ctx);
      repeat (4) @(posedge clk);
      if (!sc_idle[core][ctx] || scalar_held(core, ctx)) begin
        $display("FAIL %s: idle %0b, valid %0b after a flush in mid-ladder", name,
                 sc_idle[core][ctx], scalar_held(core, ctx));
        ok = 1'b0;
      end
      sc_write(core, ctx, value, 1'b0);
      sc_run_start(core, ctx);
    end

    sc_wait_idle(core, ctx, idle_ok);
    if (!idle_ok) begin
      $display("FAIL %s: no end within %0d cycles", name, ScalarLimit);
      ok = 1'b0;
      sc_run_flush(core, ctx);
    end else if (!same_stream(sc_received[core][ctx], expected)) begin
      $display("FAIL %s: %0d macro-operations, %0d expected", name,
               sc_received[core][ctx].size(), expected.size());
      ok = 1'b0;
    end
    if (scalar_held(core, ctx)) begin
      $display("FAIL %s: valid after the routine", name);
      ok = 1'b0;
    end
    if (ok) passed++;
    else failed++;
  endtask

  // Two contexts of one core hold different scalars at once.
  task automatic scalar_pair_case(int unsigned core, logic [SCALAR_W-1:0] first,
                                  logic [SCALAR_W-1:0] second);
    hbv_mop_t expected[2][$];
    logic     ok;
    logic     idle_ok;
    ok = 1'b1;
    scalar_model(core, first, expected[0]);
    scalar_model(core, second, expected[1]);
    sc_write(core, ScalarContexts[0], first, 1'b0);
    sc_write(core, ScalarContexts[1], second, 1'b0);
    sc_run_start(core, ScalarContexts[1]);
    sc_run_start(core, ScalarContexts[0]);
    for (int unsigned k = 0; k < 2; k++) begin
      sc_wait_idle(core, ScalarContexts[k], idle_ok);
      if (!idle_ok || !same_stream(sc_received[core][ScalarContexts[k]], expected[k]) ||
          scalar_held(core, ScalarContexts[k])) begin
        $display("FAIL scalar core %0d context %0d of a pair: ended %0b, %0d macro-operations",
                 core, ScalarContexts[k], idle_ok, sc_received[core][ScalarContexts[k]].size());
        ok = 1'b0;
      end
    end
    if (ok) passed++;
    else failed++;
  endtask

  task automatic scalar_cases(int unsigned core);
    logic [SCALAR_W-1:0] values[$];
    values = '{
        64'h0,
        '1,
        64'h8000_0000_0000_0000,
        64'h8000_0000_0000_0001,
        64'h0123_4567_89ab_cdef,
        64'haaaa_aaaa_aaaa_aaaa,
        64'h5555_5555_5555_5555,
        64'h0000_0000_ffff_ffff
    };
    repeat (4) values.push_back({$urandom, $urandom});
    foreach (values[k]) begin
      scalar_case(core, ScalarContexts[k%2], values[k], scalar_mode_e'(k % 5));
    end
    scalar_pair_case(core, {$urandom, $urandom}, {$urandom, $urandom});
  endtask

  // RUNS
  int unsigned passed;
  int unsigned failed;
  logic        start_lock;

  // WATCHDOG
  // Progress is a push or a finished run. A good run goes quiet at most while every context
  // waits for its load buffer (up to 300 cycles), so the limit leaves a wide margin.
  localparam int unsigned StallLimit = 2000;
  int unsigned stall_cycles = 0;
  int unsigned stall_longest = 0;
  int unsigned runs_seen = 0;

  always @(posedge clk) begin
    if (!rst_n || mop_valid || sc_mop_valid[0] || sc_mop_valid[1] || passed + failed != runs_seen)
      stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    runs_seen <= passed + failed;
    if (stall_cycles > stall_longest) stall_longest <= stall_cycles;
    if (stall_cycles >= StallLimit)
      $fatal(1, "watchdog: no push and no finished run for %0d cycles", StallLimit);
  end

  task automatic drive_start(int unsigned ctx, int unsigned count);
    while (start_lock) @(posedge clk);
    start_lock = 1'b1;
    @(negedge clk);
    start_valid = 1'b1;
    start = '{
        ctx: CTX_W'(ctx),
        gen: '0,
        routine: RT_G2_SCREEN,
        count: COUNT_W'(count),
        kfmt_affine: 1'b0,
        pair: '0
    };
    start_pc = PC_W'(L_MAIN);
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 1'b0;
    start_lock  = 1'b0;
  endtask

  task automatic drive_flush(int unsigned ctx);
    while (start_lock) @(posedge clk);
    start_lock = 1'b1;
    @(negedge clk);
    flush_valid = 1'b1;
    flush_ctx   = CTX_W'(ctx);
    @(negedge clk);
    flush_valid = 1'b0;
    start_lock  = 1'b0;
  endtask

  function automatic logic same_stream(ref hbv_mop_t got[$], ref hbv_mop_t want[$]);
    if (got.size() != want.size()) return 1'b0;
    foreach (want[k]) if (got[k] != want[k]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run(int unsigned ctx, int unsigned serial);
    hbv_mop_t expected[$];
    int unsigned count;
    logic aborted;
    count = $urandom_range(5);
    flag_value[ctx] = $urandom_range(1);
    lb_ready[ctx] = 1'b0;
    aborted = (serial % 7) == 3;
    received[ctx].delete();
    model_run(ctx, L_MAIN, count, flag_value[ctx], expected);
    drive_start(ctx, count);
    repeat ($urandom_range(300)) @(posedge clk);
    lb_ready[ctx] = 1'b1;
    if (aborted) begin
      repeat ($urandom_range(40)) @(posedge clk);
      drive_flush(ctx);
      repeat (4) @(posedge clk);
      if (idle[ctx] && received[ctx].size() <= expected.size()) passed++;
      else begin
        failed++;
        $display("FAIL run %0d context %0d: not idle after the flush", serial, ctx);
      end
    end else begin
      while (!idle[ctx]) @(posedge clk);
      repeat (2) @(posedge clk);
      if (same_stream(received[ctx], expected)) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL run %0d context %0d: %0d macro-operations, %0d expected", serial, ctx,
                 received[ctx].size(), expected.size());
      end
    end
  endtask

  initial begin
    int unsigned serial;
    int unsigned finished;
    passed = 0;
    failed = 0;
    errors = 0;
    serial = 0;
    start_lock = 1'b0;
    start_valid = 1'b0;
    start = '0;
    start_pc = '0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      flag_value[c] = 1'b0;
      lb_ready[c]   = 1'b0;
    end
    for (int unsigned core = 0; core < ScalarCores; core++) begin
      sc_start_valid[core] = 1'b0;
      sc_start[core] = '0;
      sc_flush_valid[core] = 1'b0;
      sc_flush_ctx[core] = '0;
      sc_scalar_valid[core] = 1'b0;
      sc_scalar[core] = '0;
      sc_lock[core] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // A second write into a valid register must fire the core's assertion and end the run.
    if ($test$plusargs("scalar_overwrite")) begin
      sc_write(1, OverwriteContext, 64'h8000_0000_0000_0003, 1'b0);
      sc_write(1, OverwriteContext, 64'h8000_0000_0000_0005, 1'b0);
      repeat (4) @(posedge clk);
      $display("FAIL a scalar written into a valid register went unnoticed");
      $display("%0d passed, %0d failed", 0, 1);
      $fatal(1, "sequencer test failed");
    end

    finished = 0;
    for (int unsigned w = 0; w < Contexts; w++) begin
      fork
        automatic int unsigned ctx = 2 * w + 1;
        begin
          while (serial < Runs) begin
            automatic int unsigned mine = serial;
            serial++;
            run(ctx, mine);
          end
          finished++;
        end
      join_none
    end
    for (int unsigned core = 0; core < ScalarCores; core++) begin
      fork
        automatic int unsigned mine = core;
        begin
          scalar_cases(mine);
          finished++;
        end
      join_none
    end
    wait (finished == Contexts + ScalarCores);

    if (errors != 0) begin
      failed += errors;
      $display("FAIL %0d protocol errors", errors);
    end
    $display("longest stretch without progress: %0d cycles (watchdog at %0d)", stall_longest,
             StallLimit);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer test failed");
    $finish;
  end

endmodule

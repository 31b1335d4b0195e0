// Testbench of the pairing microcode on an ideal field engine.
module tb_pair;
  import hbv_pkg::*;

  localparam int unsigned MaxWords = 4096;
  localparam int unsigned MaxCases = 32;
  localparam int unsigned PairWords = 10;  // P, Q and [|x|]Q of one pair in a record
  localparam int unsigned MaxWorkers = 4;

  // Cycle limits of one routine, from runs on this engine with about a third to spare.
  localparam longint unsigned MillerBase = 20_000;
  localparam longint unsigned MillerPerPair = 26_000;
  localparam longint unsigned FinalLimit = 90_000;
  localparam longint unsigned PageLimit = 1_000;  // the cases never wait for a released page
  localparam int unsigned UcodePorts = 1;
  localparam longint unsigned WatchdogCycles = 0;  // every routine has a deadline of its own

`include "tb_ucode_harness.svh"

  // UNIT
  logic                                          start_valid;
  logic                                          start_ready;
  hbv_start_t                                    start;
  logic            [          MAX_CONTEXTS-1:0]  idle;
  logic                                          page_req_valid;
  logic                                          page_req_ready;
  hbv_page_req_t                                 page_req;
  logic                                          page_grant_valid;
  hbv_done_t                                     page_grant;
  hbv_page_map_t                                 page_map;
  hbv_page_owner_t [            POOL_PAGES-1:0]  page_owner;

  hbv_pair u_pair (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_valid_i     (start_valid),
      .start_ready_o     (start_ready),
      .start_i           (start),
      .flush_valid_i     (flush_valid),
      .flush_ctx_i       (flush_ctx),
      .idle_o            (idle),
      .mop_valid_o       (mop_valid[0]),
      .mop_o             (mop[0]),
      .mop_space_i       (mop_space),
      .flags_i           (flags),
      .flag_busy_i       (flag_busy),
      .lb_valid_i        (lb_valid),
      .page_req_valid_i  (page_req_valid),
      .page_req_ready_o  (page_req_ready),
      .page_req_i        (page_req),
      .page_grant_valid_o(page_grant_valid),
      .page_grant_o      (page_grant),
      .page_map_o        (page_map),
      .page_owner_o      (page_owner)
  );

  // CASES
  fp_t             words      [MaxWords*32];
  int unsigned     first_word [   MaxCases];
  string           names      [   MaxCases];
  int unsigned     num_cases;

  // SEQUENCER STEPS, one context advances at most every third cycle
  longint unsigned steps      [MAX_CONTEXTS];

  always @(posedge clk) begin
    if (rst_n && u_pair.u_core.advance) steps[u_pair.u_core.ctx] <= steps[u_pair.u_core.ctx] + 1;
  end

  // SLOTS READ OVER TWO CYCLES, both sources in one register bank or both constants
  int unsigned     mul_conflicts[MAX_CONTEXTS];
  int unsigned     lin_conflicts[MAX_CONTEXTS];

  function automatic hbv_opnd_t upper(hbv_opnd_t opnd);
    return '{space: opnd.space, index: opnd.index + 1'b1};
  endfunction

  function automatic int unsigned conflicts(hbv_mop_t m);
    case (m.op)
      MOP_FP2_MUL, MOP_FP2_ADD, MOP_FP2_SUB, MOP_FP2_SEL: begin
        return int'(hbv_src_conflict(m.src_a, m.src_b)) +
            int'(hbv_src_conflict(upper(m.src_a), upper(m.src_b)));
      end
      MOP_FP2_MUL_FP: begin
        return int'(hbv_src_conflict(m.src_a, m.src_b)) +
            int'(hbv_src_conflict(upper(m.src_a), m.src_b));
      end
      MOP_MUL, MOP_MUL_SD, MOP_MUL_DBL, MOP_ADD, MOP_SUB, MOP_SEL: begin
        return int'(hbv_src_conflict(m.src_a, m.src_b));
      end
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && mop_valid[0]) begin
      if (hbv_mop_lane(mop[0].mop.op) == LANE_MUL) begin
        mul_conflicts[mop[0].ctx] <= mul_conflicts[mop[0].ctx] + conflicts(mop[0].mop);
      end else begin
        lin_conflicts[mop[0].ctx] <= lin_conflicts[mop[0].ctx] + conflicts(mop[0].mop);
      end
    end
  end

  function automatic fp_t word(int unsigned index, int unsigned offset);
    return words[first_word[index]+offset];
  endfunction

  function automatic int unsigned pair_count(int unsigned index);
    return int'(word(index, 0));
  endfunction

  function automatic hbv_status_e expected_status(int unsigned index);
    return hbv_status_e'(word(index, 1) [3:0]);
  endfunction

  function automatic int unsigned pair_base(int unsigned index, int unsigned pair);
    return 2 + PairWords * pair;
  endfunction

  function automatic int unsigned miller_base(int unsigned index);
    return 2 + PairWords * pair_count(index);
  endfunction

  // FP2 PRODUCTS
  function automatic logic fp2_equal_products(fp_t a0, fp_t a1, fp_t b0, fp_t b1, fp_t c0, fp_t c1,
                                              fp_t d0, fp_t d1);
    for (int h = 0; h < 2; h++) begin
      if (fp2_mul_half(a0, a1, b0, b1, h == 1) != fp2_mul_half(c0, c1, d0, d1, h == 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // f0..f5 of the Miller result, tower registers (a0, a1, a2) = (f0, f2, f4), (b0, b1, b2) = (f1, f3, f5)
  function automatic int unsigned miller_reg(int unsigned k);
    return (k % 2 == 0) ? 12 + k : 17 + k;
  endfunction

  // f0..f5 of the final value, coefficient k in register pair 2k
  function automatic int unsigned final_reg(int unsigned k);
    return 2 * k;
  endfunction

  // The Miller value may differ from the model by a factor in Fp2, which the final exponentiation
  // removes, so the check is h_k e_0 = h_0 e_k for every coefficient.
  function automatic logic miller_matches(int unsigned ctx, int unsigned index);
    fp_t h[12];
    fp_t e[12];
    for (int unsigned k = 0; k < 6; k++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        h[2*k+half] = u_exec.regs[ctx][miller_reg(k)+half];
        e[2*k+half] = word(index, miller_base(index) + 2 * k + half);
      end
    end
    if (h[0] == '0 && h[1] == '0) return 1'b0;
    for (int unsigned k = 1; k < 6; k++) begin
      if (!fp2_equal_products(h[2*k], h[2*k+1], e[0], e[1], h[0], h[1], e[2*k], e[2*k+1])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic final_matches(int unsigned ctx, int unsigned index);
    for (int unsigned k = 0; k < 6; k++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (u_exec.regs[ctx][final_reg(k)+half] != word(index, miller_base(index) + 12 + 2 * k + half))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // T of the pair, homogeneous projective, against [|x|]Q from the model
  function automatic logic point_matches(int unsigned slot, int unsigned index, int unsigned pair);
    fp_t z[2];
    int unsigned base;
    base = pair_base(index, pair) + 6;
    z[0] = u_exec.pair_store[slot][PW_TZ];
    z[1] = u_exec.pair_store[slot][PW_TZ+1];
    if (z[0] == '0 && z[1] == '0) return 1'b0;
    for (int unsigned c = 0; c < 2; c++) begin
      fp_t expected[2];
      for (int h = 0; h < 2; h++) begin
        expected[h] = fp2_mul_half(word(index, base + 2 * c), word(index, base + 2 * c + 1), z[0],
                                   z[1], h == 1);
        if (expected[h] != u_exec.pair_store[slot][2*c+h]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check(logic ok, string what, int unsigned index, int unsigned ctx);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL case %0d (%s) context %0d: %s", index, names[index], ctx, what);
    end
  endtask

  // HANDSHAKES
  task automatic start_routine(int unsigned ctx, hbv_routine_e routine, int unsigned count);
    take_lock();
    start_valid = 1'b1;
    start = '{
        ctx: CTX_W'(ctx),
        gen: '0,
        routine: routine,
        count: COUNT_W'(count),
        kfmt_affine: 1'b0,
        pair: '0
    };
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 1'b0;
    start_lock = 1'b0;
  endtask

  task automatic request_pages(int unsigned ctx, int unsigned pairs);
    logic [PAGE_COUNT_W-1:0] pages;
    pages = hbv_pages_for(COUNT_W'(pairs - 1));
    if (pages == '0) return;
    deadline[ctx] = cycles + PageLimit;
    activity[ctx] = "page request";
    take_lock();
    page_req_valid = 1'b1;
    page_req = '{ctx: CTX_W'(ctx), gen: '0, pages: pages};
    do @(posedge clk); while (!page_req_ready);
    @(negedge clk);
    page_req_valid = 1'b0;
    start_lock = 1'b0;
    while (!(page_grant_valid && page_grant.ctx == CTX_W'(ctx))) @(posedge clk);
    @(negedge clk);
    deadline[ctx] = 0;
  endtask

  task automatic flush_context(int unsigned ctx);
    send_flush(ctx);
    while (!idle[ctx]) @(posedge clk);
  endtask

  task automatic run_routine(int unsigned ctx, hbv_routine_e routine, int unsigned count,
                             longint unsigned limit, output longint unsigned spent);
    int unsigned barriers;
    longint unsigned begin_cycle;
    barriers = u_exec.barriers[ctx];
    begin_cycle = cycles;
    deadline[ctx] = cycles + limit;
    activity[ctx] = routine.name();
    start_routine(ctx, routine, count);
    while (u_exec.barriers[ctx] == barriers) @(posedge clk);
    deadline[ctx] = 0;
    spent = cycles - begin_cycle;
  endtask

  // Pairs go into their physical slots as the earlier phases would leave them.
  task automatic write_pairs(int unsigned ctx, int unsigned index);
    for (int unsigned k = 0; k < pair_count(index); k++) begin
      int unsigned slot;
      int unsigned base;
      slot = int'(hbv_pair_slot(CTX_W'(ctx), PAIR_SLOT_W'(k), page_map));
      base = pair_base(index, k);
      for (int unsigned w = 0; w < 6; w++) u_exec.pair_store[slot][w] = {$urandom, $urandom};
      u_exec.pair_store[slot][PW_PX] = word(index, base);
      u_exec.pair_store[slot][PW_PY] = word(index, base + 1);
      for (int unsigned w = 0; w < 4; w++) u_exec.pair_store[slot][PW_QX+w] = word(index, base + 2 + w);
    end
  endtask

  // One job: pages, pairs, Miller loop, final exponentiation and the test for one.
  task automatic run_case(int unsigned index, int unsigned ctx, logic report);
    longint unsigned miller_cycles;
    longint unsigned final_cycles;
    longint unsigned miller_steps;
    int unsigned miller_products;
    int unsigned miller_linear;
    int unsigned miller_mops;
    int unsigned miller_mul_conflicts;
    int unsigned miller_lin_conflicts;
    hbv_status_e status;
    int unsigned count;
    count = pair_count(index);
    u_exec.clear_context(ctx);
    request_pages(ctx, count);
    write_pairs(ctx, index);
    steps[ctx] = 0;
    mul_conflicts[ctx] = 0;
    lin_conflicts[ctx] = 0;

    run_routine(ctx, RT_PAIR_MILLER, count, MillerBase + MillerPerPair * count, miller_cycles);
    status = u_exec.barrier_fail[ctx] ? u_exec.barrier_status[ctx] : ST_OK;
    if (expected_status(index) == ST_INFINITY) begin
      check(status == ST_INFINITY, $sformatf("Miller loop status %s", status.name()), index, ctx);
      flush_context(ctx);
      return;
    end
    check(status == ST_OK, $sformatf("Miller loop status %s", status.name()), index, ctx);
    check(miller_matches(ctx, index), "f after the Miller loop", index, ctx);
    for (int unsigned k = 0; k < count; k++) begin
      check(point_matches(int'(hbv_pair_slot(CTX_W'(ctx), PAIR_SLOT_W'(k), page_map)), index, k),
            $sformatf("T of pair %0d", k), index, ctx);
    end
    miller_products = u_exec.products[ctx];
    miller_linear = u_exec.linear[ctx];
    miller_mops = u_exec.mops[ctx];
    miller_steps = steps[ctx];
    miller_mul_conflicts = mul_conflicts[ctx];
    miller_lin_conflicts = lin_conflicts[ctx];

    run_routine(ctx, RT_PAIR_FINAL, count, FinalLimit, final_cycles);
    status = u_exec.barrier_fail[ctx] ? u_exec.barrier_status[ctx] : ST_OK;
    check(status == expected_status(index), $sformatf("final status %s", status.name()), index, ctx);
    check(final_matches(ctx, index), "f after the final exponentiation", index, ctx);
    if (report) begin
      $display("%0d pairs, context %0d: Miller loop %0d cycles (%0d per bit), %0d sequencer steps (%0d per bit), %0d macro-operations, %0d products, %0d linear slots, read over two cycles %0d products and %0d linear slots",
               count, ctx, miller_cycles, miller_cycles / 63, miller_steps, miller_steps / 63,
               miller_mops, miller_products, miller_linear, miller_mul_conflicts,
               miller_lin_conflicts);
      $display("%0d pairs, context %0d: final exponentiation %0d cycles, %0d sequencer steps, %0d macro-operations, %0d products, %0d linear slots, read over two cycles %0d products and %0d linear slots",
               count, ctx, final_cycles, steps[ctx] - miller_steps, u_exec.mops[ctx] - miller_mops,
               u_exec.products[ctx] - miller_products, u_exec.linear[ctx] - miller_linear,
               mul_conflicts[ctx] - miller_mul_conflicts, lin_conflicts[ctx] - miller_lin_conflicts);
    end
    flush_context(ctx);
  endtask

  // A job flushed in the middle of its Miller loop, then a clean run of it in the same context.
  task automatic run_flush(int unsigned index, int unsigned ctx);
    u_exec.clear_context(ctx);
    request_pages(ctx, pair_count(index));
    write_pairs(ctx, index);
    start_routine(ctx, RT_PAIR_MILLER, pair_count(index));
    repeat (5000) @(posedge clk);
    flush_context(ctx);
    check(idle[ctx] && u_exec.queue[ctx].size() == 0 && u_exec.barriers[ctx] == 0,
          "flush in mid-loop leaves the context idle", index, ctx);
    run_case(index, ctx, 1'b0);
  endtask

  task automatic worker(int unsigned ctx, logic report);
    int unsigned index;
    forever begin
      if (next_case >= num_cases) break;
      index = next_case;
      next_case++;
      run_case(index, ctx, report || index < 2);
    end
  endtask

  initial begin
    string dir;
    int fd;
    int unsigned total;
    int unsigned finished;
    int unsigned workers;
    logic report;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    if (!$value$plusargs("workers=%d", workers)) workers = MaxWorkers;
    report = $test$plusargs("report");
    $readmemh({dir, "/cases.hex"}, words);
    fd = $fopen({dir, "/case_names.txt"}, "r");
    if (fd == 0) $fatal(1, "no case names in %s", dir);
    num_cases = 0;
    total = 0;
    while (!$feof(fd) && num_cases < MaxCases) begin
      string line;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2) continue;
      names[num_cases] = line.substr(0, line.len() - 2);
      first_word[num_cases] = total;
      total += 2 + PairWords * int'(words[total]) + 24;
      num_cases++;
    end
    $fclose(fd);
    if (num_cases == 0) $fatal(1, "no cases in %s", dir);

    start_valid = 1'b0;
    start = '0;
    page_req_valid = 1'b0;
    page_req = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      steps[c] = 0;
      mul_conflicts[c] = 0;
      lin_conflicts[c] = 0;
    end
    for (int unsigned k = 0; k < NUM_CONSTS; k++) loaded_consts[k] = '0;
    reset_engine();

    if ($test$plusargs("flush")) run_flush(1, 9);

    finished = 0;
    for (int unsigned w = 0; w < workers; w++) begin
      fork
        automatic int unsigned ctx = 4 * w + 1;
        begin
          worker(ctx, report);
          finished++;
        end
      join_none
    end
    wait (finished == workers);

    report_engine();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pairing unit test failed");
    $finish;
  end

endmodule

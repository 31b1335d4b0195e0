// Testbench of the map and g2 microcode on an ideal field engine.
module tb_map;
  import hbv_pkg::*;

  localparam int unsigned RecordWords = 32;
  localparam int unsigned MaxCases = 96;
  localparam int unsigned Workers = 4;
  localparam int unsigned UcodePorts = 2;
  localparam longint unsigned WatchdogCycles = 700_000;  // the run takes about 315,000 cycles

  // record layout written by gen_map_vectors.py
  localparam int unsigned RecFlags = 8;
  localparam int unsigned RecPoints = 9;  // Q0, Q1, sum: x0 x1 y0 y1 each
  localparam int unsigned RecOut = 21;
  localparam int unsigned RecPairQ = 25;  // Montgomery x0 x1 y0 y1 of the hash
  localparam int unsigned RecInjected = 25;  // kernel x' then y', in the isogeny kernel record
  localparam int unsigned SigWords = 16;
  localparam int unsigned KeyWords = 8;
  localparam int unsigned SigSlot = 8;
  localparam fp_t Filler = fp_t'({12{32'hdeadbeef}});

  // G1 record layout written by gen_map_vectors.py
  localparam int unsigned G1RecordWords = 16;
  localparam int unsigned G1RecFlags = 4;
  localparam int unsigned G1RecImages = 5;  // x, y of each image
  localparam int unsigned G1Opposite = 2;  // flag bit

  // Cycle limits of one case, about twice the longest on seed 1 (a key takes about 130 cycles)
  localparam longint unsigned G1CaseCycles = 20_000;
  localparam longint unsigned SetupCycles = 90_000;
  localparam longint unsigned MapCaseCycles = 100_000;
  localparam longint unsigned SigCaseCycles = 40_000;
  localparam longint unsigned KeyCaseCycles = 1_000;

  // pair numbers of the hash and signature pair cases, private slots and pool pages
  localparam int unsigned HashPairs[3] = '{1, 2, 17};
  localparam int unsigned SigPairs[2] = '{0, 26};
  localparam int unsigned KeyPairs[3] = '{1, 3, 40};

`include "tb_ucode_harness.svh"

  // MICROCODE UNITS
  logic                             map_start_valid;
  logic                             map_start_ready;
  hbv_start_t                       map_start;
  logic                             g2_start_valid;
  logic                             g2_start_ready;
  hbv_start_t                       g2_start;
  logic          [MAX_CONTEXTS-1:0] map_idle;
  logic          [MAX_CONTEXTS-1:0] g2_idle;
  hbv_page_map_t                    page_map;

  // Every context holds all 16 pages in its own order, and the four workers' contexts
  // (0, 5, 10, 15) map their first pages to different ones.
  for (genvar c = 0; c < MAX_CONTEXTS; c++) begin : g_pages
    for (genvar k = 0; k < POOL_PAGES; k++) begin : g_page
      assign page_map[c][k] = PAGE_W'(c ^ k);
    end
  end

  hbv_map u_map (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_valid_i(map_start_valid),
      .start_ready_o(map_start_ready),
      .start_i      (map_start),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx),
      .idle_o       (map_idle),
      .mop_valid_o  (mop_valid[0]),
      .mop_o        (mop[0]),
      .mop_space_i  (mop_space & ~map_hold),
      .flags_i      (flags),
      .flag_busy_i  (flag_busy),
      .lb_valid_i   (lb_valid),
      .page_map_i   (page_map)
  );

  hbv_g2 u_g2 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_valid_i(g2_start_valid),
      .start_ready_o(g2_start_ready),
      .start_i      (g2_start),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx),
      .idle_o       (g2_idle),
      .mop_valid_o  (mop_valid[1]),
      .mop_o        (mop[1]),
      .mop_space_i  (mop_space),
      .flags_i      (flags),
      .flag_busy_i  (flag_busy),
      .lb_valid_i   (lb_valid),
      .page_map_i   (page_map),
      .scalar_valid_i(1'b0),
      .scalar_i      ('0)
  );

  // CASES
  fp_t             cases      [  MaxCases*RecordWords];
  string           names      [              MaxCases];
  fp_t             sigs       [     MaxCases*SigWords];
  fp_t             minus_g1   [                     2];
  fp_t             keys       [     MaxCases*KeyWords];
  string           key_names  [              MaxCases];
  int unsigned     num_keys;
  string           sig_names  [              MaxCases];
  int unsigned     num_sigs;
  int unsigned     num_cases;
  fp_t             g1_cases   [MaxCases*G1RecordWords];
  string           g1_names   [              MaxCases];
  int unsigned     num_g1;
  longint unsigned g1_longest;
  longint unsigned longest     [3];  // map, signature and key cases

  function automatic fp_t word(int unsigned index, int unsigned offset);
    return cases[index*RecordWords+offset];
  endfunction

  // Fp2 check that (X : Y : Z) equals the affine (x, y), all Montgomery form.
  function automatic logic same_point(int unsigned ctx, int unsigned x, int unsigned y,
                                      int unsigned z, int unsigned index, int unsigned point,
                                      logic infinity);
    fp_t zv [2];
    fp_t ex [2];
    fp_t ey [2];
    fp_t pxz[2];
    fp_t pyz[2];
    zv[0] = u_exec.regs[ctx][z];
    zv[1] = u_exec.regs[ctx][z+1];
    if (infinity) return zv[0] == '0 && zv[1] == '0;
    if (zv[0] == '0 && zv[1] == '0) return 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      ex[h] = word(index, RecPoints + 4 * point + h);
      ey[h] = word(index, RecPoints + 4 * point + 2 + h);
    end
    pxz[0] = u_exec.sub_mod(u_exec.mont(ex[0], zv[0]), u_exec.mont(ex[1], zv[1]));
    pxz[1] = u_exec.add_mod(u_exec.mont(ex[0], zv[1]), u_exec.mont(ex[1], zv[0]));
    pyz[0] = u_exec.sub_mod(u_exec.mont(ey[0], zv[0]), u_exec.mont(ey[1], zv[1]));
    pyz[1] = u_exec.add_mod(u_exec.mont(ey[0], zv[1]), u_exec.mont(ey[1], zv[0]));
    return pxz[0] == u_exec.regs[ctx][x] && pxz[1] == u_exec.regs[ctx][x+1] &&
        pyz[0] == u_exec.regs[ctx][y] && pyz[1] == u_exec.regs[ctx][y+1];
  endfunction

  task automatic check(logic ok, string what, int unsigned index, int unsigned ctx);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL case %0d (%s) context %0d: %s", index, names[index], ctx, what);
    end
  endtask

  task automatic start_routine(int unsigned ctx, hbv_routine_e routine, logic on_g2,
                               int unsigned pair = 0);
    hbv_start_t start;
    take_lock();
    start = '{
        ctx: CTX_W'(ctx),
        gen: '0,
        routine: routine,
        count: '0,
        kfmt_affine: routine == RT_G1_PAIR_KEY,
        pair: PAIR_SLOT_W'(pair)
    };
    if (on_g2) begin
      g2_start_valid = 1'b1;
      g2_start = start;
    end else begin
      map_start_valid = 1'b1;
      map_start = start;
    end
    do @(posedge clk); while (!(on_g2 ? g2_start_ready : map_start_ready));
    @(negedge clk);
    map_start_valid = 1'b0;
    g2_start_valid = 1'b0;
    start_lock = 1'b0;
  endtask

  task automatic flush_context(int unsigned ctx);
    send_flush(ctx);
    while (!(map_idle[ctx] && g2_idle[ctx])) @(posedge clk);
  endtask

  task automatic wait_barrier(int unsigned ctx, int unsigned count);
    while (u_exec.barriers[ctx] < count) @(posedge clk);
  endtask

  // PAIR STORE
  function automatic int unsigned slot_of(int unsigned ctx, int unsigned pair);
    return int'(hbv_pair_slot(CTX_W'(ctx), PAIR_SLOT_W'(pair), page_map));
  endfunction

  function automatic void fill_pair(int unsigned slot);
    for (int unsigned w = 0; w < PAIR_WORDS; w++) u_exec.pair_store[slot][w] = Filler + fp_t'(w);
  endfunction

  // Words first..first+count-1 hold the expected values and every other word its filler.
  function automatic logic pair_holds(int unsigned slot, int unsigned first, fp_t expected[$]);
    for (int unsigned w = 0; w < PAIR_WORDS; w++) begin
      fp_t want;
      want = (w >= first && w < first + expected.size()) ? expected[w-first] : Filler + fp_t'(w);
      if (u_exec.pair_store[slot][w] != want) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One job: load buffer, map routine and, for full hashes, the g2 routine.
  task automatic run_case(int unsigned index, int unsigned ctx, logic report);
    int unsigned barriers;
    logic full_hash;
    int unsigned map_products;
    int unsigned map_linear;
    int unsigned pair;
    int unsigned slot;
    fp_t expected[$];
    full_hash = word(index, RecFlags) [0];
    u_exec.clear_context(ctx);
    for (int unsigned s = 0; s < 8; s++) u_exec.write_lb(ctx, s, word(index, s), 1'b0, 1'b0);
    barriers = u_exec.barriers[ctx];
    start_routine(ctx, RT_HASH_MAP, 1'b0);
    wait_barrier(ctx, barriers + 1);
    check(!u_exec.barrier_fail[ctx], "map routine failed", index, ctx);
    check(same_point(ctx, 0, 6, 10, index, 0, word(index, RecFlags) [1]), "Q0", index, ctx);
    check(same_point(ctx, 24, 30, 34, index, 1, word(index, RecFlags) [2]), "Q1", index, ctx);
    check(same_point(ctx, 48, 50, 52, index, 2, word(index, RecFlags) [3]), "Q0 + Q1", index, ctx);
    map_products = u_exec.products[ctx];
    map_linear   = u_exec.linear[ctx];
    if (report) begin
      $display("map routine: %0d macro-operations, %0d products, %0d linear operations",
               u_exec.mops[ctx], map_products, map_linear);
    end
    if (full_hash) begin
      start_routine(ctx, RT_G2_CLEAR_OUT, 1'b1);
      wait_barrier(ctx, barriers + 2);
      check(!u_exec.barrier_fail[ctx], "g2 routine failed", index, ctx);
      for (int unsigned w = 0; w < 4; w++) begin
        check(u_exec.out_words[ctx][w] == word(index, RecOut + w), $sformatf("output word %0d", w),
              index, ctx);
      end
      if (report) begin
        $display("g2 clear and output: %0d products, %0d linear operations",
                 u_exec.products[ctx] - map_products, u_exec.linear[ctx] - map_linear);
        $display("HASH_G2 total: %0d products, %0d linear operations", u_exec.products[ctx],
                 u_exec.linear[ctx]);
      end

      // the same point again, stored as Q of a pair
      pair = HashPairs[index%3];
      slot = slot_of(ctx, pair);
      fill_pair(slot);
      start_routine(ctx, RT_G2_CLEAR_PAIR, 1'b1, pair);
      wait_barrier(ctx, barriers + 3);
      check(!u_exec.barrier_fail[ctx], "g2 pair routine failed", index, ctx);
      expected = {};
      for (int unsigned w = 0; w < 4; w++) expected.push_back(word(index, RecPairQ + w));
      check(pair_holds(slot, PW_QX, expected), $sformatf("Q of pair %0d (slot %0d)", pair, slot),
            index, ctx);
    end
    flush_context(ctx);
  endtask

  // Jobs flushed in the middle of each routine leave the context idle and reusable.
  task automatic run_flush(int unsigned ctx);
    hbv_routine_e routines[3] = '{RT_HASH_MAP, RT_G2_CLEAR_OUT, RT_MAP_G1};
    for (int unit = 0; unit < 3; unit++) begin
      u_exec.clear_context(ctx);
      for (int unsigned s = 0; s < 8; s++) u_exec.write_lb(ctx, s, word(0, s), 1'b0, 1'b0);
      start_routine(ctx, routines[unit], unit == 1);
      repeat (3000) @(posedge clk);
      flush_context(ctx);
      if (map_idle[ctx] && g2_idle[ctx] && u_exec.queue[ctx].size() == 0) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL flush of context %0d in %s", ctx, routines[unit].name());
      end
    end
  endtask

  function automatic fp_t sig_word(int unsigned index, int unsigned offset);
    return sigs[index*SigWords+offset];
  endfunction

  task automatic sig_check(logic ok, string what, int unsigned index, int unsigned ctx);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL signature %0d (%s) context %0d: %s", index, sig_names[index], ctx, what);
    end
  endtask

  // The ladder leaves [x]Q in Jacobian registers 28, 30 and 32.
  function automatic logic ladder_matches(int unsigned ctx, int unsigned index);
    fp_t z [2];
    fp_t z2[2];
    fp_t z3[2];
    fp_t ex[2];
    fp_t ey[2];
    for (int unsigned h = 0; h < 2; h++) z[h] = u_exec.regs[ctx][32+h];
    if (sig_word(index, 14) [0]) return z[0] == '0 && z[1] == '0;
    if (z[0] == '0 && z[1] == '0) return 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      ex[h] = sig_word(index, 10 + h);
      ey[h] = sig_word(index, 12 + h);
    end
    for (int unsigned h = 0; h < 2; h++) z2[h] = fp2_mul_half(z[0], z[1], z[0], z[1], h == 1);
    for (int unsigned h = 0; h < 2; h++) z3[h] = fp2_mul_half(z2[0], z2[1], z[0], z[1], h == 1);
    for (int unsigned h = 0; h < 2; h++) begin
      if (fp2_mul_half(ex[0], ex[1], z2[0], z2[1], h == 1) != u_exec.regs[ctx][28+h]) return 1'b0;
      if (fp2_mul_half(ey[0], ey[1], z3[0], z3[1], h == 1) != u_exec.regs[ctx][30+h]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ISOGENY KERNEL
  // The first map is held at the isogeny until the executor has drained its context, and then
  // x', its denominator and y' are overwritten with a point of the kernel. The hold waits for
  // the last push before the isogeny, which the core made while it still saw space.
  localparam int unsigned IsoXNum = 2;
  localparam int unsigned IsoXDen = 4;
  localparam int unsigned IsoY = 12;
  localparam longint unsigned KernelWatchdog = 200_000;

  logic [MAX_CONTEXTS-1:0] kernel_armed;
  logic [MAX_CONTEXTS-1:0] map_hold;

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      map_hold[c] = kernel_armed[c] && (u_map.u_core.pc_q[c] == hbv_seq_pkg::PC_W'(u_map.L_ISO)) &&
          !(mop_valid[0] && mop[0].ctx == CTX_W'(c));
    end
  end

  task automatic run_kernel(int unsigned ctx);
    int unsigned index;
    int unsigned barriers;
    longint unsigned limit;
    logic drained;
    logic infinity_form;
    index = num_cases;
    u_exec.clear_context(ctx);
    for (int unsigned s = 0; s < 8; s++) u_exec.write_lb(ctx, s, word(index, s), 1'b0, 1'b0);
    barriers = u_exec.barriers[ctx];
    kernel_armed[ctx] = 1'b1;
    start_routine(ctx, RT_HASH_MAP, 1'b0);

    limit = cycles + KernelWatchdog;
    do begin
      @(negedge clk);
      drained = map_hold[ctx] && u_exec.queue[ctx].size() == 0;
    end while (!drained && cycles < limit);
    check(drained, "map did not reach the isogeny", index, ctx);
    for (int unsigned h = 0; h < 2; h++) begin
      u_exec.regs[ctx][IsoXNum+h] = word(index, RecInjected + h);
      u_exec.regs[ctx][IsoXDen+h] = (h == 0) ? MONT_ONE : '0;
      u_exec.regs[ctx][IsoY+h] = word(index, RecInjected + 2 + h);
    end
    kernel_armed[ctx] = 1'b0;

    wait_barrier(ctx, barriers + 1);
    check(!u_exec.barrier_fail[ctx], "map routine failed", index, ctx);
    infinity_form = u_exec.regs[ctx][0] == '0 && u_exec.regs[ctx][1] == '0 &&
        (u_exec.regs[ctx][6] != '0 || u_exec.regs[ctx][7] != '0) &&
        u_exec.regs[ctx][10] == '0 && u_exec.regs[ctx][11] == '0;
    check(infinity_form, "Q0 is not (0 : Y : 0)", index, ctx);
    check(same_point(ctx, 24, 30, 34, index, 1, word(index, RecFlags) [2]), "Q1", index, ctx);
    check(same_point(ctx, 48, 50, 52, index, 2, word(index, RecFlags) [3]), "Q0 + Q1", index, ctx);

    start_routine(ctx, RT_G2_CLEAR_OUT, 1'b1);
    wait_barrier(ctx, barriers + 2);
    check(!u_exec.barrier_fail[ctx], "g2 routine failed", index, ctx);
    for (int unsigned w = 0; w < 4; w++) begin
      check(u_exec.out_words[ctx][w] == word(index, RecOut + w), $sformatf("output word %0d", w),
            index, ctx);
    end
    flush_context(ctx);
  endtask

  // The point at infinity given straight to the subgroup check must fail it.
  task automatic run_infinity_subgroup(int unsigned ctx);
    u_exec.clear_context(ctx);
    for (int unsigned w = 48; w < 54; w++) u_exec.regs[ctx][w] = '0;
    u_exec.regs[ctx][50] = MONT_ONE;
    run_routine(ctx, RT_G2_SUBGROUP);
    if (u_exec.barrier_fail[ctx] && u_exec.barrier_status[ctx] == ST_NOT_IN_SUBGROUP) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL subgroup check of infinity: %s", u_exec.barrier_status[ctx].name());
    end
    flush_context(ctx);
  endtask

  task automatic load_signature(int unsigned index, int unsigned ctx);
    for (int unsigned h = 0; h < 2; h++) begin
      u_exec.write_lb(ctx, SigSlot + h, sig_word(index, h), sig_word(index, 2) [0], sig_word(
                      index, 2) [1]);
    end
  endtask

  task automatic run_routine(int unsigned ctx, hbv_routine_e routine, int unsigned pair = 0);
    int unsigned barriers;
    barriers = u_exec.barriers[ctx];
    start_routine(ctx, routine, 1'b1, pair);
    wait_barrier(ctx, barriers + 1);
  endtask

  // Screen, decompression and subgroup check of one compressed signature.
  task automatic run_signature(int unsigned index, int unsigned ctx, logic report);
    hbv_status_e status;
    int unsigned pair;
    int unsigned slot;
    fp_t expected[$];
    u_exec.clear_context(ctx);
    load_signature(index, ctx);
    run_routine(ctx, RT_G2_SCREEN);
    sig_check(!u_exec.barrier_fail[ctx], "screen routine failed", index, ctx);
    sig_check(u_exec.non_residue[ctx] == sig_word(index, 3) [0], "Legendre screen", index, ctx);
    sig_check(u_exec.symbols[ctx] == (sig_word(index, 2) [1] ? 0 : 1), "Legendre count", index,
              ctx);

    load_signature(index, ctx);
    run_routine(ctx, RT_G2_DECOMP);
    status = u_exec.barrier_fail[ctx] ? u_exec.barrier_status[ctx] : ST_OK;
    sig_check(status == hbv_status_e'(sig_word(index, 4) [3:0]), $sformatf(
              "decompression status %s", status.name()), index, ctx);
    if (report) begin
      $display("decompression: %0d products, %0d linear operations", u_exec.products[ctx],
               u_exec.linear[ctx]);
    end
    if (status == ST_OK) begin
      for (int unsigned w = 0; w < 4; w++) begin
        sig_check(u_exec.regs[ctx][48+w] == sig_word(index, 6 + w), $sformatf("point word %0d", w),
                  index, ctx);
      end
      sig_check(u_exec.regs[ctx][52] == MONT_ONE && u_exec.regs[ctx][53] == '0, "point Z", index,
                ctx);
      u_exec.products[ctx] = 0;
      u_exec.linear[ctx]   = 0;
      run_routine(ctx, RT_G2_SUBGROUP);
      status = u_exec.barrier_fail[ctx] ? u_exec.barrier_status[ctx] : ST_OK;
      sig_check(status == hbv_status_e'(sig_word(index, 5) [3:0]), $sformatf(
                "subgroup status %s", status.name()), index, ctx);
      sig_check(ladder_matches(ctx, index), "[x]Q", index, ctx);
      if (report) begin
        $display("subgroup check: %0d products, %0d linear operations", u_exec.products[ctx],
                 u_exec.linear[ctx]);
      end

      // The signature pair is written only when the check passes.
      pair = SigPairs[index%2];
      slot = slot_of(ctx, pair);
      fill_pair(slot);
      run_routine(ctx, RT_G2_SIG_PAIR, pair);
      status = u_exec.barrier_fail[ctx] ? u_exec.barrier_status[ctx] : ST_OK;
      sig_check(status == hbv_status_e'(sig_word(index, 5) [3:0]), $sformatf(
                "signature pair status %s", status.name()), index, ctx);
      expected = {};
      if (status == ST_OK) begin
        for (int unsigned w = 0; w < 4; w++) expected.push_back(sig_word(index, 6 + w));
        expected.push_back(minus_g1[0]);
        expected.push_back(minus_g1[1]);
      end
      sig_check(pair_holds(slot, PW_QX, expected), $sformatf(
                "signature pair %0d (slot %0d)", pair, slot), index, ctx);
    end
    flush_context(ctx);
  endtask

  // A trusted affine key checked on the curve and stored as P, as builds without G1 do.
  task automatic run_key(int unsigned index, int unsigned ctx);
    hbv_status_e status;
    int unsigned pair;
    int unsigned slot;
    fp_t expected[$];
    fp_t record[KeyWords];
    for (int unsigned w = 0; w < KeyWords; w++) record[w] = keys[index*KeyWords+w];
    u_exec.clear_context(ctx);
    u_exec.write_lb(ctx, SigSlot, record[0], 1'b0, record[2][0]);
    u_exec.write_lb(ctx, SigSlot + 1, record[1], 1'b0, record[2][0]);
    pair = KeyPairs[index%3];
    slot = slot_of(ctx, pair);
    fill_pair(slot);
    run_routine(ctx, RT_G1_PAIR_KEY, pair);
    status   = u_exec.barrier_fail[ctx] ? u_exec.barrier_status[ctx] : ST_OK;
    expected = {};
    if (status == ST_OK) begin
      expected.push_back(record[4]);
      expected.push_back(record[5]);
    end
    if (status == hbv_status_e'(record[3][3:0]) && pair_holds(slot, PW_PX, expected)) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL key %0d (%s) context %0d: status %s, pair %0d (slot %0d)", index,
               key_names[index], ctx, status.name(), pair, slot);
    end
    flush_context(ctx);
  endtask

  // DEPENDENT CHAIN
  // Each push of the map unit extends the chains of its sources, in products and in cycles at
  // the scheduler's write-back latencies. Pushes of a context arrive in program order.
  int unsigned     chain_products  [MAX_CONTEXTS] [NUM_REGS+NUM_FLAGS];
  longint unsigned chain_cycles    [MAX_CONTEXTS] [NUM_REGS+NUM_FLAGS];
  int unsigned     longest_products[MAX_CONTEXTS];
  longint unsigned longest_cycles  [MAX_CONTEXTS];

  function automatic void clear_chain(int unsigned ctx);
    for (int unsigned k = 0; k < NUM_REGS + NUM_FLAGS; k++) begin
      chain_products[ctx][k] = 0;
      chain_cycles[ctx][k]   = 0;
    end
    longest_products[ctx] = 0;
    longest_cycles[ctx]   = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && mop_valid[0]) begin
      automatic int unsigned ctx = int'(mop[0].ctx);
      automatic hbv_mop_t op = mop[0].mop;
      automatic int unsigned halves = (hbv_mop_slots(op.op) == 2'd1) ? 1 : 2;
      automatic int unsigned products = 0;
      automatic longint unsigned latency = 0;
      automatic int unsigned sources[$];
      automatic int unsigned results[$];
      automatic logic reads_a;
      automatic logic reads_b;
      reads_a = !(op.op inside {MOP_FLAG, MOP_DONE, MOP_FAIL});
      reads_b = op.op inside {MOP_MUL, MOP_MUL_SD, MOP_MUL_DBL, MOP_FP2_MUL, MOP_FP2_MUL_FP,
                              MOP_ADD, MOP_SUB, MOP_SEL, MOP_FP2_ADD, MOP_FP2_SUB, MOP_FP2_SEL};
      for (int unsigned h = 0; h < halves; h++) begin
        if (reads_a && op.src_a.space == SPACE_REG) sources.push_back(int'(op.src_a.index) + h);
        if (reads_b && op.src_b.space == SPACE_REG) sources.push_back(int'(op.src_b.index) + h);
        if (op.dst.space == SPACE_REG && !(op.op inside {MOP_STORE, MOP_FP2_STORE, MOP_FLAG,
            MOP_DONE, MOP_FAIL, MOP_LEGENDRE})) begin
          results.push_back(int'(op.dst.index) + h);
        end
      end
      if (op.op inside {MOP_SEL, MOP_FP2_SEL, MOP_FLAG}) sources.push_back(NUM_REGS + op.flag_a);
      if (op.op == MOP_FLAG) sources.push_back(NUM_REGS + op.flag_b);
      if (op.op == MOP_FLAG || op.cond != COND_NONE) results.push_back(NUM_REGS + op.flag_dst);
      foreach (sources[k]) begin
        if (chain_products[ctx][sources[k]] > products) products = chain_products[ctx][sources[k]];
        if (chain_cycles[ctx][sources[k]] > latency) latency = chain_cycles[ctx][sources[k]];
      end
      if (hbv_mop_lane(op.op) == LANE_MUL) begin
        products++;
        latency += MUL_WB_LAT + hbv_mop_slots(op.op) - 1;
      end else begin
        latency += LIN_WB_LAT;
      end
      foreach (results[k]) begin
        chain_products[ctx][results[k]] = products;
        chain_cycles[ctx][results[k]]   = latency;
      end
      if (products > longest_products[ctx]) longest_products[ctx] = products;
      if (latency > longest_cycles[ctx]) longest_cycles[ctx] = latency;
    end
  end

  // HASH TO G1
  function automatic fp_t g1_word(int unsigned index, int unsigned offset);
    return g1_cases[index*G1RecordWords+offset];
  endfunction

  // (X : Y : Z) in registers base..base+2 against the affine image, or the identity.
  function automatic logic g1_image_matches(int unsigned ctx, int unsigned base, int unsigned index,
                                            int unsigned image);
    fp_t x;
    fp_t y;
    fp_t z;
    fp_t ex;
    fp_t ey;
    x  = u_exec.regs[ctx][base];
    y  = u_exec.regs[ctx][base+1];
    z  = u_exec.regs[ctx][base+2];
    ex = g1_word(index, G1RecImages + 2 * image);
    ey = g1_word(index, G1RecImages + 2 * image + 1);
    if (g1_word(index, G1RecFlags) [image]) return x == '0 && y != '0 && z == '0;
    return z != '0 && x == u_exec.mont(ex, z) && y == u_exec.mont(ey, z);
  endfunction

  // X0 Z1 = X1 Z0 and Y0 Z1 = -Y1 Z0
  function automatic logic g1_images_opposite(int unsigned ctx);
    fp_t p0[3];
    fp_t p1[3];
    fp_t product[4];
    for (int unsigned k = 0; k < 3; k++) begin
      p0[k] = u_exec.regs[ctx][HASH_G1_IMAGE0+k];
      p1[k] = u_exec.regs[ctx][HASH_G1_IMAGE1+k];
    end
    product[0] = u_exec.mont(p0[0], p1[2]);
    product[1] = u_exec.mont(p1[0], p0[2]);
    product[2] = u_exec.mont(p0[1], p1[2]);
    product[3] = u_exec.mont(p1[1], p0[2]);
    return product[0] == product[1] && product[2] == u_exec.neg_mod(product[3]);
  endfunction

  task automatic g1_check(logic ok, string what, int unsigned index, int unsigned ctx);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL G1 case %0d (%s) context %0d: %s", index, g1_names[index], ctx, what);
    end
  endtask

  task automatic run_g1_case(int unsigned index, int unsigned ctx, logic report);
    int unsigned barriers;
    longint unsigned started;
    u_exec.clear_context(ctx);
    for (int unsigned s = 0; s < HASH_G1_LB_WORDS; s++) begin
      u_exec.write_lb(ctx, s, g1_word(index, s), 1'b0, 1'b0);
    end
    barriers = u_exec.barriers[ctx];
    clear_chain(ctx);
    activity[ctx] = $sformatf("G1 case %0d (%s)", index, g1_names[index]);
    deadline[ctx] = cycles + G1CaseCycles;
    started = cycles;
    start_routine(ctx, RT_MAP_G1, 1'b0);
    wait_barrier(ctx, barriers + 1);
    deadline[ctx] = 0;
    if (cycles - started > g1_longest) g1_longest = cycles - started;
    g1_check(!u_exec.barrier_fail[ctx], "G1 map routine failed", index, ctx);
    g1_check(g1_image_matches(ctx, HASH_G1_IMAGE0, index, 0), "image 0", index, ctx);
    g1_check(g1_image_matches(ctx, HASH_G1_IMAGE1, index, 1), "image 1", index, ctx);
    if (g1_word(index, G1RecFlags) [G1Opposite]) begin
      g1_check(g1_images_opposite(ctx), "images not opposite", index, ctx);
    end
    if (report) begin
      $display("G1 map routine: %0d macro-operations, %0d products, %0d linear operations",
               u_exec.mops[ctx], u_exec.products[ctx], u_exec.linear[ctx]);
      $display("G1 map routine: %0d cycles on the ideal engine", cycles - started);
      $display("G1 map routine: dependent chain of %0d products, %0d cycles at write-back latency",
               longest_products[ctx], longest_cycles[ctx]);
    end
    flush_context(ctx);
  endtask

  task automatic arm(int unsigned ctx, string what, longint unsigned limit);
    activity[ctx] = what;
    deadline[ctx] = cycles + limit;
  endtask

  task automatic worker(int unsigned ctx);
    int unsigned index;
    int unsigned last_case;
    int unsigned kind;
    longint unsigned started;
    last_case = num_cases + num_sigs + num_keys + num_g1;
    forever begin
      if (next_case >= last_case) break;
      index = next_case;
      next_case++;
      started = cycles;
      if (index < num_cases) begin
        kind = 0;
        arm(ctx, $sformatf("case %0d (%s)", index, names[index]), MapCaseCycles);
        run_case(index, ctx, index == num_cases - 1);
      end else if (index < num_cases + num_sigs) begin
        kind = 1;
        arm(ctx, $sformatf("signature %0d (%s)", index - num_cases, sig_names[index-num_cases]),
            SigCaseCycles);
        run_signature(index - num_cases, ctx, index == num_cases);
      end else if (index < num_cases + num_sigs + num_keys) begin
        kind = 2;
        arm(ctx, $sformatf("key %0d", index - num_cases - num_sigs), KeyCaseCycles);
        run_key(index - num_cases - num_sigs, ctx);
      end else begin
        kind = 3;
        run_g1_case(index - num_cases - num_sigs - num_keys, ctx, next_case == last_case);
      end
      deadline[ctx] = 0;
      if (kind < 3 && cycles - started > longest[kind]) longest[kind] = cycles - started;
    end
  endtask

  function automatic int unsigned read_names(string path, ref string list[MaxCases]);
    int fd;
    int unsigned count;
    fd = $fopen(path, "r");
    count = 0;
    while (!$feof(
        fd
    ) && count < MaxCases) begin
      string line;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2) continue;
      list[count] = line.substr(0, line.len() - 2);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  initial begin
    string dir;
    int unsigned finished;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    $readmemh({dir, "/cases.hex"}, cases);
    $readmemh({dir, "/consts.hex"}, loaded_consts);
    $readmemh({dir, "/sigs.hex"}, sigs);
    $readmemh({dir, "/minus_g1.hex"}, minus_g1);
    $readmemh({dir, "/keys.hex"}, keys);
    num_keys  = read_names({dir, "/key_names.txt"}, key_names);
    num_cases = read_names({dir, "/case_names.txt"}, names);
    num_sigs  = read_names({dir, "/sig_names.txt"}, sig_names);
    $readmemh({dir, "/g1_cases.hex"}, g1_cases);
    num_g1 = read_names({dir, "/g1_names.txt"}, g1_names);
    begin
      fp_t kernel[RecordWords];
      $readmemh({dir, "/kernel.hex"}, kernel);
      for (int unsigned k = 0; k < RecordWords; k++) cases[num_cases*RecordWords+k] = kernel[k];
      names[num_cases] = "isogeny kernel";
    end

    map_start_valid = 1'b0;
    g2_start_valid = 1'b0;
    map_start = '0;
    g2_start = '0;
    kernel_armed = '0;
    g1_longest = 0;
    longest = '{default: 0};
    reset_engine();

    arm(3, "flushes, subgroup check of infinity and isogeny kernel", SetupCycles);
    run_flush(3);
    run_infinity_subgroup(3);
    run_kernel(3);
    deadline[3] = 0;
    $display("flushes, infinity and kernel: %0d cycles", cycles);

    finished = 0;
    for (int unsigned w = 0; w < Workers; w++) begin
      fork
        automatic int unsigned ctx = 5 * w;
        begin
          worker(ctx);
          finished++;
        end
      join_none
    end
    wait (finished == Workers);

    $display("longest case: map %0d, signature %0d, key %0d, G1 map %0d cycles", longest[0],
             longest[1], longest[2], g1_longest);
    report_engine();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "map unit test failed");
    $finish;
  end

endmodule

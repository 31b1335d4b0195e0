// Testbench of the G2 microcode and its batch routines on the ideal field engine.
module tb_g2;
  import hbv_pkg::*;

  localparam int unsigned Workers = 4;
  localparam int unsigned FirstContext = 1;
  localparam int unsigned ContextStride = 4;
  localparam int unsigned UcodePorts = 1;
  localparam longint unsigned WatchdogCycles = 500_000;
  localparam int unsigned SigSlot = 8;
  localparam int unsigned SigSlotPairs = 4;

  typedef struct {
    string           name;
    hbv_routine_e    routine;
    int unsigned     count;
    int unsigned     pair;
    longint unsigned watchdog;
    int unsigned     flush_after;
    int unsigned     first_sig;
    int unsigned     num_sigs;
    logic            has_scalar;
    logic [63:0]     scalar;
    hbv_status_e     status;
    logic            check_screen;
    logic            non_residue;
    int unsigned     symbols;
    logic            check_q;
    int unsigned     q_pair;
    fp_t             q_words[4];
    logic            check_p;
    int unsigned     p_pair;
    fp_t             p_words[2];
    logic            check_sum;
    logic            sum_infinity;
    fp_t             sum_words[4];
  } run_t;

  typedef struct {
    string       name;
    string       known;
    logic        solo;
    int unsigned first_run;
    int unsigned num_runs;
  } case_t;

  typedef struct {
    fp_t  x0;
    fp_t  x1;
    logic sign;
    logic infinity;
  } sig_t;

  typedef struct {
    int unsigned run;
    int unsigned pair;
    fp_t         words[4];
  } preset_t;

  `include "tb_ucode_harness.svh"

  // UNIT
  logic                               start_valid;
  logic                               start_ready;
  hbv_start_t                         start;
  logic            [MAX_CONTEXTS-1:0] idle;
  hbv_page_map_t                      page_map;
  logic                               scalar_valid;
  hbv_scalar_rsp_t                    scalar;

  hbv_g2 u_g2 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_valid_i (start_valid),
      .start_ready_o (start_ready),
      .start_i       (start),
      .flush_valid_i (flush_valid),
      .flush_ctx_i   (flush_ctx),
      .idle_o        (idle),
      .mop_valid_o   (mop_valid[0]),
      .mop_o         (mop[0]),
      .mop_space_i   (mop_space),
      .flags_i       (flags),
      .flag_busy_i   (flag_busy),
      .lb_valid_i    (lb_valid),
      .page_map_i    (page_map),
      .scalar_valid_i(scalar_valid),
      .scalar_i      (scalar)
  );

  // VECTORS
  case_t       cases  [$];
  run_t        runs   [$];
  sig_t        sigs   [$];
  preset_t     presets[$];
  int unsigned known;

  task automatic read_vectors(string path);
    int fd;
    string line;
    string keyword;
    case_t current;
    run_t run;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      void'($sscanf(line, "%s", keyword));
      case (keyword)
        "case": begin
          current = '{
              name: "",
              known: "",
              solo: 1'b0,
              first_run: 32'(runs.size()),
              num_runs: 0
          };
          void'($sscanf(line, "case %s", current.name));
        end
        "known": current.known = line.substr(6, line.len() - 2);
        "solo":  current.solo = 1'b1;
        "run": begin
          int unsigned id;
          run = '{default: '0, name: "", routine: RT_G2_SCREEN, status: ST_OK};
          void'($sscanf(
              line,
              "run %s %d %d %d %d %d",
              run.name,
              id,
              run.count,
              run.pair,
              run.watchdog,
              run.flush_after
          ));
          run.routine   = hbv_routine_e'(id);
          run.first_sig = 32'(sigs.size());
          runs.push_back(run);
          current.num_runs++;
        end
        "pairq": begin
          preset_t preset;
          preset.run = 32'(runs.size()) - 1;
          void'($sscanf(
              line,
              "pairq %d %h %h %h %h",
              preset.pair,
              preset.words[0],
              preset.words[1],
              preset.words[2],
              preset.words[3]
          ));
          presets.push_back(preset);
        end
        "sig": begin
          sig_t sig;
          int unsigned sign;
          int unsigned infinity;
          void'($sscanf(line, "sig %h %h %d %d", sig.x0, sig.x1, sign, infinity));
          sig.sign = sign[0];
          sig.infinity = infinity[0];
          sigs.push_back(sig);
          runs[runs.size()-1].num_sigs++;
        end
        // a trusted key takes the place of a signature, x and y in its two slots
        "key": begin
          sig_t sig;
          int unsigned infinity;
          void'($sscanf(line, "key %h %h %d", sig.x0, sig.x1, infinity));
          sig.sign = 1'b0;
          sig.infinity = infinity[0];
          sigs.push_back(sig);
          runs[runs.size()-1].num_sigs++;
        end
        "scalar": begin
          void'($sscanf(line, "scalar %h", runs[runs.size()-1].scalar));
          runs[runs.size()-1].has_scalar = 1'b1;
        end
        "status": begin
          int unsigned status;
          void'($sscanf(line, "status %d", status));
          runs[runs.size()-1].status = hbv_status_e'(status);
        end
        "screen": begin
          int unsigned non_residue;
          void'($sscanf(line, "screen %d %d", non_residue, runs[runs.size()-1].symbols));
          runs[runs.size()-1].non_residue  = non_residue[0];
          runs[runs.size()-1].check_screen = 1'b1;
        end
        "storeq": begin
          run = runs.pop_back();
          void'($sscanf(
              line,
              "storeq %d %h %h %h %h",
              run.q_pair,
              run.q_words[0],
              run.q_words[1],
              run.q_words[2],
              run.q_words[3]
          ));
          run.check_q = 1'b1;
          runs.push_back(run);
        end
        "storep": begin
          run = runs.pop_back();
          void'($sscanf(line, "storep %d %h %h", run.p_pair, run.p_words[0], run.p_words[1]));
          run.check_p = 1'b1;
          runs.push_back(run);
        end
        "sum": begin
          int unsigned infinity;
          run = runs.pop_back();
          void'($sscanf(
              line,
              "sum %d %h %h %h %h",
              infinity,
              run.sum_words[0],
              run.sum_words[1],
              run.sum_words[2],
              run.sum_words[3]
          ));
          run.sum_infinity = infinity[0];
          run.check_sum = 1'b1;
          runs.push_back(run);
        end
        "end":   cases.push_back(current);
        default: $fatal(1, "unknown vector line: %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  // Physical pair slot, from the pair-store conventions of the package.
  function automatic int unsigned pair_slot(int unsigned ctx, int unsigned pair);
    if (pair < PRIVATE_PAIRS) return ctx * PRIVATE_PAIRS + pair;
    return POOL_BASE + int'(page_map[ctx][(pair-PRIVATE_PAIRS)/PAGE_PAIRS]) * PAGE_PAIRS +
        (pair - PRIVATE_PAIRS) % PAGE_PAIRS;
  endfunction

  // The sum (X : Y : Z) in the T words stands for the affine (x, y) when X = x Z, Y = y Z and
  // Z is not zero, and for infinity when X = Z = 0 and Y is not zero.
  function automatic logic sum_matches(int unsigned slot, run_t run);
    fp_t t[6];
    fp_t x[2];
    fp_t y[2];
    for (int unsigned w = 0; w < 6; w++) t[w] = u_exec.pair_store[slot][PW_TX+w];
    if (run.sum_infinity)
      return t[0] == '0 && t[1] == '0 && t[4] == '0 && t[5] == '0 && (t[2] != '0 || t[3] != '0);
    if (t[4] == '0 && t[5] == '0) return 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      x[h] = fp2_mul_half(run.sum_words[0], run.sum_words[1], t[4], t[5], h[0]);
      y[h] = fp2_mul_half(run.sum_words[2], run.sum_words[3], t[4], t[5], h[0]);
    end
    return x[0] == t[0] && x[1] == t[1] && y[0] == t[2] && y[1] == t[3];
  endfunction

  // WORKERS
  // Each context has its own copy of the tasks below, because the simulator lets concurrent
  // calls of one task share their local variables.
  event        vectors_read;
  event        solo_finished;
  int unsigned finished;

  for (genvar w = 0; w < Workers; w++) begin : g_worker
    localparam int unsigned Ctx = FirstContext + ContextStride * w;

    logic        stop_feed;
    logic        feeding;
    int unsigned fed;
    logic        sending;

    task automatic start_routine(int unsigned run_index);
      take_lock();
      start_valid = 1'b1;
      start = '{
          ctx: CTX_W'(Ctx),
          gen: '0,
          routine: runs[run_index].routine,
          count: COUNT_W'(runs[run_index].count),
          kfmt_affine: runs[run_index].routine inside {RT_G1_SCREEN, RT_G1_PAIR_KEY},
          pair: PAIR_SLOT_W'(runs[run_index].pair)
      };
      do @(posedge clk); while (!start_ready);
      @(negedge clk);
      start_valid = 1'b0;
      start_lock  = 1'b0;
    endtask

    task automatic flush_context();
      send_flush(Ctx);
      while (!idle[Ctx]) @(posedge clk);
    endtask

    // One DRBG response in one cycle. A scalar is written only while the register is invalid.
    task automatic send_response(logic fail, logic [63:0] value);
      if (!fail) begin
        while (u_g2.u_core.scalar_valid_q[Ctx]) @(posedge clk);
      end
      take_lock();
      scalar_valid = 1'b1;
      scalar = '{ctx: CTX_W'(Ctx), gen: '0, fail: fail, scalar: value};
      @(negedge clk);
      scalar_valid = 1'b0;
      start_lock   = 1'b0;
    endtask

    // A failure response first at times, which the core must ignore, then the scalar.
    task automatic send_scalar(logic [63:0] value, int unsigned delay);
      repeat (delay) @(posedge clk);
      if ($urandom % 2 == 0) send_response(1'b1, {$urandom, $urandom});
      send_response(1'b0, value);
      sending = 1'b0;
    endtask

    // Signature or key k enters slots 8 + 2 (k mod 4) and 9 + 2 (k mod 4) together, once the
    // parse would find both free.
    task automatic feed(int unsigned run_index);
      for (int unsigned k = 0; k < runs[run_index].num_sigs; k++) begin
        int unsigned slot;
        sig_t sig;
        slot = SigSlot + 2 * (k % SigSlotPairs);
        sig  = sigs[runs[run_index].first_sig+k];
        repeat ($urandom % 16) @(posedge clk);
        while ((u_exec.lb_valid[Ctx][slot] || u_exec.lb_valid[Ctx][slot+1]) && !stop_feed) begin
          @(posedge clk);
        end
        if (stop_feed) break;
        @(negedge clk);
        u_exec.write_lb(Ctx, slot, sig.x0, sig.sign, sig.infinity);
        u_exec.write_lb(Ctx, slot + 1, sig.x1, sig.sign, sig.infinity);
        fed = k + 1;
      end
      feeding = 1'b0;
    endtask

    task automatic stop_feeder();
      stop_feed = 1'b1;
      while (feeding) @(posedge clk);
      stop_feed = 1'b0;
    endtask

    // CHECKS
    logic case_ok;

    task automatic check(logic ok, string what, int unsigned case_index);
      if (ok) return;
      if (case_ok && cases[case_index].known == "") begin
        $display("FAIL case %s context %0d: %s", cases[case_index].name, Ctx, what);
      end else if (case_ok) begin
        $display("KNOWN ISSUE case %s context %0d: %s (%s)", cases[case_index].name, Ctx, what,
                 cases[case_index].known);
      end
      case_ok = 1'b0;
    endtask

    // One routine of a case.
    task automatic run_one(int unsigned case_index, int unsigned run_index);
      run_t            run;
      int unsigned     barriers;
      longint unsigned started;
      hbv_status_e     status;
      logic            timed_out;
      logic            lb_empty;
      int unsigned     q_slot;
      int unsigned     p_slot;
      int unsigned     sum_slot;
      logic            early;

      run = runs[run_index];
      u_exec.clear_context(Ctx);
      for (int unsigned k = 0; k < presets.size(); k++) begin
        if (presets[k].run == run_index) begin
          for (int unsigned w = 0; w < 4; w++) begin
            u_exec.pair_store[pair_slot(Ctx, presets[k].pair)][PW_QX+w] = presets[k].words[w];
          end
        end
      end
      q_slot   = pair_slot(Ctx, run.q_pair);
      p_slot   = pair_slot(Ctx, run.p_pair);
      sum_slot = pair_slot(Ctx, PAIR_SIG);
      if (run.check_q) begin
        for (int unsigned w = 0; w < 4; w++) u_exec.pair_store[q_slot][PW_QX+w] = '1;
      end
      if (run.check_p) begin
        for (int unsigned w = 0; w < 2; w++) u_exec.pair_store[p_slot][PW_PX+w] = '1;
      end
      barriers = u_exec.barriers[Ctx];
      feeding = 1'b1;
      fed = 0;
      fork
        feed(run_index);
      join_none

      // The scalar comes before the start, or while the routine waits for it. A run that is
      // flushed gets it first, because the DRBG withdraws the request of a flushed context, and
      // so does a measured run, so that its cycles do not count the wait.
      early = run.has_scalar && (run.flush_after != 0 || cases[case_index].solo ||
                                 $urandom % 2 == 0);
      if (early) begin
        sending = 1'b1;
        send_scalar(run.scalar, 0);
      end
      started = cycles;
      start_routine(run_index);
      if (run.has_scalar && !early) begin
        sending = 1'b1;
        fork
          send_scalar(run.scalar, $urandom % 600);
        join_none
      end

      // flush in mid-routine
      if (run.flush_after != 0) begin
        repeat (run.flush_after) @(posedge clk);
        stop_feeder();
        check(u_exec.barriers[Ctx] == barriers, "routine ended before the flush", case_index);
        flush_context();
        check(idle[Ctx] && u_exec.queue[Ctx].size() == 0, "context not idle after the flush",
              case_index);
        check(!u_g2.u_core.scalar_valid_q[Ctx], "scalar still valid after the flush", case_index);
        return;
      end

      timed_out = 1'b0;
      while (u_exec.barriers[Ctx] == barriers) begin
        @(posedge clk);
        if (cycles - started > run.watchdog) begin
          timed_out = 1'b1;
          break;
        end
      end
      stop_feeder();
      while (sending) @(posedge clk);
      if (timed_out) begin
        check(1'b0, $sformatf("%s: no barrier within %0d cycles", run.name, run.watchdog),
              case_index);
        flush_context();
        return;
      end
      while (!idle[Ctx]) @(posedge clk);

      status = u_exec.barrier_fail[Ctx] ? u_exec.barrier_status[Ctx] : ST_OK;
      check(status == run.status, $sformatf(
            "%s: status %s, expected %s", run.name, status.name(), run.status.name()), case_index);
      if (!case_ok) return;

      // a completed routine has taken every signature given to it
      lb_empty = 1'b1;
      for (int unsigned s = SigSlot; s < LB_SLOTS; s++) lb_empty &= !u_exec.lb_valid[Ctx][s];
      if (status == ST_OK) begin
        check(fed == run.num_sigs && lb_empty, $sformatf(
              "%s: %0d of %0d signatures taken", run.name, fed, run.num_sigs), case_index);
      end
      if (run.has_scalar) begin
        check(!u_g2.u_core.scalar_valid_q[Ctx], $sformatf(
              "%s: scalar still valid after the ladder", run.name), case_index);
      end
      if (run.check_screen) begin
        check(u_exec.non_residue[Ctx] == run.non_residue, $sformatf(
              "%s: non-residue %0b", run.name, u_exec.non_residue[Ctx]), case_index);
        check(u_exec.symbols[Ctx] == run.symbols, $sformatf(
              "%s: %0d symbols, expected %0d", run.name, u_exec.symbols[Ctx], run.symbols),
              case_index);
      end
      if (run.check_q) begin
        logic same;
        same = 1'b1;
        for (int unsigned w = 0; w < 4; w++) begin
          same &= u_exec.pair_store[q_slot][PW_QX+w] == run.q_words[w];
        end
        check(same, $sformatf("%s: Q of pair %0d (slot %0d)", run.name, run.q_pair, q_slot),
              case_index);
      end
      if (run.check_p) begin
        check(
            u_exec.pair_store[p_slot][PW_PX] == run.p_words[0] &&
                  u_exec.pair_store[p_slot][PW_PY] == run.p_words[1],
            $sformatf("%s: P of pair %0d (slot %0d)", run.name, run.p_pair, p_slot), case_index);
      end
      if (run.check_sum) begin
        check(sum_matches(sum_slot, run), $sformatf("%s: signature sum in pair 0", run.name),
              case_index);
      end
      if (cases[case_index].solo) begin
        $display("%-24s %-12s %5d %9d %9d %9d %9d %9d", cases[case_index].name, run.name,
                 run.count, cycles - started, u_exec.products[Ctx], u_exec.linear[Ctx],
                 u_exec.mops[Ctx], cycles - started - u_exec.products[Ctx]);
      end
    endtask

    task automatic run_case(int unsigned index);
      case_ok = 1'b1;
      for (int unsigned r = 0; r < cases[index].num_runs && case_ok; r++) begin
        run_one(index, cases[index].first_run + r);
      end
      flush_context();
      if (cases[index].known != "") begin
        if (case_ok) begin
          failed++;
          $display("FAIL case %s passes, but is listed as a known issue", cases[index].name);
        end else begin
          known++;
        end
      end else if (case_ok) begin
        passed++;
      end else begin
        failed++;
      end
    endtask

    // The first worker runs the measured cases alone before the others start.
    initial begin
      int unsigned index;
      stop_feed = 1'b0;
      feeding = 1'b0;
      sending = 1'b0;
      fed = 0;
      @(vectors_read);
      if (w == 0) begin
        $display("%-24s %-12s %5s %9s %9s %9s %9s %9s", "case", "routine", "count", "cycles",
                 "products", "linear", "mops", "mul idle");
        foreach (cases[k]) begin
          if (cases[k].solo) run_case(k);
        end
        ->solo_finished;
      end else begin
        @(solo_finished);
      end
      forever begin
        while (next_case < cases.size() && cases[next_case].solo) next_case++;
        if (next_case >= cases.size()) break;
        index = next_case;
        next_case++;
        run_case(index);
      end
      finished++;
    end
  end

  initial begin
    string path;
    finished = 0;
    if (!$value$plusargs("vectors=%s", path)) path = "g2.vectors";
    read_vectors(path);

    known = 0;
    start_valid = 1'b0;
    start = '0;
    scalar_valid = 1'b0;
    scalar = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      for (int unsigned g = 0; g < POOL_PAGES; g++) page_map[c][g] = PAGE_W'((c + g) % POOL_PAGES);
    end
    for (int unsigned k = 0; k < NUM_CONSTS; k++) loaded_consts[k] = '0;
    reset_engine();

    ->vectors_read;
    wait (finished == Workers);

    report_engine();
    $display("%0d known issues", known);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "g2 unit test failed");
    $finish;
  end

endmodule

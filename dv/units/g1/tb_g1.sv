// Testbench of the G1 microcode on the ideal field engine.
module tb_g1;
  import hbv_pkg::*;

  localparam int unsigned Workers = 4;
  localparam int unsigned FirstContext = 1;
  localparam int unsigned ContextStride = 4;
  localparam int unsigned UcodePorts = 1;
  localparam longint unsigned WatchdogCycles = 8_000_000;

  typedef struct {
    string           name;
    hbv_routine_e    routine;
    int unsigned     count;
    logic            affine;
    int unsigned     pair;
    longint unsigned watchdog;
    int unsigned     flush_after;
    int unsigned     first_word;
    int unsigned     num_words;
    hbv_status_e     status;
    logic            check_screen;
    logic            non_residue;
    int unsigned     symbols;
    logic            check_point;
    fp_t             point_x;
    fp_t             point_y;
    logic            check_store;
    fp_t             store_x;
    fp_t             store_y;
    logic            check_out;
    fp_t             out_x;
    fp_t             out_y;
    logic            has_scalar;
    logic [63:0]     scalar;
    int unsigned     scalar_delay;  // cycles after the start, 0 for a scalar written before it
    logic            scalar_fail_first;
    logic            has_pair_in;
    fp_t             pair_in_x;
    fp_t             pair_in_y;
  } run_t;

  typedef struct {
    string       name;
    string       known;
    logic        solo;
    int unsigned first_run;
    int unsigned num_runs;
  } case_t;

`include "tb_ucode_harness.svh"

  // UNIT
  logic                            start_valid;
  logic                            start_ready;
  hbv_start_t                      start;
  logic          [MAX_CONTEXTS-1:0] idle;
  hbv_page_map_t                   page_map;
  logic                            scalar_valid;
  hbv_scalar_rsp_t                 scalar_rsp;

  hbv_g1 u_g1 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_i      (start),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx),
      .idle_o       (idle),
      .mop_valid_o  (mop_valid[0]),
      .mop_o        (mop[0]),
      .mop_space_i  (mop_space),
      .flags_i      (flags),
      .flag_busy_i  (flag_busy),
      .lb_valid_i   (lb_valid),
      .page_map_i   (page_map),
      .scalar_valid_i(scalar_valid),
      .scalar_i      (scalar_rsp)
  );

  // VECTORS
  case_t           cases       [$];
  run_t            runs        [$];
  fp_t             word_value  [$];
  logic            word_sign   [$];
  logic            word_inf    [$];
  fp_t             beta;
  int unsigned     preset_run     [$];  // registers written before a run
  int unsigned     preset_register[$];
  fp_t             preset_value   [$];

  int unsigned     known;

  function automatic hbv_routine_e routine_of(int unsigned id);
    return hbv_routine_e'(id);
  endfunction

  task automatic read_vectors(string path);
    int fd;
    string line;
    string keyword;
    case_t current;
    run_t run;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      void'($sscanf(line, "%s", keyword));
      case (keyword)
        "beta": void'($sscanf(line, "beta %h", beta));
        "case": begin
          current = '{name: "", known: "", solo: 1'b0, first_run: 32'(runs.size()), num_runs: 0};
          void'($sscanf(line, "case %s", current.name));
        end
        "known": current.known = line.substr(6, line.len() - 2);
        "solo": current.solo = 1'b1;
        "run": begin
          int unsigned id;
          int unsigned affine;
          run = '{default: '0, name: "", routine: RT_G1_SCREEN, status: ST_OK};
          void'($sscanf(line, "run %s %d %d %d %d %d %d", run.name, id, run.count, affine,
                        run.pair, run.watchdog, run.flush_after));
          run.routine = routine_of(id);
          run.affine = affine[0];
          run.first_word = 32'(word_value.size());
          runs.push_back(run);
          current.num_runs++;
        end
        "preset": begin
          int unsigned register;
          fp_t value;
          void'($sscanf(line, "preset %d %h", register, value));
          preset_run.push_back(32'(runs.size()) - 1);
          preset_register.push_back(register);
          preset_value.push_back(value);
        end
        "lb": begin
          fp_t value;
          int unsigned sign;
          int unsigned infinity;
          void'($sscanf(line, "lb %h %d %d", value, sign, infinity));
          word_value.push_back(value);
          word_sign.push_back(sign[0]);
          word_inf.push_back(infinity[0]);
          run = runs.pop_back();
          run.num_words++;
          runs.push_back(run);
        end
        "status": begin
          int unsigned status;
          void'($sscanf(line, "status %d", status));
          runs[runs.size()-1].status = hbv_status_e'(status);
        end
        "screen": begin
          int unsigned non_residue;
          void'($sscanf(line, "screen %d %d", non_residue, runs[runs.size()-1].symbols));
          runs[runs.size()-1].non_residue = non_residue[0];
          runs[runs.size()-1].check_screen = 1'b1;
        end
        "point": begin
          void'($sscanf(line, "point %h %h", runs[runs.size()-1].point_x,
                        runs[runs.size()-1].point_y));
          runs[runs.size()-1].check_point = 1'b1;
        end
        "store": begin
          void'($sscanf(line, "store %h %h", runs[runs.size()-1].store_x,
                        runs[runs.size()-1].store_y));
          runs[runs.size()-1].check_store = 1'b1;
        end
        "scalar": begin
          int unsigned fail_first;
          void'($sscanf(line, "scalar %h %d %d", runs[runs.size()-1].scalar,
                        runs[runs.size()-1].scalar_delay, fail_first));
          runs[runs.size()-1].scalar_fail_first = fail_first[0];
          runs[runs.size()-1].has_scalar = 1'b1;
        end
        "pair_in": begin
          void'($sscanf(line, "pair_in %h %h", runs[runs.size()-1].pair_in_x,
                        runs[runs.size()-1].pair_in_y));
          runs[runs.size()-1].has_pair_in = 1'b1;
        end
        "out": begin
          void'($sscanf(line, "out %h %h", runs[runs.size()-1].out_x, runs[runs.size()-1].out_y));
          runs[runs.size()-1].check_out = 1'b1;
        end
        "end": cases.push_back(current);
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

    task automatic start_routine(int unsigned run_index);
      take_lock();
      start_valid = 1'b1;
      start = '{
          ctx: CTX_W'(Ctx),
          gen: '0,
          routine: runs[run_index].routine,
          count: COUNT_W'(runs[run_index].count),
          kfmt_affine: runs[run_index].affine,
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

    // Words enter slots 8 to 15 in turn, each once the previous word of its slot is taken.
    task automatic feed(int unsigned run_index);
      for (int unsigned w = 0; w < runs[run_index].num_words; w++) begin
        int unsigned slot;
        int unsigned word;
        slot = 8 + w % 8;
        word = runs[run_index].first_word + w;
        repeat ($urandom % 16) @(posedge clk);
        while (u_exec.lb_valid[Ctx][slot] && !stop_feed) @(posedge clk);
        if (stop_feed) break;
        @(negedge clk);
        u_exec.write_lb(Ctx, slot, word_value[word], word_sign[word], word_inf[word]);
        fed = w + 1;
      end
      feeding = 1'b0;
    endtask

    // The scalar port is driven as the DRBG does it: one write per record, into a register that
    // is not valid. A failure response, which the sequencer ignores, may come first.
    logic scalar_pending;

    task automatic send_scalar(int unsigned run_index);
      take_lock();
      if (runs[run_index].scalar_fail_first) begin
        scalar_valid = 1'b1;
        scalar_rsp = '{ctx: CTX_W'(Ctx), gen: '0, fail: 1'b1, scalar: ~runs[run_index].scalar};
        @(negedge clk);
      end
      scalar_valid = 1'b1;
      scalar_rsp = '{ctx: CTX_W'(Ctx), gen: '0, fail: 1'b0, scalar: runs[run_index].scalar};
      @(negedge clk);
      scalar_valid = 1'b0;
      start_lock = 1'b0;
      scalar_pending = 1'b0;
    endtask

    task automatic send_scalar_later(int unsigned run_index);
      repeat (runs[run_index].scalar_delay) @(posedge clk);
      send_scalar(run_index);
    endtask

    function automatic logic scalar_held();
      return u_g1.u_core.scalar_valid_q[Ctx];
    endfunction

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
      int unsigned     slot;
      logic            lb_empty;

      run = runs[run_index];
      u_exec.clear_context(Ctx);
      foreach (preset_run[k]) begin
        if (preset_run[k] == run_index) u_exec.regs[Ctx][preset_register[k]] = preset_value[k];
      end
      slot = pair_slot(Ctx, run.pair);
      if (run.has_pair_in) begin
        u_exec.pair_store[slot][PW_PX] = run.pair_in_x;
        u_exec.pair_store[slot][PW_PY] = run.pair_in_y;
      end else if (run.check_store && run.routine != RT_G1_BATCH_KEY) begin
        u_exec.pair_store[slot][PW_PX] = '1;
        u_exec.pair_store[slot][PW_PY] = '1;
      end
      if (run.check_out) begin
        for (int unsigned w = 0; w < 16; w++) u_exec.out_words[Ctx][w] = '1;
      end
      barriers = u_exec.barriers[Ctx];
      feeding = 1'b1;
      fed = 0;
      fork
        feed(run_index);
      join_none
      if (run.has_scalar) begin
        check(!scalar_held(), $sformatf("%s: scalar register valid before the record", run.name),
              case_index);
        if (!case_ok) return;
        scalar_pending = 1'b1;
        if (run.scalar_delay == 0) send_scalar(run_index);
      end
      started = cycles;
      start_routine(run_index);
      if (run.has_scalar && run.scalar_delay != 0) begin
        fork
          send_scalar_later(run_index);
        join_none
      end

      // flush in mid-routine
      if (run.flush_after != 0) begin
        repeat (run.flush_after) @(posedge clk);
        stop_feeder();
        while (scalar_pending) @(posedge clk);
        check(u_exec.barriers[Ctx] == barriers, "routine ended before the flush", case_index);
        flush_context();
        check(idle[Ctx] && u_exec.queue[Ctx].size() == 0, "context not idle after the flush",
              case_index);
        check(!scalar_held(), "scalar register valid after the flush", case_index);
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
      while (scalar_pending) @(posedge clk);
      if (timed_out) begin
        check(1'b0, $sformatf("%s: no barrier within %0d cycles", run.name, run.watchdog),
              case_index);
        flush_context();
        return;
      end
      while (!idle[Ctx]) @(posedge clk);

      status = u_exec.barrier_fail[Ctx] ? u_exec.barrier_status[Ctx] : ST_OK;
      check(status == run.status, $sformatf(
            "%s: status %s, expected %s", run.name, status.name(), run.status.name()),
            case_index);
      if (run.has_scalar) begin
        check(!scalar_held(), $sformatf("%s: scalar register valid after the routine", run.name),
              case_index);
      end
      if (run.has_pair_in && status != ST_OK) begin
        check(u_exec.pair_store[slot][PW_PX] == run.pair_in_x &&
                  u_exec.pair_store[slot][PW_PY] == run.pair_in_y, $sformatf(
              "%s: P of pair %0d written before the rejection", run.name, run.pair), case_index);
      end
      if (!case_ok) return;

      // a completed routine has taken every word given to it
      lb_empty = 1'b1;
      for (int unsigned s = 8; s < LB_SLOTS; s++) lb_empty &= !u_exec.lb_valid[Ctx][s];
      if (status == ST_OK) begin
        check(fed == run.num_words && lb_empty, $sformatf(
              "%s: %0d of %0d words taken", run.name, fed, run.num_words), case_index);
      end
      if (run.check_screen) begin
        check(u_exec.non_residue[Ctx] == run.non_residue, $sformatf(
              "%s: non-residue %0b", run.name, u_exec.non_residue[Ctx]), case_index);
        check(u_exec.symbols[Ctx] == run.symbols, $sformatf(
              "%s: %0d symbols, expected %0d", run.name, u_exec.symbols[Ctx], run.symbols),
              case_index);
      end
      if (run.check_point) begin
        check(u_exec.regs[Ctx][48] == run.point_x && u_exec.regs[Ctx][49] == run.point_y &&
                  u_exec.regs[Ctx][50] == MONT_ONE, $sformatf("%s: point", run.name), case_index);
      end
      if (run.check_store) begin
        check(u_exec.pair_store[slot][PW_PX] == run.store_x &&
                  u_exec.pair_store[slot][PW_PY] == run.store_y, $sformatf(
              "%s: P of pair %0d (slot %0d)", run.name, run.pair, slot), case_index);
      end
      if (run.check_out) begin
        logic others_kept;
        others_kept = 1'b1;
        for (int unsigned w = 2; w < 16; w++) others_kept &= u_exec.out_words[Ctx][w] == '1;
        check(u_exec.out_words[Ctx][0] == run.out_x && u_exec.out_words[Ctx][1] == run.out_y,
              $sformatf("%s: result (%h, %h)", run.name, u_exec.out_words[Ctx][0],
                        u_exec.out_words[Ctx][1]), case_index);
        check(others_kept, $sformatf("%s: result word beyond y written", run.name), case_index);
      end
      if (cases[case_index].solo) begin
        $display("%-24s %-9s %5d %9d %9d %9d %9d", cases[case_index].name, run.name, run.count,
                 cycles - started, u_exec.products[Ctx], u_exec.linear[Ctx], u_exec.mops[Ctx]);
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
      fed = 0;
      scalar_pending = 1'b0;
      @(vectors_read);
      if (w == 0) begin
        $display("%-24s %-9s %5s %9s %9s %9s %9s", "case", "routine", "keys", "cycles",
                 "products", "linear", "mops");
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
    if (!$value$plusargs("vectors=%s", path)) path = "g1.vectors";
    read_vectors(path);

    known = 0;
    start_valid = 1'b0;
    start = '0;
    scalar_valid = 1'b0;
    scalar_rsp = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      for (int unsigned g = 0; g < POOL_PAGES; g++) page_map[c][g] = PAGE_W'((c + g) % POOL_PAGES);
    end
    for (int unsigned k = 0; k < NUM_CONSTS; k++) loaded_consts[k] = '0;
    reset_engine();

    // the cube root of the ROM against the model
    if (u_exec.const_table[C_BETA] == beta) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL C_BETA of the constant ROM is not the model's cube root");
    end

    ->vectors_read;
    wait (finished == Workers);

    report_engine();
    $display("%0d passed, %0d failed, %0d known issues", passed, failed, known);
    if (failed != 0) $fatal(1, "g1 unit test failed");
    $finish;
  end

endmodule

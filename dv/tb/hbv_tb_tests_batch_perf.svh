// BATCH THROUGHPUT
localparam int unsigned PERF_BATCH_JOBS = 16;
localparam int unsigned PERF_BATCH_RECORDS = 8;
localparam int unsigned PERF_SIGNATURES = PERF_BATCH_JOBS * PERF_BATCH_RECORDS;
localparam int unsigned PERF_FLIGHT = 20;  // 16 in the block and a few waiting in the ring
localparam real PERF_BATCH_TARGET = 30_000.0;
localparam real PERF_BATCH_SHARE_OF_AGG = 0.75;
localparam real PERF_ROBUST_DROP = 10.0;
localparam longint PERF_LIMIT = 12_000_000;  // twice the longest run expected
localparam longint SCALAR_LATENCY_TARGET = 2_000;
localparam longint REJECTION_LIMIT = 400_000;

typedef struct {
  longint start;
  longint cycles;  // PERF_CYCLES over the run
  longint mul;
  longint done;
  longint last;    // completion write of the last job of the run
  bit     complete;
} run_figures_t;

// The listed jobs, at most flight of them posted ahead of their completions
task automatic run_in_flight(int unsigned indices[$], int unsigned flight, output run_figures_t figures);
  int unsigned posted = 0;
  int unsigned seen_before = completions_seen;
  int unsigned total = unsigned'(indices.size());
  longint      at_start[3];
  longint      at_end[3];
  bit          rung;

  host.read64(REG_PERF_CYCLES, at_start[0]);
  host.read64(REG_PERF_MUL_ISSUES, at_start[1]);
  host.read64(REG_PERF_COMPLETIONS, at_start[2]);
  figures.start = cycle;
  while (completions_seen - seen_before < total && cycle - figures.start < PERF_LIMIT) begin
    rung = 0;
    while (posted < total && posted - (completions_seen - seen_before) < flight) begin
      post_job(indices[posted]);
      posted++;
      rung = 1;
    end
    if (rung) doorbell();
    wait_cycles(256);
    service_completions();
  end
  host.read64(REG_PERF_CYCLES, at_end[0]);
  host.read64(REG_PERF_MUL_ISSUES, at_end[1]);
  host.read64(REG_PERF_COMPLETIONS, at_end[2]);
  wait_all(100_000);

  figures.complete = completions_seen - seen_before == total;
  check(figures.complete, $sformatf("run finished %0d of %0d jobs", completions_seen - seen_before, total));
  figures.cycles = at_end[0] - at_start[0];
  figures.mul = at_end[1] - at_start[1];
  figures.done = at_end[2] - at_start[2];
  figures.last = last_completion_cycle;
endtask

function automatic longint last_of(int unsigned indices[$]);
  longint last = 0;
  foreach (indices[i]) begin
    longint written = expected[cases[indices[i]].tag].cpl_aw_cycle;
    if (written > last) last = written;
  end
  return last;
endfunction

function automatic void named_list(string prefix, int unsigned count, ref int unsigned indices[$]);
  indices.delete();
  for (int unsigned k = 0; k < count; k++) indices.push_back(find_case($sformatf("%s%0d", prefix, k)));
endfunction

// FIGURES AND THEIR CHECKS
// Cycles per signature from PERF_CYCLES; the robustness figure from the first posting to the last
// good completion write.
function automatic void batch_figure(longint cycles);
  real per_batch = real'(cycles) / real'(PERF_SIGNATURES);
  $display("figure: VERIFY_BATCH cycles per verified signature %.0f (target at most %.0f)",
           per_batch, PERF_BATCH_TARGET);
  check(per_batch <= PERF_BATCH_TARGET, $sformatf(
        "VERIFY_BATCH %.0f cycles per signature, target %.0f", per_batch, PERF_BATCH_TARGET));
endfunction

function automatic void share_figure(longint batch_cycles, longint agg_cycles);
  real per_batch = real'(batch_cycles) / real'(PERF_SIGNATURES);
  real per_agg = real'(agg_cycles) / real'(PERF_SIGNATURES);
  $display("figure: VERIFY_AGG of one record, cycles per verified signature %.0f", per_agg);
  $display("figure: VERIFY_BATCH takes %.1f%% of the cycles per signature of VERIFY_AGG (limit %.0f%%)",
           100.0 * per_batch / per_agg, 100.0 * PERF_BATCH_SHARE_OF_AGG);
  check(per_batch <= PERF_BATCH_SHARE_OF_AGG * per_agg, $sformatf(
        "VERIFY_BATCH %.0f against VERIFY_AGG %.0f cycles per signature", per_batch, per_agg));
endfunction

function automatic void robust_figure(longint alone_span, longint mixed_span);
  real good_alone = real'(alone_span) / real'(PERF_SIGNATURES);
  real good_mixed = real'(mixed_span) / real'(PERF_SIGNATURES);
  real drop = 100.0 * (1.0 - good_alone / good_mixed);
  $display("figure: cycles per good signature %.0f alone, %.0f with a malformed batch after each",
           good_alone, good_mixed);
  $display("figure: good-signature throughput %.1f%% below the run without malformed jobs (limit %.0f%%)",
           drop, PERF_ROBUST_DROP);
  check(drop <= PERF_ROBUST_DROP, $sformatf("good-signature throughput %.1f%% lower", drop));
endfunction

// PARTS RUN APART
// A part written only when every one of its jobs completed, so that a missing file fails the
// comparison.
function automatic void write_part(string dir, string part, longint cycles, longint span);
  int fd = $fopen({dir, "/", part, ".txt"}, "w");
  if (fd == 0) $fatal(1, "cannot write %s/%s.txt", dir, part);
  $fdisplay(fd, "%0d %0d", cycles, span);
  $fclose(fd);
endfunction

function automatic bit read_part(string dir, string part, output longint cycles, output longint span);
  int fd = $fopen({dir, "/", part, ".txt"}, "r");
  int fields = 0;
  cycles = 0;
  span = 0;
  if (fd != 0) begin
    fields = $fscanf(fd, "%d %d", cycles, span);
    $fclose(fd);
  end
  check(fields == 2 && cycles > 0 && span > 0, $sformatf("figures of part %s in %s", part, dir));
  return fields == 2 && cycles > 0 && span > 0;
endfunction

// With +perf_part=batch, agg or robust one part runs from its own reset and writes its cycles
// into +perf_dir; +perf_part=compare then checks the figures of all three. Without it the whole
// measurement runs here.
task automatic test_perf_batch();
  int unsigned  batches[$];
  int unsigned  aggs[$];
  int unsigned  mixed[$];
  int unsigned  bad[$];
  run_figures_t batch_run;
  run_figures_t agg_run;
  run_figures_t robust_run;
  string        part;
  string        dir;
  longint       cycles[3];
  longint       spans[3];
  bit           whole;

  if (!$value$plusargs("perf_part=%s", part)) part = "all";
  if (!$value$plusargs("perf_dir=%s", dir)) dir = ".";
  if (!(part inside {"all", "batch", "agg", "robust", "compare"})) $fatal(1, "unknown part %s", part);
  whole = part == "all";

  if (part == "compare") begin
    bit found[3];
    found[0] = read_part(dir, "batch", cycles[0], spans[0]);
    found[1] = read_part(dir, "agg", cycles[1], spans[1]);
    found[2] = read_part(dir, "robust", cycles[2], spans[2]);
    if (found[0]) batch_figure(cycles[0]);
    if (found[0] && found[1]) share_figure(cycles[0], cycles[1]);
    if (found[0] && found[2]) robust_figure(spans[0], spans[2]);
    return;
  end

  load_cases("dv/tests/cases/top_batch_mix_perf.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);
  named_list("perf_batch_", PERF_BATCH_JOBS, batches);
  named_list("perf_agg_", PERF_SIGNATURES, aggs);
  named_list("perf_bad_", PERF_BATCH_JOBS, bad);

  if (whole || part == "batch") begin
    step("16 VERIFY_BATCH jobs of 8 records");
    run_in_flight(batches, PERF_FLIGHT, batch_run);
    $display("perf-batch: %0d jobs, %0d signatures, %0d cycles, PERF_COMPLETIONS %0d",
             PERF_BATCH_JOBS, PERF_SIGNATURES, batch_run.cycles, batch_run.done);
    $display("figure: VERIFY_BATCH multiplier issue slots used %.1f%%",
             100.0 * real'(batch_run.mul) / real'(batch_run.cycles));
    batch_figure(batch_run.cycles);
    if (!whole && batch_run.complete) write_part(dir, part, batch_run.cycles, batch_run.last - batch_run.start);
  end

  if (whole || part == "agg") begin
    step("the same 128 signatures as VERIFY_AGG jobs of one record");
    run_in_flight(aggs, PERF_FLIGHT, agg_run);
    $display("perf-batch: %0d VERIFY_AGG jobs, %0d cycles, PERF_COMPLETIONS %0d, multiplier %.1f%%",
             PERF_SIGNATURES, agg_run.cycles, agg_run.done, 100.0 * real'(agg_run.mul) / real'(agg_run.cycles));
    if (whole) share_figure(batch_run.cycles, agg_run.cycles);
    else if (agg_run.complete) write_part(dir, part, agg_run.cycles, agg_run.last - agg_run.start);
  end

  if (whole || part == "robust") begin
    step("a malformed batch after each good one");
    foreach (batches[k]) begin
      mixed.push_back(batches[k]);
      mixed.push_back(bad[k]);
    end
    run_in_flight(mixed, PERF_FLIGHT, robust_run);
    $display("perf-batch: %0d jobs with the malformed ones, %0d cycles, last good completion write after %0d",
             mixed.size(), robust_run.cycles, last_of(batches) - robust_run.start);
    if (whole) robust_figure(batch_run.last - batch_run.start, last_of(batches) - robust_run.start);
    else if (robust_run.complete) write_part(dir, part, robust_run.cycles, last_of(batches) - robust_run.start);
  end

  expect_no_error("perf-batch");
  drbg_checker_finish("perf-batch");
endtask

// REJECTIONS OF THE 127TH RECORD
task automatic reject_alone(string name);
  forget_reads(cases[find_case(name)].offending, 1);
  submit_job(name);
  wait_job(name, REJECTION_LIMIT);
  measure_rejection(name, rejection_target(cases[find_case(name)]));
endtask

task automatic test_batch_reject_figures();
  job_case_t job;
  bit        found;

  load_cases("dv/tests/cases/top_batch_mix_reject.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);

  step("127th record on an idle engine");
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, "batch127_") && !has_suffix(cases[i].name, "_busy")
        && !has_suffix(cases[i].name, "_second") && cases[i].name != "batch127_first") begin
      reject_alone(cases[i].name);
    end
  end
  wait_all(REJECTION_LIMIT);

  step("127th key behind 15 HASH_G2 jobs");
  for (int unsigned k = 0; k < 15; k++) post_named($sformatf("busy_hash_%0d", k));
  doorbell();
  for (int unsigned k = 0; k < 15; k++) begin
    job = cases[find_case($sformatf("busy_hash_%0d", k))];
    wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 200_000, found);
    check(found, $sformatf("message read of busy_hash_%0d", k));
  end
  reject_alone("batch127_key_not_on_curve_busy");
  wait_all();

  step("127th key of the second of two 127-record batches");
  job = cases[find_case("batch127_first")];
  post_named(job.name, ST_ABORTED);
  reject_alone("batch127_key_not_on_curve_second");
  abort(job.tag);
  wait_all(REJECTION_LIMIT);
  expect_no_error("rejections of the 127th record");
  drbg_checker_finish("rejections of the 127th record");
endtask

// SCALAR LATENCY
// One job at a time, so that no other request waits and no command runs
task automatic test_drbg_latency();
  longint worst = 0;

  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");
  void'(drbg_probed("scalar latency"));
  drbg_latencies.delete();
  step("scalars of one batch job at a time");
  submit_job("batch_three");
  wait_all();
  submit_job("batch_two_0");
  wait_all();
  check(drbg_latencies.size() == 5, $sformatf("%0d scalar latencies of 5", drbg_latencies.size()));
  foreach (drbg_latencies[i]) if (drbg_latencies[i] > worst) worst = drbg_latencies[i];
  $display("figure: scalar latency at the DRBG's ports, longest %0d cycles of %0d requests (target %0d)",
           worst, drbg_latencies.size(), SCALAR_LATENCY_TARGET);
  check(worst <= SCALAR_LATENCY_TARGET, $sformatf("scalar latency %0d cycles", worst));
  expect_no_error("scalar latency");
  drbg_checker_finish("scalar latency");
endtask

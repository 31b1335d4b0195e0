// DRBG SEEDS
localparam string SEED_ENTROPY_FIRST = "entropy input of the first seed.";
localparam string SEED_NONCE_FIRST = "nonce of seed 1.";
localparam string SEED_ENTROPY_SECOND = "entropy of an instantiate midway";
localparam string SEED_NONCE_SECOND = "nonce mid-run...";
localparam string SEED_ENTROPY_RESEED = "entropy of a reseed while run...";
localparam string SEED_ENTROPY_LATE = "entropy of the reseed, record 2.";
localparam int unsigned ENTROPY_WORDS = 8;
localparam longint QUIET_CYCLES = 10_000;

// DRBG WATCH
import hbv_tb_drbg_watch_pkg::*;

function automatic bit selftest_running();
  return drbg_selftest_active;
endfunction

// The known-answer test must fail while its chaining value is held at zero
task automatic hold_digest_during_selftest(output bit forced);
  longint start = cycle;
  drbg_digest_held = 0;
  drbg_hold_digest = 1;
  while (!drbg_digest_held && cycle - start < 5_000) @(posedge clk);
  while (drbg_selftest_active && cycle - start < DRBG_COMMAND_LIMIT) @(posedge clk);
  drbg_hold_digest = 0;
  forced = drbg_digest_held;
endtask

// The checks that reach into the DRBG fail in a build without it rather than pass unseen
function automatic bit drbg_probed(string what);
  check(drbg_present, $sformatf("%s: the testbench has no watch on the DRBG in this build", what));
  return drbg_present;
endfunction

// HELPERS
task automatic post_job(int unsigned index, int unsigned status = ST_FROM_CASE);
  post(index, status);
endtask

task automatic post_named(string name, int unsigned status = ST_FROM_CASE);
  post_job(find_case(name), status);
endtask

task automatic submit_job(string name, int unsigned status = ST_FROM_CASE);
  post_named(name, status);
  doorbell();
endtask

function automatic longint job_limit(string name);
  longint solo;
  longint share;
  job_cycles(cases[find_case(name)], solo, share);
  return WATCHDOG_MULTIPLE * (ADMIT_CYCLES + solo + share);
endfunction

task automatic wait_job(string name, longint limit = 0);
  job_case_t job = cases[find_case(name)];
  longint    start = cycle;
  if (limit == 0) limit = job_limit(name);
  while (expected[job.tag].pending && cycle - start < limit) begin
    wait_cycles(POLL_CYCLES);
    service_completions();
  end
  check(!expected[job.tag].pending, $sformatf("%s completed within %0d cycles", name, limit));
endtask

task automatic expect_drbg_status(logic [31:0] value, logic [31:0] mask, string what);
  logic [31:0] status;
  drbg_status(status);
  check((status & mask) == (value & mask), $sformatf(
        "%s: DRBG_STATUS %h, expected %h under mask %h", what, status, value, mask));
endtask

task automatic wait_drbg_bit(int unsigned position, bit value, longint limit, string what);
  logic   [31:0] status;
  longint        start = cycle;
  do begin
    wait_cycles(POLL_CYCLES);
    drbg_status(status);
  end while (status[position] != value && cycle - start < limit);
  check(status[position] == value, $sformatf("%s: DRBG_STATUS %h after %0d cycles", what, status,
                                             cycle - start));
endtask

// The multiplier goes quiet once every job in flight waits for a scalar
task automatic wait_engine_quiet(longint limit, string what);
  longint earlier;
  longint later;
  longint start = cycle;
  host.read64(REG_PERF_MUL_ISSUES, earlier);
  forever begin
    wait_cycles(QUIET_CYCLES);
    host.read64(REG_PERF_MUL_ISSUES, later);
    if (later == earlier || cycle - start > limit) break;
    earlier = later;
  end
  check(later == earlier, $sformatf("%s: the multiplier still issues after %0d cycles", what,
                                   cycle - start));
endtask

task automatic wait_requests(longint count, longint limit, string what);
  longint start = cycle;
  while (drbg_requests < count && cycle - start < limit) @(posedge clk);
  check(drbg_requests >= count, $sformatf("%s: %0d of %0d scalar requests after %0d cycles", what,
                                          drbg_requests, count, cycle - start));
endtask

task automatic set_interval(logic [31:0] interval);
  drbg_set_interval(interval);
endtask

// Every generate call of a DRBG test goes through the scalar checker
task automatic drbg_checker_finish(string what);
  batch_checker_present();
`ifdef HBV_TB_SCALAR_CHECKER
  scalar_checker.finish();
`endif
endtask

task automatic drbg_bring_up(string path);
  load_cases(path, RESP_SLVERR);
  bring_up();
  drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);
endtask

// REGISTER RULES
task automatic seed_word(int unsigned word, logic [31:0] value);
  byte unsigned bytes[] = new[4];
  foreach (bytes[k]) bytes[k] = value[8*k+:8];
  drbg_write_seed_bytes(bytes, word);
endtask

task automatic refused(int unsigned command, string what);
  drbg_command(command);
  check(!drbg_last_accepted, $sformatf("%s: command %0d refused", what, command));
  expect_error(EV_DRBG_REFUSED, command, what);
endtask

task automatic accepted(int unsigned command, string what);
  drbg_command(command);
  check(drbg_last_accepted, $sformatf("%s: command %0d accepted", what, command));
endtask

task automatic expect_seed_written(logic [11:0] bits, string what);
  expect_drbg_status({4'h0, bits, 16'h0}, 32'h0FFF_0000, what);
endtask

task automatic test_drbg_regs();
  logic [31:0] value;
  load_cases("dv/tests/cases/top_drbg_jobs.cases", RESP_SLVERR);
  bring_up();

  step("reset values");
  expect_drbg_status(32'h0, '1, "after reset");
  host.read(REG_DRBG_INTERVAL, value);
  check(value == 32'hFFFF_FFFF, $sformatf("DRBG_INTERVAL resets to %h", value));

  step("seed words read as zero and set their written bits");
  for (int unsigned w = 0; w < DRBG_SEED_WORDS; w++) begin
    seed_word(w, 32'hA5C3_0000 | w);
    host.read(REG_DRBG_SEED0 + 12'(4 * w), value);
    check(value == 0, $sformatf("DRBG_SEED%0d reads %h", w, value));
    expect_seed_written(12'((1 << (w + 1)) - 1), $sformatf("written bits after word %0d", w));
  end
  accepted(DRBG_UNINSTANTIATE, "UNINSTANTIATE of an uninstantiated DRBG");
  drbg_wait_idle("UNINSTANTIATE");
  expect_seed_written(12'h0, "written bits after an accepted UNINSTANTIATE");

  step("commands refused with a seed word missing");
  for (int unsigned w = 0; w < DRBG_SEED_WORDS - 1; w++) seed_word(w, 32'h1111_1111 * w);
  refused(DRBG_INSTANTIATE, "INSTANTIATE without nonce word 3");
  refused(DRBG_RESEED, "RESEED of an uninstantiated DRBG");
  expect_seed_written(12'h7FF, "written bits after refused commands");
  for (int unsigned w = 1; w < DRBG_SEED_WORDS; w++) seed_word(w, 32'h2222_2222 * w);
  seed_word(0, 32'h3333_3333);
  refused(DRBG_RESEED, "RESEED of an uninstantiated DRBG with every word written");

  // The refusals follow the acceptance at once, and BUSY is read again after them, because
  // each one would be refused for another reason once the command has taken effect.
  step("commands refused while BUSY");
  accepted(DRBG_INSTANTIATE, "INSTANTIATE with every word written");
  expect_drbg_status(32'h2, 32'h0FFF_0002, "BUSY with the written bits cleared");
  refused(DRBG_UNINSTANTIATE, "UNINSTANTIATE while BUSY");
  for (int unsigned w = 0; w < DRBG_SEED_WORDS; w++) seed_word(w, 32'h4444_0000 + w);
  refused(DRBG_INSTANTIATE, "INSTANTIATE while BUSY");
  expect_drbg_status(32'h2, 32'h2, "still BUSY after the refusals");
  expect_seed_written(12'hFFF, "written bits after commands refused while BUSY");
  drbg_wait_idle("INSTANTIATE");
  expect_drbg_status(32'h0FFF_0001, '1, "instantiated, words still written");
  accepted(DRBG_RESEED, "RESEED");
  for (int unsigned w = 0; w < ENTROPY_WORDS; w++) seed_word(w, 32'h7777_0000 + w);
  refused(DRBG_RESEED, "RESEED while BUSY");
  expect_drbg_status(32'h2, 32'h2, "still BUSY after the RESEED refusal");
  drbg_wait_idle("RESEED");

  step("RESEED clears the words, a command of 0 does nothing");
  expect_drbg_status(32'h00FF_0001, '1, "instantiated, entropy words written");
  accepted(DRBG_RESEED, "RESEED");
  drbg_wait_idle("RESEED");
  expect_drbg_status(32'h1, '1, "instantiated after RESEED");
  host.write(REG_DRBG_CTRL, 32'h0);
  expect_drbg_status(32'h1, '1, "after a command of 0");
  seed_word(9, 32'h5555_5555);
  refused(DRBG_RESEED, "RESEED with only a nonce word written");
  expect_seed_written(12'h200, "written bit of the nonce word");

  step("interval register");
  set_interval(32'd5);
  host.read(REG_DRBG_INTERVAL, value);
  check(value == 32'd5, $sformatf("DRBG_INTERVAL reads %0d after a write of 5", value));
  set_interval(32'd0);
  host.read(REG_DRBG_INTERVAL, value);
  check(value == 32'd5, $sformatf("DRBG_INTERVAL reads %0d after a write of 0", value));
  set_interval(32'hFFFF_FFFF);
  host.read(REG_DRBG_INTERVAL, value);
  check(value == 32'hFFFF_FFFF, $sformatf("DRBG_INTERVAL reads %h", value));

  step("UNINSTANTIATE refused while a batch job runs");
  submit_job("batch_one_0");
  wait_cycles(2_000);
  refused(DRBG_UNINSTANTIATE, "UNINSTANTIATE with a job in flight");
  wait_all();
  expect_drbg_status(32'h1, 32'h1, "instantiated after the job");

  step("UNINSTANTIATE, then a batch job ends NO_SEED at admission");
  accepted(DRBG_UNINSTANTIATE, "UNINSTANTIATE of an idle block");
  drbg_wait_idle("UNINSTANTIATE");
  expect_drbg_status(32'h0, '1, "uninstantiated");
  submit_job("batch_one_1", ST_NO_SEED);
  wait_all();
  refused(DRBG_RESEED, "RESEED after UNINSTANTIATE");

  step("reset clears the words and leaves the DRBG uninstantiated");
  drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);
  set_interval(32'd77);
  for (int unsigned w = 0; w < 5; w++) seed_word(w, 32'h6666_6666);
  reset_dut();
  host.read(REG_DRBG_STATUS, value);
  check(value == 32'h0, $sformatf("DRBG_STATUS in the first cycle after reset %h", value));
  host.read(REG_DRBG_INTERVAL, value);
  check(value == 32'hFFFF_FFFF, $sformatf("DRBG_INTERVAL after reset %h", value));
  host.read(REG_STICKY, value);
  check(value == 32'h0, $sformatf("STICKY after reset %h", value));
  expect_no_error("DRBG registers");
  drbg_checker_finish("DRBG registers");
endtask

// COMMANDS WHILE BATCH JOBS RUN
task automatic test_drbg_commands();
  longint      calls;
  longint      start;
  longint      descriptor_read;
  logic [63:0] slot;
  bit          in_window = 0;
  logic [31:0] count;

  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");

  step("INSTANTIATE and RESEED while eight batch jobs run");
  if (drbg_probed("commands mid-run")) calls = drbg_calls;
  for (int unsigned k = 0; k < 8; k++) post_named($sformatf("batch_two_%0d", k));
  doorbell();
  wait_requests(3, 2_000_000, "first scalars");
  drbg_instantiate(SEED_ENTROPY_SECOND, SEED_NONCE_SECOND);
  wait_requests(8, 2_000_000, "scalars after the INSTANTIATE");
  drbg_reseed(SEED_ENTROPY_RESEED);
  wait_all();
  $display("generate calls in the run: %0d", drbg_calls - calls);

  step("reseed interval reached at record 2 of a valid batch");
  drbg_reseed(SEED_ENTROPY_RESEED);
  set_interval(32'd2);
  submit_job("batch_three");
  wait_drbg_bit(DRBG_STATUS_RESEED_REQUIRED, 1, job_limit("batch_three"), "RESEED_REQUIRED");
  expect_error(EV_DRBG_RESEED_REQUIRED, 0, "reseed interval reached");
  start = cycle;
  while (cycle - start < 30_000 && expected[cases[find_case("batch_three")].tag].pending) begin
    wait_cycles(POLL_CYCLES);
  end
  check(expected[cases[find_case("batch_three")].tag].pending,
        "batch_three waits for the RESEED");
  host.read(REG_ERRLOG_COUNT, count);
  check(count[4:0] == 0, $sformatf("reseed required logged once, %0d more entries", count[4:0]));
  drbg_reseed(SEED_ENTROPY_LATE);
  set_interval(32'hFFFF_FFFF);
  wait_all();

  // The command is written ever later after the doorbell. It may be taken earlier the descriptor
  // is read, and the job then ends NO_SEED. Once the descriptor is in, it must be refused.
  step("UNINSTANTIATE against the admission of a VERIFY_BATCH");
  slot = SQ_BASE + 64'(sq_tail * DESC_BYTES);
  for (int unsigned delay = 0; delay < 400 && !in_window; delay += 2) begin
    job_case_t job = cases[find_case("batch_one_2")];
    slot = SQ_BASE + 64'(sq_tail * DESC_BYTES);
    forget_reads(slot, DESC_BYTES);  // the last beat's read starts the admission
    post_named(job.name);
    expected[job.tag].alt_status = ST_NO_SEED;
    doorbell();
    wait_cycles(delay);
    start = cycle;
    drbg_command(DRBG_UNINSTANTIATE);
    descriptor_read = read_cycle_of.exists(slot + 48) ? read_cycle_of[slot+48] : -1;
    if (drbg_last_accepted) begin
      check(descriptor_read < 0 || descriptor_read >= start, $sformatf(
            "UNINSTANTIATE accepted %0d cycles after the descriptor was read", start - descriptor_read));
      expected[job.tag].status = ST_NO_SEED;
      wait_all();
      drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);
    end else begin
      in_window = 1;
      expected[job.tag].alt_status = ST_FROM_CASE;
      expect_error(EV_DRBG_REFUSED, DRBG_UNINSTANTIATE, "UNINSTANTIATE against admission");
      $display("UNINSTANTIATE refused %0d cycles after the doorbell, descriptor read at %0d",
               delay, descriptor_read < 0 ? -1 : descriptor_read - (start - delay));
      wait_all();
    end
  end
  check(in_window, "UNINSTANTIATE refused at some delay after the doorbell");
  expect_drbg_status(32'h1, 32'h1, "instantiated after the refused UNINSTANTIATE");
  expect_no_error("DRBG commands");
  drbg_checker_finish("DRBG commands");
endtask

// SELF-TEST FAILURE WHILE JOBS WAIT
// With an interval of 1 only the first call is made, so every batch job comes to wait for a
// scalar while holding its page. A failed INSTANTIATE must end each of them with NO_SEED.
task automatic test_drbg_selftest();
  bit          forced;
  logic [31:0] status;

  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");
  void'(drbg_probed("self-test failure"));

  step("sixteen batch jobs wait for scalars behind the reseed interval");
  set_interval(32'd1);
  for (int unsigned k = 0; k < 16; k++) post_named($sformatf("batch_two_%0d", k), ST_NO_SEED);
  doorbell();
  wait_drbg_bit(DRBG_STATUS_RESEED_REQUIRED, 1, 2_000_000, "RESEED_REQUIRED");
  expect_error(EV_DRBG_RESEED_REQUIRED, 0, "reseed interval of 1");
  wait_engine_quiet(3_000_000, "jobs waiting for scalars");

  step("INSTANTIATE whose known-answer test fails");
  fork
    hold_digest_during_selftest(forced);
    begin
      drbg_write_seed({SEED_ENTROPY_SECOND, SEED_NONCE_SECOND});
      drbg_command(DRBG_INSTANTIATE);
      check(drbg_last_accepted, "INSTANTIATE accepted while jobs wait");
    end
  join
  check(forced, "digest held during the known-answer test");
  drbg_wait_idle("failing INSTANTIATE");
  drbg_status(status);
  check(!status[DRBG_STATUS_INSTANTIATED] && status[DRBG_STATUS_SELFTEST_FAILED] && !status[DRBG_STATUS_RESEED_REQUIRED],
        $sformatf("after the failed self-test: DRBG_STATUS %h", status));
  expect_error(EV_DRBG_SELFTEST_FAILED, 0, "self-test failure");
  wait_all();

  step("the pages are free again");
  set_interval(32'hFFFF_FFFF);
  post_named("agg_after_0");
  post_named("agg_after_1");
  doorbell();
  wait_all();
  submit_job("batch_one_0", ST_NO_SEED);
  wait_all();

  step("an INSTANTIATE that passes clears SELFTEST_FAILED");
  drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);
  expect_drbg_status(32'h1, 32'hF, "after the passing INSTANTIATE");
  submit_job("batch_one_1");
  wait_all();
  expect_no_error("self-test failure");
  drbg_checker_finish("self-test failure");
endtask

// ABORTS
task automatic test_drbg_abort();
  job_case_t job;
  longint    requests;
  longint    responses;
  longint    stale;
  longint    start;

  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");
  void'(drbg_probed("aborts"));

  step("abort of a job that waits for its scalar");
  set_interval(32'd1);
  submit_job("batch_one_0");
  wait_all();
  job = cases[find_case("batch_two_0")];
  submit_job(job.name, ST_ABORTED);
  wait_drbg_bit(DRBG_STATUS_RESEED_REQUIRED, 1, job_limit(job.name), "RESEED_REQUIRED");
  expect_error(EV_DRBG_RESEED_REQUIRED, 0, "reseed interval of 1");
  wait_engine_quiet(1_000_000, "job waiting for its scalar");
  abort(job.tag);
  wait_all();
  drbg_reseed(SEED_ENTROPY_RESEED);
  set_interval(32'hFFFF_FFFF);
  submit_job("batch_two_1");
  wait_all();

  step("abort during a generate call");
  job = cases[find_case("batch_two_2")];
  requests = drbg_requests;
  responses = drbg_responses;
  stale = drbg_stale_calls;
  submit_job(job.name, ST_ABORTED);
  wait_requests(requests + 1, job_limit(job.name), "request of the job to abort");
  abort(job.tag);
  wait_all();
  check(drbg_responses == responses, $sformatf(
        "abort during a generate: %0d responses reached the units", drbg_responses - responses));
  start = cycle;
  while (drbg_stale_calls == stale && cycle - start < DRBG_COMMAND_LIMIT) @(posedge clk);
  check(drbg_stale_calls == stale + 1, $sformatf("%0d stale calls after the abort",
                                                 drbg_stale_calls - stale));
  submit_job("batch_two_3");
  wait_all();

  step("abort in the middle of a ladder");
  job = cases[find_case("batch_two_4")];
  responses = drbg_responses;
  submit_job(job.name, ST_ABORTED);
  start = cycle;
  while (drbg_responses == responses && cycle - start < job_limit(job.name)) @(posedge clk);
  check(drbg_responses > responses, "scalar of the job to abort delivered");
  wait_cycles(400);
  abort(job.tag);
  wait_all();
  submit_job("batch_two_5");
  wait_all();
  expect_no_error("aborts");
  drbg_checker_finish("aborts");
endtask

// RESETS
task automatic reset_and_read(string what);
  logic [31:0] value;
  reset_dut();
  host.read(REG_DRBG_STATUS, value);
  check(value == 32'h0, $sformatf("%s: DRBG_STATUS %h in the first cycle after reset", what, value));
  host.read(REG_STATUS, value);
  check(value == STATUS_RESET, $sformatf("%s: STATUS %h after reset", what, value));
endtask

task automatic test_drbg_reset();
  longint requests;
  longint start;

  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");
  void'(drbg_probed("resets"));

  step("reset during a generate call");
  requests = drbg_requests;
  submit_job("batch_one_0");
  wait_requests(requests + 1, job_limit("batch_one_0"), "request earlier the reset");
  wait_cycles(100);
  reset_and_read("reset during a generate");
  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");
  submit_job("batch_one_1");
  wait_all();

  step("reset during the known-answer test");
  drbg_write_seed({SEED_ENTROPY_SECOND, SEED_NONCE_SECOND});
  drbg_command(DRBG_INSTANTIATE);
  check(drbg_last_accepted, "INSTANTIATE accepted");
  start = cycle;
  while (!selftest_running() && cycle - start < 1_000) @(posedge clk);
  check(selftest_running(), "known-answer test running");
  wait_cycles(200);
  reset_and_read("reset during the self-test");
  drbg_bring_up("dv/tests/cases/top_drbg_jobs.cases");
  submit_job("batch_one_2");
  wait_all();
  expect_no_error("resets");
  drbg_checker_finish("resets");
endtask

// MIXED TRAFFIC
task automatic test_batch_mix();
  load_cases("dv/tests/cases/top_batch_mix.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(SEED_ENTROPY_FIRST, SEED_NONCE_FIRST);
  step("batch jobs beside HASH_G2, HASH_G1, VERIFY_FAST and VERIFY_AGG");
  foreach (cases[i]) post_job(unsigned'(i));
  doorbell();
  wait_requests(4, 2_000_000, "first scalars of the mix");
  drbg_reseed(SEED_ENTROPY_RESEED);
  wait_all();
  expect_no_error("batch mix");
  drbg_checker_finish("batch mix");
endtask

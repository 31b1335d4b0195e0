// HASH_G1 END TO END
localparam longint HASH_G1_IDLE_TARGET = 50_000;
localparam longint HASH_G1_PER_JOB_TARGET = 3_500;
localparam int unsigned UNUSED_WINDOW_BYTES = 96;  // key and signature windows of g1_unused_fields

// Doorbell to the completion's write response of one job on an idle engine, -1 when the job did
// not complete with its expected status
task automatic time_alone(string name, output longint cycles);
  job_case_t job = cases[find_case(name)];
  longint    start = cycle;
  submit_named(name);
  wait_all();
  cycles = expected[job.tag].completed_status == job.status ? last_completion_cycle - start : -1;
endtask

task automatic post_prefixed(string prefix);
  foreach (cases[i]) if (has_prefix(cases[i].name, prefix)) post(unsigned'(i));
endtask

task automatic test_hash_g1();
  longint    cycles;
  longint    total;
  job_case_t split;
  job_case_t failing;
  job_case_t unused;
  longint    start;
  bit        found;

  load_cases("dv/tests/cases/top_hash_g1.cases", RESP_SLVERR);
  bring_up();
  host.expect_reg(REG_CONST_CTRL, 32'h7, '1, "whole table locked");

  step("one HASH_G1 of 32 bytes on an idle engine");
  time_alone("g1_idle_32", cycles);
  check(cycles >= 0, "g1_idle_32 completed OK");
  $display("figure: HASH_G1 of 32 bytes, 43-byte DST, idle: %0d cycles, doorbell to completion",
           cycles);
  if ($test$plusargs("hash_one")) return;  // gate-level runs stop after the first job

  step("one HASH_G1 of 4,096 bytes on an idle engine");
  time_alone("g1_len_4096", cycles);
  check(cycles >= 0, "g1_len_4096 completed OK");
  $display("figure: HASH_G1 of 4096 bytes, 43-byte DST, idle: %0d cycles, doorbell to completion",
           cycles);

  step("message lengths, DST slots and random messages together");
  post_prefixed("g1_len_");
  post_prefixed("g1_dst_");
  post_prefixed("g1_random_");
  post_prefixed("g1_unaligned_");
  doorbell();
  wait_all();

  step("admission rejections, bus errors and a result split at 4 KiB");
  post_prefixed("g1_reject_");
  post_prefixed("g1_msg_read_error");
  post_prefixed("g1_split_");
  doorbell();
  wait_all();
  split = cases[find_case("g1_split_4k")];
  check(aw_cycle_of.exists(split.out_addr) && aw_cycle_of.exists(
        split.out_addr + 64'(G1_RESULT_BYTES / 2)),
        "g1_split_4k: both parts of the result were written");
  failing = cases[find_case("g1_split_4k_write_error")];
  check(aw_cycle_of.exists(failing.out_addr + 64'(G1_RESULT_BYTES / 2)),
        "g1_split_4k_write_error: the failing part was issued");

  step("write errors on the first part of a split result and on one beat of a whole one");
  post_prefixed("g1_first_part_write_error");
  post_prefixed("g1_beat_write_error");
  doorbell();
  wait_all();
  failing = cases[find_case("g1_first_part_write_error")];
  check(aw_cycle_of.exists(failing.out_addr),
        "g1_first_part_write_error: the failing part was issued");
  failing = cases[find_case("g1_beat_write_error")];
  check(aw_cycle_of.exists(failing.out_addr + 64'(2 * BEAT_BYTES)),
        "g1_beat_write_error: the failing beat was issued");

  step("fields that HASH_G1 does not use, set");
  unused = cases[find_case("g1_unused_fields")];
  start  = cycle;
  submit_named("g1_unused_fields");
  wait_all();
  wait_burst(unused.key_addr, unused.key_addr + 64'(UNUSED_WINDOW_BYTES), 0, start, 1, found);
  check(!found, "g1_unused_fields: no read of the key address");
  wait_burst(unused.sig_addr, unused.sig_addr + 64'(UNUSED_WINDOW_BYTES), 0, start, 1, found);
  check(!found, "g1_unused_fields: no read of the signature address");

  host.read64(REG_PERF_COMPLETIONS, total);
  check(total == longint'(completions_seen), $sformatf(
        "PERF_COMPLETIONS reads %0d, expected %0d", total, completions_seen));
  host.expect_reg(REG_STATUS, IDLE_LOCKED, '1, "idle after HASH_G1 jobs");
  expect_no_error("HASH_G1");
endtask

// SIXTEEN HASH_G1 IN FLIGHT
// First the sixteen HASH_G1 take every context and the VERIFY_FAST and HASH_G2 jobs follow them in.
// Then the VERIFY_FAST and a HASH_G2 go first, so that the long job runs beside all of them.
// Memory is ready at random.
task automatic test_hash_g1_mix();
  longint start;
  load_cases("dv/tests/cases/top_hash_g1_mix.cases", RESP_SLVERR);
  bring_up();

  step("sixteen HASH_G1 ahead of a VERIFY_FAST and two HASH_G2");
  start = cycle;
  for (int unsigned k = 0; k < 16; k++) post(find_case($sformatf("g1_flight_%0d", k)));
  post(find_case("mix_fast"));
  post(find_case("mix_hash_g2_0"));
  post(find_case("mix_hash_g2_1"));
  doorbell();
  wait_all();
  $display("sixteen HASH_G1 first: %0d cycles", last_completion_cycle - start);

  step("a VERIFY_FAST and a HASH_G2 ahead of sixteen HASH_G1 and a HASH_G2");
  start = cycle;
  post(find_case("mix_fast"));
  post(find_case("mix_hash_g2_0"));
  for (int unsigned k = 0; k < 16; k++) post(find_case($sformatf("g1_flight_%0d", k)));
  post(find_case("mix_hash_g2_1"));
  doorbell();
  wait_all();
  $display("VERIFY_FAST first: %0d cycles", last_completion_cycle - start);
  expect_no_error("HASH_G1 mix");
endtask

// ABORTS AND RESET
// The ports do not show the phases, so each abort is placed at a share of the work of a timed job
// alone, from the first message read to the result write. The dependent chain of the budget puts
// the two SWU maps at 0 to 36% of it, cofactor clearing at 39 to 64% and the affine conversion
// after that.
task automatic abort_at_share(string name, longint work_cycles, int unsigned percent);
  job_case_t job = cases[find_case(name)];
  bit        found;
  longint    posted = cycle;
  submit_named(name, ST_ABORTED);
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, posted, 100_000, found);
  check(found, $sformatf("%s: message read", name));
  wait_cycles(unsigned'(32'(work_cycles * percent / 100)));
  abort(job.tag);
  wait_all();
  $display("%s: %s, aborted %0d cycles after its message read", name, status_name(
           expected[job.tag].completed_status), work_cycles * percent / 100);
endtask

task automatic test_hash_g1_abort();
  job_case_t        job;
  bit               found;
  longint           read_cycle;
  longint           work_cycles;
  logic      [31:0] data;

  load_cases("dv/tests/cases/top_hash_g1.cases", RESP_SLVERR);
  bring_up();

  step("still in the submission ring: nothing to abort, then the timed job");
  host.write(REG_CTRL, 32'h0);
  job = cases[find_case("g1_abort_queued")];
  submit_named("g1_abort_queued", ST_OK);
  wait_cycles(200);
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort before fetch");
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  read_cycle = cycle;
  wait_all();
  wait_burst(job.out_addr, job.out_addr + 64'(G1_RESULT_BYTES), 1, 0, 1, found);
  check(found, "result write of g1_abort_queued");
  work_cycles = found ? aw_cycle_of[job.out_addr] - read_cycle : 40_000;
  $display("HASH_G1 message read to result write: %0d cycles", work_cycles);

  // The message of 4 KiB takes 73 SHA-256 blocks, so xmd still runs 2,000 cycles after its read.
  step("abort in xmd");
  job = cases[find_case("g1_abort_xmd")];
  submit_named("g1_abort_xmd", ST_ABORTED);
  wait_burst(job.msg_addr, job.msg_addr + 4096, 0, 0, 100_000, found);
  check(found, "message read of g1_abort_xmd");
  wait_cycles(2000);
  abort(job.tag);
  wait_all();

  step("abort in the SWU maps");
  abort_at_share("g1_abort_map", work_cycles, 20);
  step("abort in cofactor clearing");
  abort_at_share("g1_abort_cofactor", work_cycles, 52);
  step("abort in the affine conversion");
  abort_at_share("g1_abort_affine", work_cycles, 85);

  step("result write started: the job is past its point of no return");
  job = cases[find_case("g1_abort_write")];
  submit_named("g1_abort_write", ST_OK);
  wait_burst(job.out_addr, job.out_addr + 64'(G1_RESULT_BYTES), 1, 0, 3 * work_cycles + 20_000,
             found);
  check(found, "result write of g1_abort_write");
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort after the point of no return");
  wait_all();

  step("one HASH_G1 aborted among three");
  job = cases[find_case("g1_abort_neighbour")];
  for (int unsigned k = 0; k < 3; k++) post(find_case($sformatf("g1_neighbour_%0d", k)));
  post(find_case("g1_abort_neighbour"), ST_ABORTED);
  doorbell();
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  wait_cycles(unsigned'(32'(work_cycles / 2)));
  abort(job.tag);
  wait_all();
  expect_no_error("HASH_G1 aborts");

  step("reset in mid-HASH_G1, then a register read in the first cycle after release");
  for (int unsigned k = 0; k < 4; k++) post(find_case($sformatf("g1_reset_%0d", k)));
  doorbell();
  job = cases[find_case("g1_reset_3")];
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  check(found, "message read of g1_reset_3");
  wait_cycles(unsigned'(32'(work_cycles / 3)));
  reset_dut(5);
  host.read(REG_CTRL, data);
  check(data == 0, $sformatf("first-cycle read of CTRL after a reset in HASH_G1 gives %h", data));
  reset_values("after a reset in HASH_G1");
  wait_cycles(unsigned'(32'(work_cycles)));
  check(completions_seen == 0, "no completion from a job of before the reset");
  for (int unsigned k = 0; k < 4; k++) begin
    job = cases[find_case($sformatf("g1_reset_%0d", k))];
    check(!aw_cycle_of.exists(job.out_addr), $sformatf("no result write of g1_reset_%0d", k));
  end

  step("the block works again");
  bring_up();
  submit_named("g1_after_reset");
  wait_all();
  expect_no_error("after the reset");
endtask

// CONSTANT TABLE PARTS
// Cases with the same table directives run as one group. Before each group the table is unlocked,
// which clears every written bit, loaded as the directives say and locked unless they say
// otherwise. A group may first load and lock the whole table and reset the block, which must
// clear the written bits as an unlock does. The lock write may set the read-only part bits too,
// which must not change them. CONST_CTRL is read back before and after the lock.

// The pattern is unlike any constant, so a job that read a filled entry would give a wrong result.
task automatic fill_consts(int unsigned first, int unsigned last);
  for (int unsigned index = first; index <= last; index++) begin
    host.write(REG_CONST_INDEX, index);
    for (int unsigned w = 0; w < 12; w++) begin
      host.write(REG_CONST_DATA, {8'hC5, 8'(index), 8'(w), 8'h3A});
    end
  end
endtask

task automatic apply_table(job_case_t c);
  logic [31:0] expected_ctrl;

  // Lock first, so that the write of 0 unlocks a locked table even after an unlocked group.
  lock_consts();
  host.write(REG_CONST_CTRL, 32'h0);
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 0, "unlock between groups");
  host.expect_reg(REG_CONST_CTRL, 32'h0, '1, "CONST_CTRL after the unlock");
  if (c.table_reset) begin
    load_consts("dv/tests/cases/loaded_consts.hex");
    lock_consts();
    host.expect_reg(REG_CONST_CTRL, 32'h7, '1, {c.name, ": whole table locked before the reset"});
    reset_dut();
    host.expect_reg(REG_CONST_CTRL, 32'h0, '1, {c.name, ": CONST_CTRL after the reset"});
    bring_up(0, 0);
  end
  if (c.table_setting == "") begin
    load_consts("dv/tests/cases/loaded_consts.hex");
  end else begin
    for (int unsigned k = 0; k < c.table_ranges; k++) begin
      load_consts("dv/tests/cases/loaded_consts.hex", c.table_first[k], c.table_last[k],
                  c.table_short);
    end
    for (int unsigned k = 0; k < c.table_fills; k++) begin
      fill_consts(c.table_fill_first[k], c.table_fill_last[k]);
    end
  end
  host.expect_reg(REG_CONST_CTRL, 32'h0, '1, {c.name, ": CONST_CTRL loaded and unlocked"});
  if (!c.table_lock) return;
  host.write(REG_CONST_CTRL, c.table_lock);
  expected_ctrl = (32'h1 << CONST_LOCK) | (32'(c.table_complete[0]) << CONST_G2_COMPLETE)
      | (32'(c.table_complete[1]) << CONST_G1_COMPLETE);
  host.expect_reg(REG_CONST_CTRL, expected_ctrl, '1, {c.name, ": CONST_CTRL locked"});
endtask

task automatic test_hash_g1_consts();
  string       setting;
  bit          first = 1;
  int unsigned pending = 0;

  load_cases("dv/tests/cases/top_hash_g1_consts.cases", RESP_SLVERR);
  bring_up(0, 0);
  host.expect_reg(REG_CONST_CTRL, 32'h0, '1, "CONST_CTRL after reset");

  step("twelfth word of a reserved entry and of an entry above the table");
  host.write(REG_CONST_INDEX, 32'd191);
  for (int unsigned w = 0; w < 12; w++) host.write(REG_CONST_DATA, 32'h5A00 | w);
  wait_cycles(20);
  host.expect_reg(REG_ERRLOG_COUNT, 32'h0, '1, "entry 191");
  host.write(REG_CONST_INDEX, 32'd200);
  for (int unsigned w = 0; w < 12; w++) host.write(REG_CONST_DATA, 32'hA500 | w);
  expect_error(EV_CONST_WRITE_REFUSED, 200, "entry 200");
  clear_events();

  step("a write of 0 to the unlocked table keeps its written bits");
  load_consts("dv/tests/cases/loaded_consts.hex");
  host.write(REG_CONST_CTRL, 32'h0);
  host.expect_reg(REG_CONST_CTRL, 32'h0, '1, "whole table written, unlocked");
  lock_consts();
  host.expect_reg(REG_CONST_CTRL, 32'h7, '1, "lock after a write of 0 to the unlocked table");

  foreach (cases[i]) begin
    if (first || cases[i].table_setting != setting) begin
      if (pending > 0) begin
        doorbell();
        wait_all();
      end
      step($sformatf("table for %s", cases[i].name));
      apply_table(cases[i]);
      setting = cases[i].table_setting;
      first   = 0;
      pending = 0;
    end
    post(unsigned'(i));
    pending++;
  end
  doorbell();
  wait_all();
  expect_no_error("constant table parts");
endtask

// THROUGHPUT OF HASH_G1
// One job alone, then 256 jobs of 32 bytes with a 43-byte DST, measured as make perf measures
// HASH_G2
task automatic test_perf_g1();
  longint      idle;
  longint      cycles;
  longint      mul;
  longint      lin;
  longint      done;
  int unsigned jobs;
  real         per_job;

  load_cases("dv/tests/cases/top_hash_g1.cases", RESP_SLVERR);
  bring_up();
  time_alone("g1_idle_32", idle);
  $display("perf-g1: one HASH_G1 of 32 bytes, idle, %0d cycles to completion (target at most %0d)",
           idle, HASH_G1_IDLE_TARGET);
  check(idle >= 0 && idle <= HASH_G1_IDLE_TARGET, $sformatf(
        "idle HASH_G1 took %0d cycles, target %0d", idle, HASH_G1_IDLE_TARGET));

  load_cases("dv/tests/cases/top_batch_g1.cases", RESP_SLVERR);
  jobs = unsigned'(cases.size());
  perf_batch(cycles, mul, lin, done);
  per_job = real'(cycles) / real'(jobs);
  $display("perf-g1: %0d jobs, %0d cycles, PERF_COMPLETIONS %0d", jobs, cycles, done);
  $display("perf-g1: cycles per completion %.0f (target at most %0d)", per_job,
           HASH_G1_PER_JOB_TARGET);
  $display("perf-g1: multiplier issue slots used %.1f%%", 100.0 * real'(mul) / real'(cycles));
  $display("perf-g1: linear lane issue slots used %.1f%%", 100.0 * real'(lin) / real'(cycles));
  check(per_job <= real'(HASH_G1_PER_JOB_TARGET), $sformatf(
        "%.0f cycles per HASH_G1 completion, target %0d", per_job, HASH_G1_PER_JOB_TARGET));
endtask

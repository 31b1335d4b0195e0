// HOST WRITES AGAINST ADMISSION
// Each sweep places one register write around the last beat of a descriptor whose outcome depends
// on it, as the UNINSTANTIATE sweep does, and checks that the completion status, the job's reads,
// the registers and the error log all show the same one of the two orders. The job's first input
// read is held from the release of the descriptor until the registers have been read, so a job
// that passed admission is still in flight when a refusal is decided.
localparam int unsigned STICKY_UNLOCK_REFUSED = 0;
localparam int unsigned STICKY_DST_COMMIT_REFUSED = 2;
localparam int unsigned CONST_G2_FIRST = 64;
localparam int unsigned CONST_G2_LAST = 99;
localparam int unsigned CONST_G1_FIRST = 128;
localparam int unsigned CONST_G1_LAST = 184;
localparam int unsigned DST_EMPTY_SLOT = 3;
localparam int unsigned DST_MAIN_SLOT = 1;
localparam int unsigned DST_STAGED_SLOT = 5;  // bytes committed over the main slot
localparam int unsigned ST_BAD_DST = 8;
localparam string RESEED_ENTROPY = "Hodder-BLS admission race reseed";
localparam string CONSTS_FILE = "dv/tests/cases/loaded_consts.hex";

// Opcodes that share the admission path of a densely swept one run at these offsets only
localparam int ADMIT_COARSE[7] = '{-10, -2, -1, 0, 1, 2, 10};

localparam longint ADMIT_OFFSET_CYCLES = 20_000;  // about 3,000 with a table reload or a reset
localparam longint ADMIT_HASH_CYCLES = 200_000;  // HASH_G2 about 75,000
localparam longint ADMIT_SEED_SPAN = 12;  // effect of INSTANTIATE, either side of admission
localparam longint ENABLE_SETTLE_CYCLES = 500;  // first job completed to SQ_HEAD read

// JOB INPUTS
// Bytes of the read that a job makes first once admitted, from first_input on
function automatic int unsigned first_input_bytes(job_case_t job);
  case (job.opcode)
    OPC_HASH_G2, OPC_HASH_G1: return job.msg_len;
    OPC_VERIFY_BATCH: return BATCH_RECORD_BYTES;
    default: return 96;
  endcase
endfunction

function automatic bit input_read(job_case_t job);
  return (job.msg_len > 0 && job.msg_addr != 0 && any_read(job.msg_addr, job.msg_len))
      || (job.sig_addr != 0 && any_read(job.sig_addr, 96))
      || (job.key_addr != 0 && any_read(job.key_addr, BATCH_RECORD_BYTES));
endfunction

function automatic void forget_inputs(job_case_t job);
  if (job.msg_addr != 0) forget_reads(job.msg_addr, job.msg_len);
  if (job.sig_addr != 0) forget_reads(job.sig_addr, 96);
  if (job.key_addr != 0) forget_reads(job.key_addr, BATCH_RECORD_BYTES);
endfunction

// A status that a descriptor gets at admission, before it reads anything
function automatic bit rejected_at_admission(int unsigned status);
  return status inside {ST_NO_CONSTANTS, ST_BAD_DST, ST_NO_SEED};
endfunction

// ONE OFFSET
// Clear the sticky bits and the reads, then place the write with the job's first input held
task automatic place_write(int unsigned index, logic [11:0] addr, logic [31:0] data,
                           longint offset, string what, output longint first_beat,
                           output longint last_beat, input bit hold_input = 1);
  job_case_t   job = cases[index];
  logic [63:0] slot = SQ_BASE + 64'(sq_tail * DESC_BYTES);
  host.write(REG_STICKY, '1);
  forget_inputs(job);
  write_at_descriptor(index, addr, data, offset, what, last_beat, -1, first_input(job),
                      hold_input ? first_input_bytes(job) : 0);
  first_beat = read_start_of(slot);
endtask

// A command that is refused while a descriptor is being validated, waits for admission or runs
// finds nothing fetched when it is taken before the first descriptor beat. Taken after the last
// beat, it finds the descriptor, whose job is held in flight.
function automatic void check_refusal_window(bit refused, longint taken, longint first_beat,
                                             longint last_beat, string what);
  if (taken < first_beat) begin
    check(!refused, $sformatf("%s: refused %0d cycles before the first descriptor beat", what,
                              first_beat - taken));
  end
  if (taken > last_beat) begin
    check(refused, $sformatf("%s: accepted %0d cycles after the last descriptor beat", what,
                             taken - last_beat));
  end
endfunction

// Release the held input, wait for the job and compare its status and reads with the order
task automatic expect_order(int unsigned index, bit command_first, int unsigned command_status,
                            int unsigned descriptor_status, string order, string what);
  job_case_t   job = cases[index];
  int unsigned want = command_first ? command_status : descriptor_status;
  int unsigned got;
  read_hold = 0;
  wait_all();
  got = expected[job.tag].completed_status;
  check(got == want, $sformatf("%s: %s, job completed %s, expected %s", what, order,
                               status_name(got), status_name(want)));
  if (rejected_at_admission(want)) begin
    check(!input_read(job), $sformatf("%s: job completed %s, yet it read its inputs", what,
                                      status_name(got)));
  end else begin
    check(input_read(job), $sformatf("%s: job completed %s without reading its inputs", what,
                                     status_name(got)));
  end
  $display("  %s, job %s", order, status_name(got));
endtask

// One error-log entry for a refusal, none otherwise
task automatic expect_refusal_log(bit refused, int unsigned code, int unsigned info, string what);
  if (refused) expect_error(code, info, what);
  expect_no_error(what);
endtask

// CONSTANT TABLE
// The part of the table that a job uses, reloaded after an accepted unlock cleared it
function automatic bit uses_g1_part(job_case_t job);
  return job.opcode == OPC_HASH_G1;
endfunction

task automatic load_part(job_case_t job);
  if (uses_g1_part(job)) load_consts(CONSTS_FILE, CONST_G1_FIRST, CONST_G1_LAST);
  else load_consts(CONSTS_FILE, CONST_G2_FIRST, CONST_G2_LAST);
endtask

// Written and locked before a sweep of a job that uses the part
task automatic ready_part(job_case_t job, inout logic [31:0] locked);
  if (locked[uses_g1_part(job) ? CONST_G1_COMPLETE : CONST_G2_COMPLETE]) return;
  host.write(REG_CONST_CTRL, 32'h0);
  load_part(job);
  lock_consts();
  locked = uses_g1_part(job) ? 32'h5 : 32'h3;
endtask

// Unlock of the locked table: refused when the descriptor came first (BUS_ERROR on the held
// read), accepted when it came first (NO_CONSTANTS, nothing read)
task automatic unlock_offset(int unsigned index, int offset, inout logic [31:0] locked);
  job_case_t   job = cases[index];
  longint      first_beat;
  longint      last_beat;
  logic [31:0] sticky;
  logic [31:0] ctrl;
  bit          refused;
  string       what = $sformatf("%s, unlock %0d cycles from the last descriptor beat", job.name,
                                offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  place_write(index, REG_CONST_CTRL, 32'h0, offset, what, first_beat, last_beat);

  host.read(REG_STICKY, sticky);
  refused = sticky[STICKY_UNLOCK_REFUSED];
  host.read(REG_CONST_CTRL, ctrl);
  check(sticky == (refused ? 32'h1 << STICKY_UNLOCK_REFUSED : 32'h0), $sformatf(
        "%s: STICKY reads %h", what, sticky));
  check(ctrl == (refused ? locked : 32'h0), $sformatf("%s: unlock %s, CONST_CTRL reads %h", what,
                                                      refused ? "refused" : "accepted", ctrl));
  check_refusal_window(refused, last_beat + offset, first_beat, last_beat, what);
  expect_order(index, !refused, job.alt_status, job.status,
               refused ? "unlock refused" : "unlock accepted", what);
  expect_refusal_log(refused, EV_UNLOCK_REFUSED, 0, what);

  // An accepted unlock cleared every written bit
  if (!refused) begin
    load_part(job);
    lock_consts();
    locked = uses_g1_part(job) ? 32'h5 : 32'h3;
    host.expect_reg(REG_CONST_CTRL, locked, '1, {what, ": relocked"});
  end
endtask

// Lock of the unlocked table with the job's part written: no refusal, the job passes admission
// only when the lock came first
task automatic lock_offset(int unsigned index, int offset);
  job_case_t   job = cases[index];
  longint      first_beat;
  longint      last_beat;
  logic [31:0] status;
  bit          lock_first;
  string       what = $sformatf("%s, lock %0d cycles from the last descriptor beat", job.name,
                                offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  host.write(REG_CONST_CTRL, 32'h0);
  load_part(job);
  host.expect_reg(REG_CONST_CTRL, 32'h0, '1, {what, ": unlocked"});
  place_write(index, REG_CONST_CTRL, 32'h1, offset, what, first_beat, last_beat);

  host.expect_reg(REG_CONST_CTRL, 32'h3, '1, {what, ": locked"});
  host.read(REG_STATUS, status);
  check(status[STATUS_CONST_LOCKED], $sformatf("%s: STATUS reads %h", what, status));
  host.expect_reg(REG_STICKY, 32'h0, '1, what);

  // Only the status tells the order here
  read_hold = 0;
  wait_all();
  lock_first = expected[job.tag].completed_status == job.status;
  expect_order(index, lock_first, job.status, job.alt_status,
               lock_first ? "lock first" : "admission first", what);
  expect_no_error(what);
  if (last_beat + offset < first_beat) begin
    check(lock_first, $sformatf("%s: a lock taken before the first descriptor beat came second",
                                what));
  end
endtask

// DST SLOTS
// Commit of the staged bytes to the slot that the job names. Refused when the descriptor came
// first (DST_COMMIT_REFUSED with the slot). Into an empty slot, the job then ends BAD_DST, and
// the reset that empties the slot again follows an accepted commit.
task automatic commit_offset(int unsigned index, int offset, string what, output bit refused,
                             output longint first_beat, output longint last_beat);
  job_case_t   job = cases[index];
  int unsigned slot = 32'(job.desc[31:24]);
  logic [31:0] sticky;
  logic [31:0] valid;
  logic [31:0] valid_before;

  host.read(REG_DST_VALID, valid_before);
  stage_dst(DST_STAGED_SLOT, dst_length[DST_STAGED_SLOT]);
  place_write(index, REG_DST_COMMIT, slot, offset, what, first_beat, last_beat);

  host.read(REG_STICKY, sticky);
  refused = sticky[STICKY_DST_COMMIT_REFUSED];
  host.read(REG_DST_VALID, valid);
  check(sticky == (refused ? 32'h1 << STICKY_DST_COMMIT_REFUSED : 32'h0), $sformatf(
        "%s: STICKY reads %h", what, sticky));
  check(valid == (refused ? valid_before : valid_before | (32'h1 << slot)), $sformatf(
        "%s: commit %s, DST_VALID reads %h, %h before", what, refused ? "refused" : "accepted",
        valid, valid_before));
endtask

// A descriptor rejected at admission counts only until its completion is queued, so a commit
// after that is accepted with the job BAD_DST. When the completion is queued cannot be seen at the
// ports, so the sweep checks the turn instead: commits accepted before the job (C), then refused
// (R), then accepted after a refusal showed the descriptor first (L).
function automatic bit orders_in_turn(string turn);
  int unsigned k = 0;
  int unsigned refusals = 0;
  while (k < turn.len() && turn[k] == "C") k++;
  while (k < turn.len() && turn[k] == "R") begin
    k++;
    refusals++;
  end
  if (refusals > 0) while (k < turn.len() && turn[k] == "L") k++;
  return k == turn.len();
endfunction

task automatic commit_empty_offset(int unsigned index, int offset, inout string turn);
  job_case_t job = cases[index];
  longint    first_beat;
  longint    last_beat;
  longint    completed_at;
  bit        refused;
  bit        after_job;
  string     what = $sformatf("%s, commit %0d cycles from the last descriptor beat", job.name,
                              offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  commit_offset(index, offset, what, refused, first_beat, last_beat);
  read_hold = 0;
  wait_all();
  completed_at = write_start_in(cq_base, cq_base + 64'(RING_ENTRIES * CPL_BYTES));
  after_job = !refused && expected[job.tag].completed_status == job.status;
  turn = {turn, refused ? "R" : after_job ? "L" : "C"};
  if (!after_job) check_refusal_window(refused, last_beat + offset, first_beat, last_beat, what);
  expect_order(index, !refused && !after_job, job.alt_status, job.status,
               refused ? "commit refused" : after_job ? $sformatf(
               "commit accepted %0d cycles before the completion's AW", completed_at - last_beat
               - offset) : "commit accepted", what);
  expect_refusal_log(refused, EV_DST_COMMIT_REFUSED, DST_EMPTY_SLOT, what);
  if (!refused) begin
    reset_dut();
    load_part(job);
    lock_consts();
    load_case_dsts();
    ring_setup();
  end
endtask

// A rewrite of the main slot under a job that names it. The job hashes with the bytes that the
// slot held at its admission, so its result tells the order. A short job finds the offsets where
// the order turns, and the hash runs whole at the last offset of each order.
task automatic rewrite_offset(int unsigned index, int twin, int offset, output bit refused);
  job_case_t job = cases[index];
  longint    first_beat;
  longint    last_beat;
  string     what = $sformatf("%s, commit over slot %0d %0d cycles from the last descriptor beat",
                              job.name, DST_MAIN_SLOT, offset);

  step(what);
  test_watchdog(twin >= 0 ? ADMIT_HASH_CYCLES : ADMIT_OFFSET_CYCLES, what);
  commit_offset(index, offset, what, refused, first_beat, last_beat);
  check_refusal_window(refused, last_beat + offset, first_beat, last_beat, what);
  if (!refused && twin >= 0) expected[job.tag].case_index = unsigned'(twin);
  expect_order(index, !refused, job.status, job.status,
               refused ? "commit refused" : "commit accepted", what);
  expect_refusal_log(refused, EV_DST_COMMIT_REFUSED, DST_MAIN_SLOT, what);
  if (!refused) load_dst(DST_MAIN_SLOT, dst_length[DST_MAIN_SLOT]);
endtask

task automatic test_admission_race();
  int unsigned hash = 0;
  int          last_accepted = RACE_FIRST - 1;
  int          first_refused = RACE_LAST + 1;
  int          sweeps[5];
  logic [31:0] locked = 32'h7;
  bit          refused;
  string       turn = "";

  batch_checker_present();
  load_cases("dv/tests/cases/top_admission_race.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);

  // Unlock: HASH_G2 and VERIFY_AGG densely, the other users of the table coarsely
  sweeps = '{find_case("unlock_hash"), find_case("unlock_agg"), find_case("unlock_fast"),
             find_case("unlock_batch"), find_case("unlock_hash_g1")};
  foreach (sweeps[s]) begin
    ready_part(cases[sweeps[s]], locked);
    if (s < 2) begin
      for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
        unlock_offset(sweeps[s], offset, locked);
      end
    end else begin
      foreach (ADMIT_COARSE[k]) unlock_offset(sweeps[s], ADMIT_COARSE[k], locked);
    end
  end

  // Lock, leaving the G2 part written and locked
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    lock_offset(find_case("unlock_hash"), offset);
  end

  // Commit into the empty slot
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    commit_empty_offset(find_case("commit_empty"), offset, turn);
  end
  check(orders_in_turn(turn), $sformatf("commit into the empty slot: orders %s by offset", turn));
  $display("  commit into the empty slot: orders %s from offset %0d", turn, RACE_FIRST);

  // Commit over the main slot: the turn found with the short job, then the whole hash either side
  hash = find_case("rewrite_old");
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    rewrite_offset(find_case("unlock_hash"), -1, offset, refused);
    if (!refused && offset > last_accepted) last_accepted = offset;
    if (refused && offset < first_refused) first_refused = offset;
  end
  check(last_accepted < first_refused, $sformatf(
        "commit over the main slot accepted at offset %0d and refused at %0d", last_accepted,
        first_refused));
  if (last_accepted >= RACE_FIRST) begin
    rewrite_offset(hash, find_case("rewrite_new"), last_accepted, refused);
    check(!refused, $sformatf("commit at offset %0d refused on the second run", last_accepted));
  end
  if (first_refused <= RACE_LAST) begin
    rewrite_offset(hash, find_case("rewrite_new"), first_refused, refused);
    check(refused, $sformatf("commit at offset %0d accepted on the second run", first_refused));
  end
  run_limit = 0;
  expect_no_error("admission races");
  batch_checker_finish("admission races");
endtask

// DRBG
// INSTANTIATE of the uninstantiated DRBG takes effect a fixed time after its write, measured here
// with nothing else running. The poll bounds the time from above by one register read.
task automatic instantiate_latency(output longint latency);
  logic [31:0] status;
  longint      written;
  drbg_write_seed({BATCH_ENTROPY, BATCH_NONCE});
  drbg_queue(DRBG_INSTANTIATE);
  host.write(REG_DRBG_CTRL, DRBG_INSTANTIATE);
  @(negedge clk);
  written = lite_w_cycle;
  drbg_seed_written = '0;
  do begin
    host.read(REG_DRBG_STATUS, status);
    @(negedge clk);
  end while (!status[DRBG_STATUS_INSTANTIATED] && cycle - written < DRBG_COMMAND_LIMIT);
  check(status[DRBG_STATUS_INSTANTIATED], $sformatf("INSTANTIATE: DRBG_STATUS reads %h", status));
  latency = lite_ar_cycle - written;
  $display("  INSTANTIATE seen %0d cycles after its write", latency);
endtask

// An accepted command took the seed words, and a refused one leaves the checker's queue
task automatic command_outcome(string what, output bit refused);
  logic [31:0] sticky;
  host.read(REG_STICKY, sticky);
  refused = sticky[STICKY_DRBG_REFUSED];
  check(sticky == (refused ? 32'h1 << STICKY_DRBG_REFUSED : 32'h0), $sformatf(
        "%s: STICKY reads %h", what, sticky));
  if (refused) begin
    void'(drbg_command_ops.pop_back());
    void'(drbg_command_seeds.pop_back());
  end else begin
    drbg_seed_written = '0;
  end
  drbg_wait_idle(what);
endtask

// INSTANTIATE whose effect lands near admission: the job passes admission (BAD_FLAGS on its
// signature) only when the effect came first, and ends NO_SEED without a read otherwise
task automatic instantiate_offset(int unsigned index, longint offset, output bit seeded_first);
  job_case_t   job = cases[index];
  longint      first_beat;
  longint      last_beat;
  logic [31:0] drbg;
  bit          refused;
  string       what = $sformatf("%s, INSTANTIATE %0d cycles from the last descriptor beat",
                                job.name, offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  drbg_write_seed({BATCH_ENTROPY, BATCH_NONCE});
  drbg_queue(DRBG_INSTANTIATE);
  place_write(index, REG_DRBG_CTRL, DRBG_INSTANTIATE, offset, what, first_beat, last_beat, 0);
  command_outcome(what, refused);
  check(!refused, $sformatf("%s: INSTANTIATE refused", what));
  drbg_status(drbg);
  check(drbg[DRBG_STATUS_INSTANTIATED] && !drbg[DRBG_STATUS_SELFTEST_FAILED], $sformatf(
        "%s: DRBG_STATUS reads %h", what, drbg));

  // Only the status tells the order here
  wait_all();
  seeded_first = expected[job.tag].completed_status == job.status;
  expect_order(index, seeded_first, job.status, job.alt_status,
               seeded_first ? "INSTANTIATE first" : "admission first", what);
  expect_no_error(what);
endtask

// INSTANTIATE or RESEED of the instantiated DRBG: accepted while jobs run and instantiated in
// either order, so the job passes admission at every offset
task automatic reseed_offset(int unsigned index, int unsigned command, int offset);
  job_case_t   job = cases[index];
  string       name = command == DRBG_RESEED ? "RESEED" : "INSTANTIATE";
  longint      first_beat;
  longint      last_beat;
  logic [31:0] drbg;
  bit          refused;
  string       what = $sformatf("%s, %s %0d cycles from the last descriptor beat", job.name,
                                name, offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  if (command == DRBG_RESEED) drbg_write_seed(RESEED_ENTROPY);
  else drbg_write_seed({BATCH_ENTROPY, BATCH_NONCE});
  drbg_queue(command);
  place_write(index, REG_DRBG_CTRL, command, longint'(offset), what, first_beat, last_beat, 0);
  command_outcome(what, refused);
  check(!refused, $sformatf("%s: %s refused", what, name));
  expect_order(index, 1, job.status, job.status, $sformatf("%s accepted", name), what);
  drbg_status(drbg);
  check(drbg[DRBG_STATUS_INSTANTIATED] && !drbg[DRBG_STATUS_RESEED_REQUIRED]
        && !drbg[DRBG_STATUS_SELFTEST_FAILED], $sformatf("%s: DRBG_STATUS reads %h", what, drbg));
  expect_no_error(what);
endtask

// UNINSTANTIATE against a HASH_G2, whose status it does not change: refused (DRBG_REFUSED with the
// command) when the descriptor came first
task automatic uninstantiate_offset(int unsigned index, int offset);
  job_case_t   job = cases[index];
  longint      first_beat;
  longint      last_beat;
  logic [31:0] drbg;
  bit          refused;
  string       what = $sformatf("%s, UNINSTANTIATE %0d cycles from the last descriptor beat",
                                job.name, offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  drbg_status(drbg);
  if (!drbg[DRBG_STATUS_INSTANTIATED]) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  drbg_queue(DRBG_UNINSTANTIATE);
  place_write(index, REG_DRBG_CTRL, DRBG_UNINSTANTIATE, longint'(offset), what, first_beat,
              last_beat);
  command_outcome(what, refused);
  drbg_status(drbg);
  check(drbg[DRBG_STATUS_INSTANTIATED] == refused, $sformatf(
        "%s: UNINSTANTIATE %s, DRBG_STATUS reads %h", what, refused ? "refused" : "accepted",
        drbg));
  check_refusal_window(refused, last_beat + offset, first_beat, last_beat, what);
  expect_order(index, !refused, job.status, job.status,
               refused ? "UNINSTANTIATE refused" : "UNINSTANTIATE accepted", what);
  expect_refusal_log(refused, EV_DRBG_REFUSED, DRBG_UNINSTANTIATE, what);
endtask

// CTRL.ENABLE
// ENABLE cleared while the descriptor is read. The descriptor still gets its completion, and a
// follower under the same doorbell is either fetched and completed or left for the next ENABLE,
// with SQ_HEAD and the reads of its entry agreeing.
task automatic enable_offset(int unsigned index, int unsigned follower, int offset);
  job_case_t   job = cases[index];
  job_case_t   behind = cases[follower];
  int unsigned head = (sq_tail + 1) % RING_ENTRIES;
  logic [63:0] behind_slot = SQ_BASE + 64'(head * DESC_BYTES);
  longint      last_beat;
  logic [31:0] value;
  bit          fetched;
  string       what = $sformatf("%s, ENABLE cleared %0d cycles from the last descriptor beat",
                                job.name, offset);

  step(what);
  test_watchdog(ADMIT_OFFSET_CYCLES, what);
  forget_inputs(job);
  forget_inputs(behind);
  write_at_descriptor(index, REG_CTRL, 32'h0, longint'(offset), what, last_beat, follower);
  host.expect_reg(REG_CTRL, 32'h0, '1, what);

  wait_job(job.name, ADMIT_OFFSET_CYCLES / 2);
  check(expected[job.tag].completed_status == job.status && input_read(job), $sformatf(
        "%s: job completed %s, input read %0b", what,
        status_name(expected[job.tag].completed_status), input_read(job)));
  wait_cycles(ENABLE_SETTLE_CYCLES);
  service_completions();
  fetched = any_read(behind_slot, DESC_BYTES);
  if (fetched) begin
    head = (head + 1) % RING_ENTRIES;
    wait_job(behind.name, ADMIT_OFFSET_CYCLES / 2);
  end else begin
    check(expected[behind.tag].pending && !input_read(behind), $sformatf(
          "%s: follower not fetched, yet it completed or read its inputs", what));
  end
  host.read(REG_SQ_HEAD, value);
  check(value == head, $sformatf("%s: follower %s, SQ_HEAD reads %0d, expected %0d", what,
                                 fetched ? "fetched" : "not fetched", value, head));
  $display("  follower %s before ENABLE was set again", fetched ? "fetched" : "not fetched");

  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_all();
  expect_no_error(what);
endtask

task automatic test_seed_race();
  int unsigned batch;
  longint      latency;
  int unsigned orders[2] = '{0, 0};
  bit          seeded_first;

  batch_checker_present();
  load_cases("dv/tests/cases/top_admission_race.cases", RESP_SLVERR);
  bring_up();
  batch = find_case("seed_bad_flags");

  // INSTANTIATE taking effect from before to after admission
  instantiate_latency(latency);
  drbg_uninstantiate();
  for (longint k = -ADMIT_SEED_SPAN; k <= ADMIT_SEED_SPAN; k++) begin
    instantiate_offset(batch, k - latency, seeded_first);
    orders[seeded_first]++;
    drbg_uninstantiate();
  end
  check(orders[0] > 0 && orders[1] > 0, $sformatf(
        "INSTANTIATE sweep: admission first at %0d offsets, INSTANTIATE first at %0d", orders[0],
        orders[1]));

  // INSTANTIATE and RESEED of the instantiated DRBG
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    reseed_offset(batch, DRBG_INSTANTIATE, offset);
  end
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    reseed_offset(batch, DRBG_RESEED, offset);
  end

  // UNINSTANTIATE against a job that does not use the DRBG, then ENABLE
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    uninstantiate_offset(find_case("unlock_hash"), offset);
  end
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    enable_offset(find_case("unlock_hash"), find_case("unlock_hash_g1"), offset);
  end
  run_limit = 0;
  expect_no_error("DRBG and ENABLE races");
  batch_checker_finish("DRBG and ENABLE races");
endtask

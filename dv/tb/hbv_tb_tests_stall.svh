// REJECTIONS BEHIND A STALLED BEAT
localparam int unsigned STALL_CYCLES = 2_000;
localparam longint STALL_REJECT_TARGET = 1_000;
localparam longint STALL_CASE_LIMIT = 3 * (ADMIT_CYCLES + STALL_CYCLES);
localparam int unsigned DESC_LENGTH_BYTE = 7;  // high byte of a descriptor's msg_len

// Kind of a case named stall_<kind>_at_<offset>
function automatic string stall_kind(string name);
  for (int k = name.len() - 4; k > 6; k--) begin
    if (name.substr(k, k + 3) == "_at_") return name.substr(6, k - 1);
  end
  return name;
endfunction

// Deciding beat's first R handshake to the completion's address handshake, -1 when either is
// missing or the job did not complete as the model says
function automatic longint deciding_latency(job_case_t job, logic [63:0] deciding = '1);
  logic [63:0] beat = (deciding == '1 ? job.offending : deciding) & ~64'hF;
  if (!read_cycle_of.exists(beat) || expected[job.tag].cpl_aw_cycle < 0
      || expected[job.tag].completed_status != job.status) begin
    return -1;
  end
  return expected[job.tag].cpl_aw_cycle - read_cycle_of[beat];
endfunction

// Worst latency and placement count of each kind, in the order first seen
typedef struct {
  longint      worst;
  int unsigned measured;
} stall_figure_t;

stall_figure_t stall_figures[string];
string         stall_kinds[$];
int unsigned   stall_held_jobs;
int unsigned   stall_unasked_jobs;
int unsigned   stall_done_jobs;

function automatic void stall_figures_clear();
  stall_figures.delete();
  stall_kinds.delete();
  stall_held_jobs = 0;
  stall_unasked_jobs = 0;
  stall_done_jobs = 0;
endfunction

// A descriptor's msg_len is decided by byte 7 of its ring entry, which only the host knows
function automatic bit decided_by_descriptor(string kind);
  return kind.len() > 5 && kind.substr(0, 4) == "desc_";
endfunction

// Post one case with the beat after its deciding byte held back, and return that byte
task automatic stall_post(int unsigned index, output logic [63:0] deciding);
  job_case_t job = cases[index];
  if (decided_by_descriptor(stall_kind(job.name))) begin
    logic [63:0] entry = SQ_BASE + 64'(sq_tail * DESC_BYTES);
    forget_reads(entry, DESC_BYTES);
    deciding = entry + 64'(DESC_LENGTH_BYTE);
  end else begin
    check(job.has_offending, $sformatf("%s: no deciding byte in the case file", job.name));
    deciding = job.offending;
  end
  stall_after(deciding, STALL_CYCLES);
  stall_held  = 0;
  stall_asked = 0;
  submit(index);
endtask

// Hold and latency checks of one completed case
function automatic void stall_measure(int unsigned index, logic [63:0] deciding);
  job_case_t job = cases[index];
  string     kind = stall_kind(job.name);
  longint    latency;

  if (!stall_figures.exists(kind)) begin
    stall_kinds.push_back(kind);
    stall_figures[kind] = '{worst: 0, measured: 0};
  end
  stall_done_jobs++;

  // A job may end before it asks for the line after its deciding byte, when that byte ends
  // its record or its read burst. A read of that line must meet the stall.
  if (stall_held) stall_held_jobs++;
  else if (stall_asked) begin
    check(0, $sformatf("%s: the line after the deciding byte at %h was read but not held",
                       job.name, deciding));
  end else stall_unasked_jobs++;

  latency = deciding_latency(job, deciding);
  if (latency < 0) begin
    check(0, $sformatf("%s: not measured, deciding beat not read or wrong completion", job.name));
    return;
  end
  if (trace) $display("%s: %0d cycles", job.name, latency);
  check(latency <= STALL_REJECT_TARGET, $sformatf(
        "%s: %0d cycles from the deciding byte's beat to the completion write, target %0d",
        job.name, latency, STALL_REJECT_TARGET));
  if (latency > stall_figures[kind].worst) stall_figures[kind].worst = latency;
  stall_figures[kind].measured++;
endfunction

function automatic void stall_report();
  foreach (stall_kinds[k]) begin
    $display("figure: %s, worst %0d cycles of %0d placements from the deciding byte to the completion write (target %0d)",
             stall_kinds[k], stall_figures[stall_kinds[k]].worst, stall_figures[stall_kinds[k]].measured,
             STALL_REJECT_TARGET);
  end
  $display("%0d of %0d jobs had the beat after the deciding byte held for %0d cycles, %0d ended without reading it",
           stall_held_jobs, stall_done_jobs, STALL_CYCLES, stall_unasked_jobs);
endfunction

// One job at a time, each with the beat after its deciding byte held back
task automatic stall_sweep(string path, string what);
  load_cases(path, RESP_SLVERR);
  bring_up();
  if (has_pairing && has_g1) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  stall_figures_clear();

  foreach (cases[i]) begin
    logic [63:0] deciding;
    stall_post(unsigned'(i), deciding);
    wait_all(STALL_CASE_LIMIT);
    stall_measure(unsigned'(i), deciding);
  end

  stall_report();
  expect_no_error(what);
  if (has_pairing && has_g1) batch_checker_finish(what);
endtask

task automatic test_stall_reject();
  stall_sweep(has_pairing ? "dv/tests/cases/top_stall_reject.cases"
                          : "dv/tests/cases/top_stall_reject_no_pairing.cases",
              "rejections behind a stalled beat");
endtask

// The case file of a build holds probes of its own commands only. The build without pairing
// skips every verify command, and the build without G1 skips CHECK_G1, VERIFY_FAST, VERIFY_BATCH
// and compressed keys.
task automatic test_stall_probe();
  string path = !has_pairing ? "dv/tests/cases/top_stall_probe_no_pairing.cases"
              : !has_g1      ? "dv/tests/cases/top_stall_probe_no_g1.cases"
                             : "dv/tests/cases/top_stall_probe.cases";
  int unsigned verify_probes = 0;

  stall_sweep(path, "stall probes");

  foreach (cases[i]) begin
    if (cases[i].opcode inside {OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH}) verify_probes++;
  end
  if (!has_pairing) begin
    check(verify_probes == 0, $sformatf("%0d verify probes in the case file of the build without pairing",
                                        verify_probes));
    $display("skipped: stall probes of VERIFY_FAST, VERIFY_AGG and VERIFY_BATCH, which the build without pairing lacks");
  end else if (!has_g1) begin
    $display("skipped: stall probes of CHECK_G1, VERIFY_FAST, VERIFY_BATCH and compressed keys, which the build without G1 lacks");
  end
endtask

// DESCRIPTOR CHECKS FROM THE FIRST BEAT
// The opcode, kfmt, count and msg_len checks are decided from the first 16 bytes of a ring entry,
// so BAD_LENGTH and INVALID of a descriptor are timed from its first beat: with the second beat
// held, and behind a descriptor that waits in admission for a context.
localparam int unsigned ST_BAD_LENGTH = 7;
localparam int unsigned DESC_BUSY_JOBS = 16;
localparam int unsigned DESC_FULL_JOBS = 18;  // two queued completions and sixteen contexts
localparam longint DESC_BEHIND_LIMIT = 600_000;  // about 250,000
localparam longint DESC_FULL_LIMIT = 40_000;  // about 8,000
localparam longint DESC_FETCH_LIMIT = 10_000;  // about 1,500 for each error
localparam longint DESC_SETTLE_CYCLES = 300;  // last beat of an entry to the register checks

function automatic logic [63:0] ring_slot(int unsigned index);
  return SQ_BASE + 64'(index % RING_ENTRIES * DESC_BYTES);
endfunction

function automatic bit rejected_early(int unsigned status);
  return status inside {ST_INVALID, ST_BAD_LENGTH};
endfunction

// Rejection timed from the first beat of its ring entry, which must come after a cycle
function automatic void desc_measure(string name, int unsigned ring, longint after, string what);
  job_case_t   job = cases[find_case(name)];
  logic [63:0] first_beat = ring_slot(ring);
  longint      latency = deciding_latency(job, first_beat);
  if (latency < 0) begin
    check(0, $sformatf("%s: not measured, first beat not read or wrong completion", name));
    return;
  end
  $display("figure: %s %s, %0d cycles from its first beat to the completion write (target %0d)",
           name, what, latency, STALL_REJECT_TARGET);
  check(latency <= STALL_REJECT_TARGET, $sformatf(
        "%s: %0d cycles from the first beat of its ring entry to the completion write, target %0d",
        name, latency, STALL_REJECT_TARGET));
  check(read_cycle_of[first_beat] > after, $sformatf(
        "%s: ring entry read at %0d, while the descriptor ahead waited for a context (until %0d at the earliest)",
        name, read_cycle_of[first_beat], after));
endfunction

task automatic desc_all_once(string what);
  int unsigned seen = completions_seen;
  wait_cycles(DESC_SETTLE_CYCLES);
  check(completions_seen == seen && seen == completions_expected, $sformatf(
        "%s: %0d completions for %0d descriptors", what, completions_seen, completions_expected));
  host.expect_reg(REG_SQ_HEAD, sq_tail, '1, {what, ": SQ_HEAD"});
  expect_no_error(what);
endtask

// Sixteen HASH_G2 jobs take every context and a seventeenth waits in admission, then a
// descriptor with msg_len 4097; a second valid HASH_G2 and one of an unknown opcode follow. The
// valid ones ahead take a context each, freed by a finished job, so the first beat of each
// rejected descriptor comes after as many result writes.
task automatic desc_behind_running();
  string       finished[$];
  string       behind[2] = '{"desc_behind_length", "desc_behind_opcode"};
  int unsigned ring[2];
  longint      writes[$];
  ready_mode_e mode = ready_mode;

  step("descriptors rejected from their first beat behind a valid one waiting for a context");
  ready_mode = READY_ALWAYS;
  test_watchdog(DESC_BEHIND_LIMIT, "descriptors behind sixteen HASH_G2 jobs");
  for (int unsigned k = 0; k < DESC_BUSY_JOBS; k++) begin
    finished.push_back($sformatf("desc_busy_%0d", k));
    post(find_case(finished[k]));
  end
  for (int unsigned k = 0; k < 2; k++) begin
    post(find_case($sformatf("desc_waiting_%0d", k)));
    ring[k] = sq_tail;
    forget_reads(ring_slot(ring[k]), DESC_BYTES);
    post(find_case(behind[k]));
  end
  doorbell();
  wait_all(DESC_BEHIND_LIMIT);

  finished.push_back("desc_waiting_0");
  foreach (finished[k]) begin
    logic [63:0] out = cases[find_case(finished[k])].out_addr;
    if (aw_cycle_of.exists(out)) writes.push_back(aw_cycle_of[out]);
  end
  writes.sort();
  foreach (behind[k]) begin
    desc_measure(behind[k], ring[k], writes.size() > k ? writes[k] : cycle,
                 "behind a HASH_G2 waiting for a context");
  end
  desc_all_once("descriptors behind sixteen HASH_G2 jobs");
  ready_mode = mode;
endtask

// The completion ring is full from the start, so two of eighteen CHECK_G2 jobs that fail on their
// flags fill the completion queue and sixteen keep their contexts. The next waits in admission
// until the ring is freed, and the descriptor behind it is read only then.
task automatic desc_behind_finished();
  int unsigned first = sq_tail;
  int unsigned ring = (first + DESC_FULL_JOBS + 1) % RING_ENTRIES;
  int unsigned seen = completions_seen;
  logic [31:0] head;
  longint      start;
  longint      freed;

  step("a descriptor rejected from its first beat behind one waiting for a context held by a finished job");
  test_watchdog(DESC_FULL_LIMIT, "descriptor behind finished jobs");
  host.write(REG_CQ_HEAD, (cq_next + 1) % RING_ENTRIES);
  for (int unsigned k = 0; k < DESC_FULL_JOBS; k++) post(find_case($sformatf("desc_full_%0d", k)));
  post(find_case("desc_full_waiting"));
  forget_reads(ring_slot(ring), DESC_BYTES);
  post(find_case("desc_full_behind"));
  doorbell();
  start = cycle;
  do begin
    wait_cycles(POLL_CYCLES);
    host.read(REG_SQ_HEAD, head);
  end while (head != 32'(ring) && cycle - start < DESC_FULL_LIMIT / 4);
  wait_cycles(DESC_SETTLE_CYCLES);
  host.expect_reg(REG_SQ_HEAD, ring, '1, "every context holding a finished job and one descriptor in admission");
  check(completions_seen == seen, "completion written into a full ring");

  freed = cycle;
  host.write(REG_CQ_HEAD, cq_next);
  cq_head = cq_next;
  wait_all(DESC_FULL_LIMIT / 2);
  desc_measure("desc_full_behind", ring, freed, "behind a descriptor waiting for a context held by a finished job");
  desc_all_once("descriptor behind finished jobs");
endtask

// One error response on one beat of a victim's ring entry, with a follower behind it. A victim
// rejected from its first 16 bytes keeps that completion and SQ_HEAD passes it; any other victim
// gets none, SQ_HEAD stays, and RESTART[0] reads it again.
task automatic desc_fetch_error(string victim_name, int unsigned beat, logic [1:0] resp);
  job_case_t   victim = cases[find_case(victim_name)];
  int unsigned index = sq_tail;
  logic [63:0] slot = ring_slot(index);
  logic [63:0] next_slot = ring_slot(index + 1);
  logic [63:0] last_beat = slot + 64'(DESC_BYTES - BEAT_BYTES);
  bit          kept = rejected_early(victim.status) && beat > 0;
  int unsigned seen = completions_seen;
  longint      posted;
  longint      restarted;
  string       what = $sformatf("%s, %s on beat %0d of ring entry %0d", victim_name, resp_name(resp), beat,
                                index);

  step(what);
  test_watchdog(DESC_FETCH_LIMIT, what);
  forget_reads(slot, 2 * DESC_BYTES);
  add_error(slot + 64'(beat * BEAT_BYTES), BEAT_BYTES, resp, 0);
  posted = cycle;
  post(find_case(victim_name));
  post(find_case("fetch_follower"));
  doorbell();
  wait_beat(last_beat, DESC_FETCH_LIMIT / 4);
  check(read_cycle_of.exists(last_beat), {what, ": last beat not read"});
  if (kept) wait_completions(seen + 1, STALL_REJECT_TARGET);
  wait_cycles(DESC_SETTLE_CYCLES);

  check(completions_seen == seen + (kept ? 1 : 0) && expected[victim.tag].pending == !kept,
        $sformatf("%s: %0d completions before RESTART[0], expected %0d", what,
                  completions_seen - seen, kept ? 1 : 0));
  host.expect_reg(REG_SQ_HEAD, kept ? (index + 1) % RING_ENTRIES : index, '1, {what, ": SQ_HEAD"});
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 1, what);
  expect_bit(REG_STICKY, EV_SQ_FETCH_ERROR - 1, 1, what);
  expect_bit(REG_IRQ_STATUS, IRQ_ERROR, 1, what);
  expect_error(EV_SQ_FETCH_ERROR, index, what);
  expect_no_error(what);
  check(first_read_in(next_slot, next_slot + 64'(DESC_BYTES), posted) < 0,
        {what, ": the next entry was read while the queue was stopped"});

  void'(error_windows.pop_back());
  clear_events();
  restarted = cycle;
  host.write(REG_RESTART, 32'h1);
  wait_all(DESC_FETCH_LIMIT / 2);
  check((first_read_in(slot, slot + 64'(DESC_BYTES), restarted) >= 0) == !kept, $sformatf(
        "%s: the entry was %0s after RESTART[0]", what, kept ? "read again" : "not read again"));
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 0, {what, ", after RESTART[0]"});
  desc_all_once({what, ", after RESTART[0]"});
endtask

// Every later beat with both error responses for the descriptors rejected from their first 16
// bytes, each later beat once for those that pass them, and beat 0 for all. A sample of three
// stands in for the sweep in a build compiled without optimization.
task automatic desc_fetch_errors(bit sweep);
  string      early[3] = '{"fetch_length", "fetch_opcode", "fetch_count"};
  string      late[2] = '{"fetch_bad_dst", "fetch_flags"};
  logic [1:0] responses[2] = '{RESP_SLVERR, RESP_DECERR};

  if (!sweep) begin
    desc_fetch_error("fetch_length", 1, RESP_SLVERR);
    desc_fetch_error("fetch_flags", 3, RESP_DECERR);
    desc_fetch_error("fetch_opcode", 0, RESP_DECERR);
    $display("skipped: the other fetch error placements, run in the default build and with +stall_desc_full");
    return;
  end
  foreach (early[k]) begin
    for (int unsigned beat = 1; beat < 4; beat++) begin
      foreach (responses[r]) desc_fetch_error(early[k], beat, responses[r]);
    end
  end
  foreach (late[k]) begin
    for (int unsigned beat = 1; beat < 4; beat++) desc_fetch_error(late[k], beat, responses[(beat + k) % 2]);
  end
  foreach (early[k]) desc_fetch_error(early[k], 0, responses[k % 2]);
  foreach (late[k]) desc_fetch_error(late[k], 0, responses[(k + 1) % 2]);
endtask

// Sixteen HASH_G2 jobs run for about 250,000 cycles, which the build without G1, compiled without
// optimization, takes minutes to simulate. That build leaves them out and samples the fetch errors
// unless +stall_desc_full is given.
task automatic test_stall_descriptor();
  bit full = has_g1 || $test$plusargs("stall_desc_full");

  load_cases(has_g1 ? "dv/tests/cases/top_stall_desc.cases" : "dv/tests/cases/top_stall_desc_no_g1.cases",
             RESP_SLVERR);
  bring_up();
  if (has_pairing && has_g1) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);

  step("descriptor lengths behind a stalled second beat");
  stall_figures_clear();
  foreach (cases[i]) begin
    logic [63:0] deciding;
    if (!has_prefix(cases[i].name, "stall_desc_")) continue;
    stall_post(unsigned'(i), deciding);
    wait_all(STALL_CASE_LIMIT);
    stall_measure(unsigned'(i), deciding);
  end
  stall_report();
  expect_no_error("descriptor lengths behind a stalled beat");

  if (full) desc_behind_running();
  else $display("skipped: descriptors behind sixteen HASH_G2 jobs, run in the default build and with +stall_desc_full");
  desc_behind_finished();
  desc_fetch_errors(full);
  if (has_pairing && has_g1) batch_checker_finish("descriptor checks from the first beat");
endtask

// Probes one at a time beside HASH_G2 jobs. While all of them are in field work the probes run
// in rounds. Once the first has finished, each probe's deciding beat is held until another result
// write has started, so that its completion meets the write port in use. A probe whose window from
// the deciding beat to its completion write overlaps a result write, from its address handshake
// to its response, is counted as sharing the port.
localparam int unsigned STALL_BUSY_HASHES = 12;
localparam int unsigned STALL_BUSY_ROUNDS = 40;
localparam longint STALL_BUSY_LIMIT = 400_000;

function automatic int unsigned busy_pending();
  int unsigned pending = 0;
  for (int unsigned k = 0; k < STALL_BUSY_HASHES; k++) begin
    if (expected[cases[find_case($sformatf("busy_hash_%0d", k))].tag].pending) pending++;
  end
  return pending;
endfunction

function automatic bit is_result_write(burst_event_t event_);
  for (int unsigned k = 0; k < STALL_BUSY_HASHES; k++) begin
    job_case_t hash = cases[find_case($sformatf("busy_hash_%0d", k))];
    if (event_.is_write && event_.addr >= hash.out_addr && event_.addr < hash.out_addr + 64'(RESULT_BYTES)) begin
      return 1;
    end
  end
  return 0;
endfunction

// Result writes of the HASH_G2 jobs outstanding at some cycle of a window, from the address
// handshake to the write response
function automatic int unsigned result_writes_between(longint first, longint last);
  int unsigned writes = 0;
  for (int unsigned k = 0; k < STALL_BUSY_HASHES; k++) begin
    logic [63:0] out = cases[find_case($sformatf("busy_hash_%0d", k))].out_addr;
    if (aw_cycle_of.exists(out) && aw_cycle_of[out] <= last
        && (ack_cycle_of[out] < 0 || ack_cycle_of[out] >= first)) begin
      writes++;
    end
  end
  return writes;
endfunction

// One probe, with its deciding beat held until a result write starts when aligned is set
task automatic busy_probe(int unsigned index, bit aligned, inout int unsigned shared,
                          inout longint worst_shared);
  job_case_t   job = cases[index];
  logic [63:0] deciding;
  logic [63:0] beat;
  longint      start = cycle;
  longint      latency;
  bit          found = 0;

  if (aligned) hold_reads(job.offending & ~64'hF, BEAT_BYTES);
  stall_post(index, deciding);
  beat = deciding & ~64'hF;
  if (aligned) begin
    while (!found && busy_pending() > 0 && cycle - start < STALL_BUSY_LIMIT) begin
      @(posedge clk);
      for (int i = burst_events.size() - 1; i >= 0 && burst_events[i].cycle >= start; i--) begin
        if (is_result_write(burst_events[i])) found = 1;
      end
      if (cycle % POLL_CYCLES == 0) service_completions();
    end
    read_hold = 0;
  end
  wait_job(job.name, STALL_CASE_LIMIT);
  stall_measure(index, deciding);

  latency = deciding_latency(job, deciding);
  if (latency >= 0 && result_writes_between(read_cycle_of[beat], expected[job.tag].cpl_aw_cycle) > 0) begin
    shared++;
    if (latency > worst_shared) worst_shared = latency;
  end
endtask

task automatic test_stall_busy();
  int unsigned probes[$];
  int unsigned shared = 0;
  int unsigned beside = 0;
  longint      worst_shared = 0;
  bit          found;

  load_cases("dv/tests/cases/top_stall_busy.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  stall_figures_clear();
  foreach (cases[i]) if (has_prefix(cases[i].name, "stall_")) probes.push_back(unsigned'(i));

  for (int unsigned k = 0; k < STALL_BUSY_HASHES; k++) post(find_case($sformatf("busy_hash_%0d", k)));
  doorbell();
  for (int unsigned k = 0; k < STALL_BUSY_HASHES; k++) begin
    job_case_t hash = cases[find_case($sformatf("busy_hash_%0d", k))];
    wait_burst(hash.msg_addr, hash.msg_addr + 64, 0, 0, 200_000, found);
    check(found, $sformatf("message read of busy_hash_%0d", k));
  end

  // Field unit loaded
  for (int unsigned round = 0; round < STALL_BUSY_ROUNDS && busy_pending() == STALL_BUSY_HASHES; round++) begin
    step($sformatf("round %0d of the probes beside %0d HASH_G2 jobs", round, STALL_BUSY_HASHES));
    foreach (probes[p]) begin
      if (busy_pending() == STALL_BUSY_HASHES) beside++;
      busy_probe(probes[p], 0, shared, worst_shared);
    end
  end

  // Write port in use
  step($sformatf("probes held for result writes, %0d HASH_G2 jobs in flight", busy_pending()));
  for (int unsigned p = 0; busy_pending() > 0 && p < 4 * probes.size(); p++) begin
    busy_probe(probes[p % probes.size()], 1, shared, worst_shared);
  end
  check(busy_pending() == 0, "the HASH_G2 jobs completed beside the probes");

  stall_report();
  $display("figure: %0d probes beside 12 HASH_G2 jobs in field work, %0d shared the write port with a result write, worst %0d cycles there (target %0d)",
           beside, shared, worst_shared, STALL_REJECT_TARGET);
  check(shared > 0, "a probe's completion met a result write");
  wait_all();
  expect_no_error("stall probes beside HASH_G2 jobs");
  batch_checker_finish("stall probes beside HASH_G2 jobs");
endtask

// NOT_ON_CURVE OF A TRUSTED KEY
localparam longint CURVE_REJECT_TARGET = 60_000;
localparam int unsigned CURVE_BUSY_HASHES = 12;
localparam longint CURVE_CASE_LIMIT = 300_000;
localparam longint CURVE_RUN_LIMIT = 500_000;

// A VERIFY_AGG of 127 trusted keys with one off the curve, and the jobs that follow it in the
// same doorbell
task automatic curve_case(string name, string followers[$]);
  job_case_t   job = cases[find_case(name)];
  int unsigned busy = 0;
  longint      latency;
  longint      start;

  for (int unsigned k = 0; k < CURVE_BUSY_HASHES; k++) begin
    if (expected[cases[find_case($sformatf("busy_hash_%0d", k))].tag].pending) busy++;
  end
  step($sformatf("%s with %0d HASH_G2 jobs in flight", name, busy));
  post(find_case(name));
  foreach (followers[k]) post(find_case(followers[k]));
  doorbell();
  start = cycle;
  while (expected[job.tag].pending && cycle - start < CURVE_CASE_LIMIT) wait_cycles(64);
  check(!expected[job.tag].pending, $sformatf("%s completed within %0d cycles", name,
                                              CURVE_CASE_LIMIT));

  latency = deciding_latency(job);
  if (latency < 0) begin
    check(0, $sformatf("%s: not measured, last key beat not read or wrong completion", name));
    return;
  end
  $display("figure: %s, %0d cycles from the last byte of the key to the completion write (target %0d)",
           name, latency, CURVE_REJECT_TARGET);
  check(latency <= CURVE_REJECT_TARGET, $sformatf("%s: NOT_ON_CURVE after %0d cycles, target %0d",
                                                  name, latency, CURVE_REJECT_TARGET));
endtask

// One set of HASH_G2 jobs runs under every case. The build without G1 posts the fault at the
// last record with 127 valid trusted keys behind it, then the first and the middle record, each
// once the one before has completed. The default build runs the last record alone.
task automatic test_no_g1_curve();
  string none[$];
  string followers[$];
  bit    found;

  load_cases(has_g1 ? "dv/tests/cases/top_no_g1_curve_default.cases"
                    : "dv/tests/cases/top_no_g1_curve.cases", RESP_SLVERR);
  bring_up();
  for (int unsigned k = 0; k < CURVE_BUSY_HASHES; k++) post(find_case($sformatf("busy_hash_%0d", k)));
  doorbell();
  for (int unsigned k = 0; k < CURVE_BUSY_HASHES; k++) begin
    job_case_t hash = cases[find_case($sformatf("busy_hash_%0d", k))];
    wait_burst(hash.msg_addr, hash.msg_addr + 64, 0, 0, 200_000, found);
    check(found, $sformatf("message read of busy_hash_%0d", k));
  end

  if (!has_g1) followers.push_back("agg_127_message_error");
  curve_case("agg_off_curve_last", followers);
  if (!has_g1) begin
    curve_case("agg_off_curve_first", none);
    curve_case("agg_off_curve_middle", none);
  end
  wait_all(CURVE_RUN_LIMIT);
  expect_no_error("NOT_ON_CURVE of a trusted key");
endtask

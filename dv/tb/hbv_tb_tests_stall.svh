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

task automatic test_stall_descriptor();
  stall_sweep(has_g1 ? "dv/tests/cases/top_stall_desc.cases" : "dv/tests/cases/top_stall_desc_no_g1.cases",
              "descriptor lengths behind a stalled beat");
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

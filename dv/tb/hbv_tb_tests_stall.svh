// REJECTIONS BEHIND A STALLED BEAT
localparam int unsigned STALL_CYCLES = 2_000;
localparam longint STALL_REJECT_TARGET = 1_000;
localparam longint STALL_CASE_LIMIT = 3 * (ADMIT_CYCLES + STALL_CYCLES);

// Kind of a case named stall_<kind>_at_<offset>
function automatic string stall_kind(string name);
  for (int k = name.len() - 4; k > 6; k--) begin
    if (name.substr(k, k + 3) == "_at_") return name.substr(6, k - 1);
  end
  return name;
endfunction

// Deciding beat's first R handshake to the completion's address handshake, -1 when either is
// missing or the job did not complete as the model says
function automatic longint deciding_latency(job_case_t job);
  logic [63:0] beat = job.offending & ~64'hF;
  if (!read_cycle_of.exists(beat) || expected[job.tag].cpl_aw_cycle < 0
      || expected[job.tag].completed_status != job.status) begin
    return -1;
  end
  return expected[job.tag].cpl_aw_cycle - read_cycle_of[beat];
endfunction

// One job at a time, each with the beat after its deciding byte held back
task automatic test_stall_reject();
  longint worst[string];
  int unsigned measured[string];
  string kinds[$];
  int unsigned held = 0;
  int unsigned unasked = 0;
  int unsigned done = 0;

  load_cases(has_pairing ? "dv/tests/cases/top_stall_reject.cases"
                         : "dv/tests/cases/top_stall_reject_no_pairing.cases", RESP_SLVERR);
  bring_up();
  if (has_pairing && has_g1) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);

  foreach (cases[i]) begin
    job_case_t job = cases[i];
    string kind = stall_kind(job.name);
    longint latency;
    if (!job.has_offending) begin
      check(0, $sformatf("%s: no deciding byte in the case file", job.name));
      continue;
    end
    if (!worst.exists(kind)) begin
      kinds.push_back(kind);
      worst[kind] = 0;
      measured[kind] = 0;
    end

    stall_after(job.offending, STALL_CYCLES);
    stall_held = 0;
    stall_asked = 0;
    submit(unsigned'(i));
    wait_all(STALL_CASE_LIMIT);
    done++;

    // A job may end before it asks for the line after its deciding byte, when that byte ends
    // its record or its read burst. A read of that line must meet the stall.
    if (stall_held) held++;
    else if (stall_asked) begin
      check(0, $sformatf("%s: the line after the deciding byte at %h was read but not held",
                         job.name, job.offending));
    end else unasked++;

    latency = deciding_latency(job);
    if (latency < 0) begin
      check(0, $sformatf("%s: not measured, deciding beat not read or wrong completion", job.name));
      continue;
    end
    if (trace) $display("%s: %0d cycles", job.name, latency);
    check(latency <= STALL_REJECT_TARGET, $sformatf(
          "%s: %0d cycles from the deciding byte's beat to the completion write, target %0d",
          job.name, latency, STALL_REJECT_TARGET));
    if (latency > worst[kind]) worst[kind] = latency;
    measured[kind]++;
  end

  foreach (kinds[k]) begin
    $display("figure: %s, worst %0d cycles of %0d placements from the deciding byte to the completion write (target %0d)",
             kinds[k], worst[kinds[k]], measured[kinds[k]], STALL_REJECT_TARGET);
  end
  $display("%0d of %0d jobs had the beat after the deciding byte held for %0d cycles, %0d ended without reading it",
           held, done, STALL_CYCLES, unasked);
  expect_no_error("rejections behind a stalled beat");
  if (has_pairing && has_g1) batch_checker_finish("rejections behind a stalled beat");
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

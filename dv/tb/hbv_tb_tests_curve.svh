// NOT_ON_CURVE IN EVERY COMMAND
// A case reads its whole list before the fault can be decided, so its limit grows with the list.
localparam longint CURVE_RECORD_CYCLES = 1_000;
localparam longint CURVE_HASH_READ_LIMIT = 20_000;
// Longer than the target, so that a decision that waits for the next beat fails by itself
localparam int unsigned CURVE_STALL_CYCLES = 62_000;

longint      curve_worst[string];
int unsigned curve_measured[string];
string       curve_kinds[$];

function automatic longint curve_limit(job_case_t job);
  longint records = job.opcode inside {OPC_CHECK_G1, OPC_CHECK_G2} ? 1 : longint'(job.count);
  return WATCHDOG_MULTIPLE * (ADMIT_CYCLES + CURVE_REJECT_TARGET + records * CURVE_RECORD_CYCLES);
endfunction

function automatic int unsigned curve_busy_count();
  int unsigned busy = 0;
  for (int unsigned k = 0; k < CURVE_BUSY_HASHES; k++) begin
    if (expected[cases[find_case($sformatf("busy_hash_%0d", k))].tag].pending) busy++;
  end
  return busy;
endfunction

// Post again every busy HASH_G2 job that has completed, and wait until each has read its message.
// Older jobs may complete during that wait, so the round repeats until all are in flight.
task automatic curve_refill();
  for (int round = 0; round < 4 && curve_busy_count() < CURVE_BUSY_HASHES; round++) begin
    int unsigned posted[$];
    longint      start;

    for (int unsigned k = 0; k < CURVE_BUSY_HASHES; k++) begin
      int unsigned index = find_case($sformatf("busy_hash_%0d", k));
      if (expected[cases[index].tag].pending) continue;
      forget_reads(cases[index].msg_addr, 1);
      post(index);
      posted.push_back(index);
    end
    doorbell();

    start = cycle;
    foreach (posted[n]) begin
      logic [63:0] beat = cases[posted[n]].msg_addr & ~64'hF;
      while (!read_cycle_of.exists(beat) && cycle - start < CURVE_HASH_READ_LIMIT) wait_cycles(16);
      check(read_cycle_of.exists(beat), $sformatf("message read of %s", cases[posted[n]].name));
    end
  end
endtask

// The busy jobs are aborted once the probes are done, to save the rest of their field work. A job
// that completes before its abort gives OK and an ABORT_UNKNOWN_TAG entry of its tag.
task automatic curve_abort_busy();
  int unsigned tags[$];
  logic [31:0] count;

  for (int unsigned k = 0; k < CURVE_BUSY_HASHES; k++) begin
    int unsigned tag = cases[find_case($sformatf("busy_hash_%0d", k))].tag;
    if (!expected[tag].pending) continue;
    expected[tag].alt_status = ST_ABORTED;
    abort(tag);
    tags.push_back(tag);
  end
  wait_all();

  wait_cycles(64);
  host.read(REG_ERRLOG_COUNT, count);
  repeat (count[4:0]) begin
    logic [31:0] entry;
    bit          late = 0;
    host.read(REG_ERRLOG, entry);
    foreach (tags[n]) begin
      if (entry[30:24] == 7'(EV_ABORT_UNKNOWN_TAG) && entry[23:0] == 24'(tags[n])
          && expected[tags[n]].completed_status == ST_OK) begin
        late = 1;
      end
    end
    check(late, $sformatf("error log entry %h after the aborts of the busy jobs", entry));
  end
endtask

task automatic curve_probe(int unsigned index, string load);
  job_case_t   job = cases[index];
  string       kind = {stall_kind(job.name), " ", load};
  longint      limit = curve_limit(job);
  longint      start;
  longint      latency;
  int unsigned busy;

  if (!job.has_offending) begin
    check(0, $sformatf("%s: no offending byte in the case file", job.name));
    return;
  end
  if (!curve_worst.exists(kind)) begin
    curve_kinds.push_back(kind);
    curve_worst[kind] = 0;
    curve_measured[kind] = 0;
  end

  if (load == "busy") curve_refill();
  if (load == "stalled") begin
    stall_after(job.offending, CURVE_STALL_CYCLES);
    stall_held  = 0;
    stall_asked = 0;
    limit += CURVE_STALL_CYCLES;
  end
  busy = curve_busy_count();
  submit(index);
  start = cycle;
  while (expected[job.tag].pending && cycle - start < limit) wait_cycles(16);
  check(!expected[job.tag].pending, $sformatf("%s (%s) completed within %0d cycles", job.name,
                                              load, limit));
  service_completions();
  if (load == "stalled") begin
    $display("%s: the beat after the last byte was %0s", job.name,
             stall_held ? "held" : stall_asked ? "asked for but not held" : "not asked for");
    check(stall_held || !stall_asked, $sformatf("%s: the beat after the last byte was read but not held",
                                                job.name));
  end

  latency = deciding_latency(job);
  if (latency < 0) begin
    check(0, $sformatf("%s (%s): not measured, last byte not read or wrong completion", job.name,
                       load));
    return;
  end
  $display("figure: %s %s, %0d HASH_G2 in flight, %0d cycles from the last byte of the encoding to the completion write",
           job.name, load, busy, latency);
  check(latency <= CURVE_REJECT_TARGET, $sformatf("%s (%s): NOT_ON_CURVE after %0d cycles, target %0d",
                                                  job.name, load, latency, CURVE_REJECT_TARGET));
  if (load == "busy") begin
    check(busy == CURVE_BUSY_HASHES, $sformatf("%s: %0d HASH_G2 jobs in flight, expected %0d",
                                               job.name, busy, CURVE_BUSY_HASHES));
  end
  if (latency > curve_worst[kind]) curve_worst[kind] = latency;
  curve_measured[kind]++;
endtask

// Every case alone on an idle engine, then every case again behind 12 HASH_G2 jobs. With
// +curve_long the lists run at their full length. With +curve_stall every case runs once more on
// an idle engine, with the beat after the last byte of its encoding held back.
task automatic test_curve_reject();
  string build = !has_pairing ? "no_pairing" : !has_g1 ? "no_g1" : "";
  string suffix = $test$plusargs("curve_long") ? "_long" : "";
  string path = {"dv/tests/cases/top_curve", build == "" ? "" : {"_", build}, suffix, ".cases"};

  load_cases(path, RESP_SLVERR);
  bring_up();
  if (has_pairing && has_g1) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);

  step("NOT_ON_CURVE on an idle engine");
  foreach (cases[i]) begin
    if (!has_prefix(cases[i].name, "curve_")) continue;
    curve_probe(unsigned'(i), "idle");
    wait_all(curve_limit(cases[i]));
  end

  step($sformatf("NOT_ON_CURVE behind %0d HASH_G2 jobs", CURVE_BUSY_HASHES));
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, "curve_")) curve_probe(unsigned'(i), "busy");
  end
  curve_abort_busy();

  if ($test$plusargs("curve_stall")) begin
    step($sformatf("NOT_ON_CURVE with the next beat held for %0d cycles", CURVE_STALL_CYCLES));
    foreach (cases[i]) begin
      if (!has_prefix(cases[i].name, "curve_")) continue;
      curve_probe(unsigned'(i), "stalled");
      wait_all(curve_limit(cases[i]) + CURVE_STALL_CYCLES);
    end
  end

  foreach (curve_kinds[k]) begin
    $display("figure: %s, worst %0d cycles of %0d placements (target %0d)", curve_kinds[k],
             curve_worst[curve_kinds[k]], curve_measured[curve_kinds[k]], CURVE_REJECT_TARGET);
  end
  expect_no_error("NOT_ON_CURVE in every command");
  if (has_pairing && has_g1) batch_checker_finish("NOT_ON_CURVE in every command");
endtask

// RING INDEX REUSE WHILE THE JOBS RUN TO THEIR END
// A VERIFY_FAST, a VERIFY_AGG and a HASH_G2 at ring indices 0 to 2 run while a lap of fillers
// brings SQ_TAIL round. New descriptors with other inputs, lengths, tags and output addresses are
// then posted at those indices, and again near the end of the first verify jobs, and every job
// runs to its completion. The rejected fillers must complete in ring order, because the interface
// specification (Rings) admits descriptors in ring order.
localparam longint RING_REUSE_CYCLES = 800_000;  // about 620,000
localparam longint RING_LAP_CYCLES = 20_000;  // about 4,300
localparam longint RING_TAIL_CYCLES = 5_000;  // about 200
// The third lap starts this many cycles after the first jobs are posted, so that the late verify
// jobs read their signatures about 16,000 cycles before the first VERIFY_FAST completes. It
// follows the length of a verify job and needs retuning when the microcode changes.
localparam longint RING_LATE_CYCLES = 300_000;
localparam longint RING_JOBS_CYCLES = 450_000;  // the last job ends about 310,000 after the tail

// First read burst that starts in [lo, hi) at or after a cycle, or -1
function automatic longint first_read_in(logic [63:0] lo, logic [63:0] hi, longint after);
  foreach (burst_events[i]) begin
    if (!burst_events[i].is_write && burst_events[i].addr >= lo && burst_events[i].addr < hi
        && burst_events[i].cycle >= after) begin
      return burst_events[i].cycle;
    end
  end
  return -1;
endfunction

// Byte writes among the watched beats in [lo, hi), and the cycle of the first, or -1
function automatic int unsigned byte_writes(logic [63:0] lo, logic [63:0] hi, output longint first);
  int unsigned count = 0;
  first = -1;
  foreach (watched_beats[i]) begin
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      logic [63:0] addr = watched_beats[i].addr + 64'(b);
      if (watched_beats[i].strobes[b] && addr >= lo && addr < hi) begin
        count++;
        if (first < 0) first = watched_beats[i].cycle;
      end
    end
  end
  return count;
endfunction

// Every result byte written exactly once with the model's value, and no byte beside the result.
// The first write to the range is returned.
function automatic longint expect_result_once(job_case_t job);
  int unsigned writes[RESULT_BYTES];
  int unsigned wrong = 0;
  int unsigned missing = 0;
  int unsigned repeated = 0;
  int unsigned beside;
  longint      first;
  longint      unused;
  foreach (writes[k]) writes[k] = 0;
  foreach (watched_beats[i]) begin
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      logic [63:0] addr = watched_beats[i].addr + 64'(b);
      if (watched_beats[i].strobes[b] && addr >= job.out_addr
          && addr < job.out_addr + 64'(RESULT_BYTES)) begin
        int unsigned k = 32'(addr - job.out_addr);
        writes[k]++;
        if (watched_beats[i].data[8*b+:8] != job.result[k]) wrong++;
      end
    end
  end
  foreach (writes[k]) begin
    if (writes[k] == 0) missing++;
    if (writes[k] > 1) repeated++;
  end
  beside = byte_writes(job.out_addr - 64'(BEAT_BYTES), job.out_addr, unused)
      + byte_writes(job.out_addr + 64'(RESULT_BYTES), job.out_addr + 64'(RESULT_BYTES + BEAT_BYTES),
                    unused);
  check(missing == 0 && repeated == 0 && wrong == 0 && beside == 0, $sformatf(
        "%s: result at %h: %0d bytes not written, %0d written twice or more, %0d unlike the model",
        job.name, job.out_addr, missing, repeated, wrong));
  check(beside == 0, $sformatf("%s: %0d bytes written beside the result", job.name, beside));
  void'(byte_writes(job.out_addr, job.out_addr + 64'(RESULT_BYTES), first));
  return first;
endfunction

// Fillers up to the last ring index, then one filler there, the jobs at indices 0 to 2 of the next
// lap and one filler behind them
task automatic ring_lap(job_case_t jobs[3], string what, ref int unsigned filler_order[$],
                        output longint lap_start);
  while (sq_tail != RING_ENTRIES - 1) begin
    filler_order.push_back(sq_tail);
    post(next_filler());
  end
  doorbell();
  serve_until_head(RING_ENTRIES - 1, RING_LAP_CYCLES, {what, ", fillers"});

  lap_start = cycle;
  filler_order.push_back(sq_tail);
  post(next_filler());
  foreach (jobs[k]) post(find_case(jobs[k].name));
  filler_order.push_back(sq_tail);
  post(next_filler());
  doorbell();
  serve_until_head(4, RING_TAIL_CYCLES, {what, ", new descriptors"});
endtask

function automatic logic [63:0] first_input(job_case_t job);
  case (job.opcode)
    OPC_HASH_G2, OPC_HASH_G1: return job.msg_addr;
    OPC_VERIFY_BATCH: return job.key_addr;
    default: return job.sig_addr;
  endcase
endfunction

// A VERIFY_AGG takes its message address from its first pair record
function automatic logic [63:0] message_of(job_case_t job);
  logic [63:0] message = job.msg_addr;
  if (job.opcode == OPC_VERIFY_AGG) begin
    for (int unsigned i = 0; i < 8; i++) message[8*i+:8] = mem_peek(job.key_addr + 64'(8 + i));
  end
  return message;
endfunction

function automatic longint completed_at(job_case_t job);
  return expected[job.tag].cpl_aw_cycle;
endfunction

task automatic test_ring_reuse();
  string       kinds[3] = '{"fast", "agg", "hash"};
  job_case_t   old_job[3];
  job_case_t   new_job[3];
  job_case_t   late_job[3];
  longint      new_read[3];
  longint      late_input[3];
  longint      fetched[3];
  longint      fetched_late[3];
  longint      message_read[3];
  longint      result_write[3];
  bit          job_tag[int unsigned];
  int unsigned filler_order[$];
  int unsigned filler_seen[$];
  int unsigned seen;
  longint      posted;
  longint      lap_start;
  longint      late_start;
  longint      unused;
  test_watchdog(RING_REUSE_CYCLES, "the ring reuse test");
  load_cases("dv/tests/cases/top_ring_reuse.cases", RESP_SLVERR);
  bring_up();
  shared_tags = 1;
  foreach (kinds[k]) begin
    old_job[k]  = cases[find_case({"ring_old_", kinds[k]})];
    new_job[k]  = cases[find_case({"ring_new_", kinds[k]})];
    late_job[k] = cases[find_case({"ring_late_", kinds[k]})];
    job_tag[old_job[k].tag]  = 1;
    job_tag[new_job[k].tag]  = 1;
    job_tag[late_job[k].tag] = 1;
    watch_writes(old_job[k].out_addr - 64'(BEAT_BYTES), RESULT_BYTES + 2 * BEAT_BYTES);
    watch_writes(new_job[k].out_addr - 64'(BEAT_BYTES), RESULT_BYTES + 2 * BEAT_BYTES);
    watch_writes(late_job[k].out_addr - 64'(BEAT_BYTES), RESULT_BYTES + 2 * BEAT_BYTES);
  end

  step("ring indices 0 to 2 come round while their jobs run");
  posted = cycle;
  foreach (old_job[k]) post(find_case(old_job[k].name));
  ring_lap(new_job, "second lap", filler_order, lap_start);

  step("the same indices again near the end of the first verify jobs");
  while (cycle - posted < RING_LATE_CYCLES) begin
    wait_cycles(POLL_CYCLES);
    service_completions();
  end
  ring_lap(late_job, "third lap", filler_order, late_start);

  step("every job runs to its completion");
  wait_all(RING_JOBS_CYCLES);

  // Each new job must have read its first input before the job it replaced completed, and each
  // late verify job before the first verify job at its index completed
  foreach (new_job[k]) begin
    fetched[k] = first_read(SQ_BASE + 64'(k * DESC_BYTES), lap_start);
    new_read[k] = first_read_in(first_input(new_job[k]), first_input(new_job[k]) + 64'(BEAT_BYTES),
                                lap_start);
    check(fetched[k] >= 0, $sformatf("ring index %0d not fetched again", k));
    check(new_read[k] >= 0 && new_read[k] < completed_at(old_job[k]), $sformatf(
          "%s read its first input at %0d, %s completed at %0d", new_job[k].name, new_read[k],
          old_job[k].name, completed_at(old_job[k])));

    fetched_late[k] = first_read(SQ_BASE + 64'(k * DESC_BYTES), late_start);
    late_input[k] = first_read_in(first_input(late_job[k]),
                                  first_input(late_job[k]) + 64'(BEAT_BYTES), late_start);
    check(fetched_late[k] >= 0 && late_input[k] >= 0, $sformatf(
          "ring index %0d not fetched or its input not read after the third lap", k));
    if (k == 2) continue;
    check(late_input[k] < completed_at(old_job[k]), $sformatf(
          "%s read its first input at %0d, %s completed at %0d", late_job[k].name, late_input[k],
          old_job[k].name, completed_at(old_job[k])));
  end

  // The first verify jobs read their messages for the hash only after their indices were fetched
  // again
  foreach (old_job[k]) begin
    logic [63:0] message = message_of(old_job[k]);
    if (k == 2) continue;
    message_read[k] = first_read_in(message, message + 64'(BEAT_BYTES), fetched[k]);
    check(fetched[k] >= 0 && message_read[k] >= 0, $sformatf(
          "%s read no message after ring index %0d was fetched again", old_job[k].name, k));
  end

  // Each HASH_G2 result lands once at its admitted address. Nothing is written at the output
  // addresses of the verify descriptors.
  result_write[0] = expect_result_once(old_job[2]);
  result_write[1] = expect_result_once(new_job[2]);
  result_write[2] = expect_result_once(late_job[2]);
  check(result_write[0] > fetched[2], $sformatf(
        "%s wrote its result at %0d, before ring index 2 was fetched again at %0d", old_job[2].name,
        result_write[0], fetched[2]));
  foreach (kinds[k]) begin
    job_case_t at_index[3] = '{old_job[k], new_job[k], late_job[k]};
    foreach (at_index[j]) begin
      job_case_t job = at_index[j];
      if (k < 2) begin
        check(byte_writes(job.out_addr - 64'(BEAT_BYTES),
                          job.out_addr + 64'(RESULT_BYTES + BEAT_BYTES), unused) == 0,
              $sformatf("%s: bytes written at its unused output address", job.name));
      end
      $display("ring index %0d: %s %s at %0d, first input read at %0d", k, job.name,
               status_name(expected[job.tag].completed_status), completed_at(job) - posted,
               first_read_in(first_input(job), first_input(job) + 64'(BEAT_BYTES), posted) - posted);
    end
  end
  $display("second lap posted at %0d, indices 0 to 2 fetched again at %0d, %0d and %0d",
           lap_start - posted, fetched[0] - posted, fetched[1] - posted, fetched[2] - posted);
  $display("third lap posted at %0d, indices 0 to 2 fetched again at %0d, %0d and %0d",
           late_start - posted, fetched_late[0] - posted, fetched_late[1] - posted,
           fetched_late[2] - posted);
  $display("first verify jobs read their messages at %0d and %0d", message_read[0] - posted,
           message_read[1] - posted);
  $display("HASH_G2 results written at %0d, %0d and %0d", result_write[0] - posted,
           result_write[1] - posted, result_write[2] - posted);

  // Rejected fillers in ring order
  foreach (completion_log[i]) begin
    if (!job_tag.exists(completion_log[i].tag)) filler_seen.push_back(completion_log[i].ring_index);
  end
  check(filler_seen.size() == filler_order.size(), $sformatf(
        "%0d filler completions for %0d fillers", filler_seen.size(), filler_order.size()));
  foreach (filler_order[k]) begin
    if (k < filler_seen.size() && filler_seen[k] != filler_order[k]) begin
      check(0, $sformatf("filler completion %0d names ring index %0d, expected %0d", k,
                         filler_seen[k], filler_order[k]));
      break;
    end
  end
  seen = completions_seen;
  wait_cycles(2000);
  check(completions_seen == seen, "completion after every descriptor had one");
  host.expect_reg(REG_CQ_TAIL, cq_next, '1, "CQ_TAIL after the reused indices");
  host.expect_reg(REG_SQ_HEAD, sq_tail, '1, "SQ_HEAD after the reused indices");
  expect_bit(REG_STATUS, STATUS_IDLE, 1, "reused indices");
  expect_no_error("reused indices");
  shared_tags = 0;
  $display("ring reuse: %0d cycles", cycle);
endtask

// DESCRIPTORS REJECTED FROM THEIR FIRST BEAT
// A HASH_G2 with msg_len 4097 is rejected from the first 16 bytes of its ring entry, with the
// second beat of the entry held for 2,000 cycles. Its completion is written while that beat is
// held, and from then on the descriptor no longer counts for the unlock, DST commit and
// UNINSTANTIATE refusals (interface specification, Constant table). The same entry with its last
// two beats failing keeps its one completion, moves SQ_HEAD past it and stops the queue.
localparam int unsigned HEAD_HOLD_CYCLES = 2_000;
localparam longint HEAD_TEST_CYCLES = 200_000;
localparam string HEAD_CASE = "stall_desc_hash_g2_4097_at_7";
localparam int unsigned HEAD_DST_SLOT = 1;
localparam int unsigned STICKY_FETCH_ERROR = 3;

function automatic string head_verdict(bit refused);
  if (refused) return "refused";
  return "accepted";
endfunction

// Unlock, DST commit and UNINSTANTIATE, each checked against the expected refusal
task automatic head_commands(bit refuse, string what);
  logic [31:0] sticky;

  stage_dst(HEAD_DST_SLOT, dst_length[HEAD_DST_SLOT]);
  host.write(REG_STICKY, '1);
  host.write(REG_DST_COMMIT, HEAD_DST_SLOT);
  host.read(REG_STICKY, sticky);
  check(sticky[STICKY_DST_COMMIT_REFUSED] == refuse, $sformatf(
        "%s: DST commit %s", what, head_verdict(sticky[STICKY_DST_COMMIT_REFUSED])));
  if (sticky[STICKY_DST_COMMIT_REFUSED]) expect_error(EV_DST_COMMIT_REFUSED, HEAD_DST_SLOT, what);

  if (has_pairing && has_g1) begin
    drbg_command(DRBG_UNINSTANTIATE);
    check(drbg_last_accepted != refuse, $sformatf(
          "%s: UNINSTANTIATE %s", what, head_verdict(!drbg_last_accepted)));
    if (!drbg_last_accepted) expect_error(EV_DRBG_REFUSED, DRBG_UNINSTANTIATE, what);
  end

  host.write(REG_STICKY, '1);
  host.write(REG_CONST_CTRL, 32'h0);
  host.read(REG_STICKY, sticky);
  check(sticky[STICKY_UNLOCK_REFUSED] == refuse, $sformatf(
        "%s: unlock %s", what, head_verdict(sticky[STICKY_UNLOCK_REFUSED])));
  if (sticky[STICKY_UNLOCK_REFUSED]) expect_error(EV_UNLOCK_REFUSED, 0, what);
  expect_no_error(what);
endtask

task automatic test_head_refusals();
  int unsigned index;
  job_case_t   job;
  logic [63:0] entry;
  longint      start;

  load_cases("dv/tests/cases/top_stall_desc.cases", RESP_SLVERR);
  test_watchdog(HEAD_TEST_CYCLES, "descriptors rejected from their first beat");
  bring_up();
  if (has_pairing && has_g1) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  index = find_case(HEAD_CASE);
  job = cases[index];

  // completion written while the rest of the entry is held
  step("commands after the completion of a descriptor rejected from its first beat");
  entry = SQ_BASE + 64'(sq_tail * DESC_BYTES);
  forget_reads(entry, DESC_BYTES);
  stall_after(entry, HEAD_HOLD_CYCLES);
  stall_held  = 0;
  stall_asked = 0;
  submit(index);
  start = cycle;
  while (expected[job.tag].pending && cycle - start < HEAD_HOLD_CYCLES / 2) begin
    wait_cycles(16);
    service_completions();
  end
  check(!expected[job.tag].pending, $sformatf("%s completed within %0d cycles", job.name,
                                              HEAD_HOLD_CYCLES / 2));
  check(!read_cycle_of.exists(entry + 64'(BEAT_BYTES)), "second beat of the entry still held");
  head_commands(0, "completion written, second beat held");
  check(!read_cycle_of.exists(entry + 64'(BEAT_BYTES)), "second beat held through the commands");

  // the same commands once the entry has been read
  step("the same commands once the entry has been read");
  while (!read_cycle_of.exists(entry + 64'(3 * BEAT_BYTES)) && cycle - start < 4 * HEAD_HOLD_CYCLES) begin
    wait_cycles(16);
  end
  wait_cycles(16);
  host.write(REG_CONST_CTRL, 32'h0);
  load_consts("dv/tests/cases/loaded_consts.hex");
  lock_consts();
  if (has_pairing && has_g1) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  head_commands(0, "entry read");

  // later beats failing after the head was rejected
  step("later beats of a rejected entry failing");
  host.write(REG_CONST_CTRL, 32'h0);
  load_consts("dv/tests/cases/loaded_consts.hex");
  lock_consts();
  entry = SQ_BASE + 64'(sq_tail * DESC_BYTES);
  add_error(entry + 64'(2 * BEAT_BYTES), 2 * BEAT_BYTES, RESP_SLVERR, 0);
  begin
    int unsigned ring_index = sq_tail;
    submit(index);
    wait_all(20_000);
    host.expect_reg(REG_SQ_HEAD, sq_tail, '1, "SQ_HEAD past the rejected entry");
    expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 1, "fetch error after a rejected head");
    expect_bit(REG_STICKY, STICKY_FETCH_ERROR, 1, "fetch error after a rejected head");
    expect_error(EV_SQ_FETCH_ERROR, ring_index, "fetch error after a rejected head");
  end
  error_windows.delete();
  host.write(REG_RESTART, 32'h1);
  submit(index);
  wait_all(20_000);
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 0, "after RESTART[0]");
  expect_no_error("after RESTART[0]");
endtask

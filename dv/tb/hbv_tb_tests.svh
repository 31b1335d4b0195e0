// HELPERS
localparam logic [31:0] IDLE_LOCKED = (32'h1 << STATUS_IDLE) | (32'h1 << STATUS_CONST_LOCKED) |
    (32'h1 << STATUS_BUS_IDLE);

task automatic rw_field(logic [11:0] addr, logic [31:0] value, logic [31:0] readback,
                        logic [31:0] restore);
  host.write(addr, value);
  host.expect_reg(addr, readback, '1, "read/write");
  host.write(addr, restore);
endtask

task automatic ignored_write(logic [11:0] addr);
  logic [31:0] old_value;
  host.read(addr, old_value);
  host.write(addr, ~old_value);
  host.expect_reg(addr, old_value, '1, "read-only");
endtask

task automatic expect_bit(logic [11:0] addr, int unsigned position, bit value, string what);
  logic [31:0] data;
  host.read(addr, data);
  check(data[position] == value, $sformatf(
        "%s: bit %0d of register %h is %0b", what, position, addr, data[position]));
endtask

task automatic read_build();
  logic [31:0] data;
  host.read(REG_BUILD, data);
  contexts = 32'(data[7:0]);
  check(data[7:0] == 8'(build_contexts) && data[8] == has_pairing && data[9] == has_g1, $sformatf(
        "BUILD reads %h, expected %0d contexts, HAS_PAIRING %0b, HAS_G1 %0b", data, build_contexts,
        has_pairing, has_g1));
endtask

// ID and every field of BUILD, the version included, right after reset and again after a job
task automatic check_identity(string when);
  logic [31:0] data;
  host.expect_reg(REG_ID, ID_VALUE, '1, {"ID ", when});
  host.read(REG_BUILD, data);
  check(data[7:0] == 8'(build_contexts), $sformatf(
        "BUILD %s reads %h: CONTEXTS %0d, expected %0d", when, data, data[7:0], build_contexts));
  check(data[8] == has_pairing && data[9] == has_g1, $sformatf(
        "BUILD %s reads %h: HAS_PAIRING %0b, HAS_G1 %0b, expected %0b and %0b", when, data, data[8],
        data[9], has_pairing, has_g1));
  check(data[31:24] == VERSION_MAJOR && data[23:16] == VERSION_MINOR, $sformatf(
        "BUILD %s reads %h: version %0d.%0d, expected %0d.%0d", when, data, data[31:24],
        data[23:16], VERSION_MAJOR, VERSION_MINOR));
endtask

task automatic wait_sq_head(int unsigned value, longint limit, string what);
  logic [31:0] head;
  longint start = cycle;
  do begin
    host.read(REG_SQ_HEAD, head);
    check(head[31:8] == 0, $sformatf("SQ_HEAD reads %h", head));
    if (head[7:0] != 8'(value)) wait_cycles(POLL_CYCLES);
  end while (head[7:0] != 8'(value) && cycle - start < limit);
  check(head[7:0] == 8'(value), $sformatf("%s: SQ_HEAD %0d, expected %0d", what, head[7:0], value));
endtask

task automatic wait_completions(int unsigned count, longint limit);
  longint start = cycle;
  while (completions_seen < count && cycle - start < limit) @(posedge clk);
endtask

task automatic consume(int unsigned count);
  cq_head = (cq_head + count) % RING_ENTRIES;
  host.write(REG_CQ_HEAD, cq_head);
endtask

task automatic clear_events();
  host.write(REG_STICKY, 32'hFFFF_FFFF);
  host.write(REG_IRQ_STATUS, 32'h3);
endtask

task automatic reset_values(string when);
  host.expect_reg(REG_CTRL, 32'h0, '1, when);
  host.expect_reg(REG_STATUS, STATUS_RESET, '1, when);
  host.expect_reg(REG_SQ_BASE_LO, 32'h0, '1, when);
  host.expect_reg(REG_SQ_BASE_HI, 32'h0, '1, when);
  host.expect_reg(REG_SQ_HEAD, 32'h0, '1, when);
  host.expect_reg(REG_SQ_TAIL, 32'h0, '1, when);
  host.expect_reg(REG_CQ_BASE_LO, 32'h0, '1, when);
  host.expect_reg(REG_CQ_BASE_HI, 32'h0, '1, when);
  host.expect_reg(REG_CQ_TAIL, 32'h0, '1, when);
  host.expect_reg(REG_CQ_HEAD, 32'h0, '1, when);
  host.expect_reg(REG_IRQ_STATUS, 32'h0, '1, when);
  host.expect_reg(REG_IRQ_ENABLE, 32'h0, '1, when);
  host.expect_reg(REG_IRQ_COALESCE, 32'h1, '1, when);
  host.expect_reg(REG_STICKY, 32'h0, '1, when);
  host.expect_reg(REG_ERRLOG_COUNT, 32'h0, '1, when);
  host.expect_reg(REG_ERRLOG, 32'h0, '1, when);
  host.expect_reg(REG_CONST_CTRL, 32'h0, '1, when);
  host.expect_reg(REG_CONST_INDEX, 32'h0, '1, when);
  host.expect_reg(REG_DST_STAGE_LEN, 32'h0, '1, when);
  host.expect_reg(REG_DST_VALID, 32'h0, '1, when);
  host.expect_reg(REG_PERF_MUL_ISSUES, 32'h0, '1, when);
  host.expect_reg(REG_PERF_MUL_ISSUES + 12'd4, 32'h0, '1, when);
  host.expect_reg(REG_PERF_LIN_ISSUES, 32'h0, '1, when);
  host.expect_reg(REG_PERF_LIN_ISSUES + 12'd4, 32'h0, '1, when);
  host.expect_reg(REG_PERF_COMPLETIONS, 32'h0, '1, when);
  host.expect_reg(REG_PERF_COMPLETIONS + 12'd4, 32'h0, '1, when);
  irq_low(when);
endtask

// irq_o may be registered, so it is sampled two cycles after the access that changes it
task automatic irq_low(string when);
  wait_cycles(2);
  check(!irq, $sformatf("%s: irq_o is high", when));
endtask

function automatic logic [7:0] committed_slots();
  logic [7:0] mask = '0;
  for (int unsigned slot = 0; slot < 8; slot++) mask[slot] = dst_present[slot];
  return mask;
endfunction

// REGISTERS AND RESET
task automatic test_regs();
  logic [31:0] data;
  bit          found;

  // reset values
  step("reset values");
  host.expect_reg(REG_ID, ID_VALUE, '1, "ID");
  read_build();
  reset_values("after reset");
  host.expect_reg(12'h038, 32'h0, '1, "unmapped");
  host.expect_reg(12'h13C, 32'h0, '1, "unmapped");
  host.expect_reg(12'hFFC, 32'h0, '1, "unmapped");

  // read/write fields
  step("read/write fields");
  rw_field(REG_CTRL, 32'hFFFF_FFFF, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_DRAIN), 32'h0);
  rw_field(REG_SQ_BASE_LO, 32'hFFFF_FFC0, 32'hFFFF_FFC0, 32'h0);
  rw_field(REG_SQ_BASE_HI, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0);
  rw_field(REG_SQ_TAIL, 32'hFFFF_FFFF, 32'hFF, 32'h0);
  rw_field(REG_CQ_BASE_LO, 32'hFFFF_FFF0, 32'hFFFF_FFF0, 32'h0);
  rw_field(REG_CQ_BASE_HI, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0);
  rw_field(REG_CQ_HEAD, 32'hFFFF_FFFF, 32'hFF, 32'h0);
  rw_field(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h3, 32'h0);
  rw_field(REG_IRQ_COALESCE, 32'hFFFF_FFFF, 32'hFFFF_00FF, 32'h1);
  rw_field(REG_CONST_INDEX, 32'hFFFF_FFFF, 32'hFF, 32'h0);
  rw_field(REG_DST_STAGE_LEN, 32'hFFFF_FFFF, 32'hFF, 32'h0);
  ignored_write(REG_ID);
  ignored_write(REG_BUILD);
  ignored_write(REG_STATUS);
  ignored_write(REG_SQ_HEAD);
  ignored_write(REG_CQ_TAIL);
  ignored_write(REG_DST_VALID);
  ignored_write(REG_ERRLOG_COUNT);
  host.write(12'h038, 32'hFFFF_FFFF);
  host.expect_reg(12'h038, 32'h0, '1, "unmapped after write");
  reset_values("after field writes");

  // refusals while a job runs
  step("refusals while a job runs");
  load_cases("dv/tests/cases/top_hash.cases", RESP_DECERR);
  bring_up();
  host.expect_reg(REG_DST_VALID, {24'h0, committed_slots()}, '1, "committed slots");
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 1, "locked");
  submit_named("hash_one");
  wait_burst(cases[find_case("hash_one")].msg_addr, cases[find_case("hash_one")].msg_addr + 64, 0,
             0, 100_000, found);
  check(found, "message of hash_one read");
  host.write(REG_CONST_CTRL, 32'h0);
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 1, "unlock while busy");
  expect_bit(REG_STICKY, EV_UNLOCK_REFUSED - 1, 1, "unlock while busy");
  expect_error(EV_UNLOCK_REFUSED, 0, "unlock while busy");
  host.write(REG_CONST_INDEX, 32'd70);
  host.write(REG_CONST_DATA, 32'h1234_5678);
  expect_bit(REG_STICKY, EV_CONST_WRITE_REFUSED - 1, 1, "constant write while locked");
  expect_error(EV_CONST_WRITE_REFUSED, 70, "constant write while locked");
  host.write(REG_DST_STAGE_LEN, 32'd4);
  host.write(REG_DST_STAGE_DATA, 32'h6463_6261);
  host.write(REG_DST_COMMIT, 32'd3);
  expect_bit(REG_STICKY, EV_DST_COMMIT_REFUSED - 1, 1, "DST commit while busy");
  expect_error(EV_DST_COMMIT_REFUSED, 3, "DST commit while busy");
  host.expect_reg(REG_DST_VALID, {24'h0, committed_slots()}, '1, "DST commit while busy");
  expect_bit(REG_IRQ_STATUS, IRQ_ERROR, 1, "refusals");
  expect_bit(REG_STATUS, STATUS_IDLE, 0, "job in flight");
  wait_all();
  host.expect_reg(REG_STATUS, IDLE_LOCKED, '1, "idle and locked");

  // the same requests while idle
  step("the same requests while idle");
  host.write(REG_DST_STAGE_LEN, 32'd0);
  host.write(REG_DST_COMMIT, 32'd4);
  expect_error(EV_DST_COMMIT_REFUSED, 4, "DST commit of length 0");
  host.write(REG_DST_STAGE_LEN, 32'd3);
  host.write(REG_DST_STAGE_DATA, 32'h0063_6261);
  host.write(REG_DST_COMMIT, 32'd3);
  host.expect_reg(REG_DST_VALID, {24'h0, committed_slots() | 8'h08}, '1, "DST commit while idle");
  host.write(REG_CONST_CTRL, 32'h0);
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 0, "unlock while idle");
  expect_no_error("idle commit and unlock");
  host.write(REG_STICKY, 32'hFFFF_FFFF);
  host.expect_reg(REG_STICKY, 32'h0, '1, "STICKY after clear");
  host.write(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
  expect_bit(REG_IRQ_STATUS, IRQ_ERROR, 0, "IRQ_STATUS after clear");

  // error log overflow
  step("error log overflow");
  lock_consts();
  for (int unsigned k = 0; k < 17; k++) host.write(REG_CONST_DATA, k);
  host.expect_reg(REG_ERRLOG_COUNT, 32'd16, '1, "full error log");
  expect_bit(REG_STICKY, EV_ERRLOG_OVERFLOW - 1, 1, "error log overflow");
  for (int unsigned k = 0; k < 16; k++) begin
    host.read(REG_ERRLOG, data);
    check(data[31] && data[30:24] == 7'(EV_CONST_WRITE_REFUSED), $sformatf(
          "error log entry %0d reads %h", k, data));
  end
  host.expect_reg(REG_ERRLOG, 32'h0, '1, "empty error log");
  clear_events();

  // reset while idle, then an access in the first cycle after release
  step("reset while idle, then an access in the first cycle after release");
  reset_dut();
  host.read(REG_CTRL, data);
  check(data == 0, $sformatf("first-cycle read of CTRL after an idle reset gives %h", data));
  reset_values("after an idle reset");

  // reset in mid-traffic
  step("reset in mid-traffic");
  bring_up();
  for (int unsigned k = 0; k < 4; k++) post(find_case($sformatf("hash_flight_%0d", k)));
  doorbell();
  wait_burst(cases[find_case("hash_flight_3")].msg_addr, cases[find_case("hash_flight_3"
             )].msg_addr + 64, 0, 0, 100_000, found);
  check(found, "traffic before the reset");
  wait_cycles(3000);
  reset_dut(5);
  host.read(REG_CTRL, data);
  check(data == 0, $sformatf("first-cycle read of CTRL after a reset in traffic gives %h", data));
  reset_values("after a reset in traffic");
  wait_cycles(20_000);
  check(completions_seen == 0, "no completion from a job of before the reset");

  // a write in the first cycle, then the block works again
  step("a write in the first cycle, then the block works again");
  reset_dut(3);
  host.write(REG_IRQ_ENABLE, 32'h1);
  host.expect_reg(REG_IRQ_ENABLE, 32'h1, '1, "first-cycle write");
  host.write(REG_IRQ_ENABLE, 32'h0);
  bring_up();
  submit_named("hash_flight_4");
  wait_all();
  expect_no_error("after resets");
endtask

// RINGS
// Fill the completion ring with 255 rejected fillers and leave them unconsumed
task automatic fill_completion_ring();
  for (int unsigned k = 0; k < RING_ENTRIES - 1; k++) post(sq_tail);
  doorbell();
  wait_completions(completions_expected, 400_000);
  wait_cycles(1000);
  check(completions_seen == completions_expected, "ring filled");
  host.expect_reg(REG_CQ_TAIL, (cq_head + RING_ENTRIES - 1) % RING_ENTRIES, '1,
                  "CQ_TAIL of a full ring");
endtask

task automatic test_rings();
  logic [31:0] data;
  int unsigned seen;
  int unsigned head;

  load_cases("dv/tests/cases/top_filler.cases", RESP_SLVERR);
  read_build();
  bring_up(0, 0);

  // descriptor fetch error, then RESTART[0]
  step("descriptor fetch error, then RESTART[0]");
  add_error(SQ_BASE + 64'(DESC_BYTES), DESC_BYTES, RESP_DECERR, 0);
  for (int unsigned k = 0; k < 3; k++) post(k);
  doorbell();
  wait_completions(1, 20_000);
  wait_cycles(2000);
  check(completions_seen == 1, $sformatf(
        "%0d completions before the fetch error, expected 1", completions_seen));
  host.expect_reg(REG_SQ_HEAD, 32'd1, '1, "SQ_HEAD after fetch error");
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 1, "fetch error");
  expect_bit(REG_STICKY, EV_SQ_FETCH_ERROR - 1, 1, "fetch error");
  expect_bit(REG_IRQ_STATUS, IRQ_ERROR, 1, "fetch error");
  expect_error(EV_SQ_FETCH_ERROR, 1, "fetch error");
  error_windows.delete();
  host.write(REG_RESTART, 32'h1);
  wait_all(200_000);
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 0, "after RESTART[0]");
  clear_events();

  // completion write error, then RESTART[1] writes the same entry again
  step("completion write error, then RESTART[1] writes the same entry again");
  seen = completions_seen;
  add_error(CQ_BASE + 64'(cq_next * CPL_BYTES), CPL_BYTES, RESP_SLVERR, 1);
  submit(3);
  submit(4);
  wait_cycles(5000);
  check(completions_seen == seen, "no completion counted while the completion write fails");
  host.expect_reg(REG_CQ_TAIL, cq_next, '1, "CQ_TAIL after completion write error");
  expect_bit(REG_STATUS, STATUS_CQ_STOPPED, 1, "completion write error");
  expect_bit(REG_STICKY, EV_CQ_WRITE_ERROR - 1, 1, "completion write error");
  expect_error(EV_CQ_WRITE_ERROR, cq_next, "completion write error");
  error_windows.delete();
  host.write(REG_RESTART, 32'h2);
  wait_all(200_000);
  expect_bit(REG_STATUS, STATUS_CQ_STOPPED, 0, "after RESTART[1]");
  expect_no_error("after RESTART");
  clear_events();

  // a full completion ring: rejected descriptors stop admission
  step("a full completion ring stops admission behind a rejected descriptor");
  fill_completion_ring();
  head = sq_tail;
  for (int unsigned k = 0; k < 8; k++) post((head + k) % RING_ENTRIES);
  doorbell();
  wait_cycles(20_000);
  seen = completions_seen;
  check(seen == completions_expected - 8, $sformatf(
        "%0d completions written into a full ring", seen - (completions_expected - 8)));
  host.expect_reg(REG_SQ_HEAD, (head + 3) % RING_ENTRIES, '1,
                  "SQ_HEAD with two completions queued and one waiting in admission");
  expect_bit(REG_STATUS, STATUS_IDLE, 0, "full ring");
  consume(1);
  wait_cycles(5000);
  check(completions_seen == seen + 1, $sformatf(
        "%0d completions after one entry was freed, expected 1", completions_seen - seen));
  host.expect_reg(REG_SQ_HEAD, (head + 4) % RING_ENTRIES, '1, "SQ_HEAD after one entry was freed");
  wait_all(400_000);
  expect_no_error("full ring, rejected descriptors");

  // a full completion ring: finished jobs keep their contexts
  step("a full completion ring holds finished jobs in their contexts");
  fill_completion_ring();
  head = sq_tail;
  for (int unsigned k = 0; k < contexts + 6; k++) post(find_case($sformatf("ring_check_g2_%0d", k)));
  doorbell();
  wait_sq_head((head + contexts + 3) % RING_ENTRIES, batch_budget(), "every context holding a finished job");
  wait_cycles(50_000);
  seen = completions_seen;
  check(seen == completions_expected - contexts - 6, $sformatf(
        "%0d completions written into a full ring", seen - (completions_expected - contexts - 6)));
  host.expect_reg(REG_SQ_HEAD, (head + contexts + 3) % RING_ENTRIES, '1,
                  "SQ_HEAD with every context holding a finished job");
  wait_all();
  expect_no_error("full ring, finished jobs");

  // interrupt coalescing by count
  step("interrupt coalescing by count");
  host.write(REG_IRQ_COALESCE, 32'd4);
  host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMPLETION);
  clear_events();
  irq_low("coalescing start");
  for (int unsigned k = 0; k < 8; k++) begin
    seen = completions_seen;
    submit((sq_tail + 7) % RING_ENTRIES);
    wait_completions(seen + 1, 20_000);
    wait_cycles(50);
    if (k % 4 != 3) begin
      irq_low($sformatf("completion %0d of 4", k % 4 + 1));
    end else begin
      check(irq, $sformatf("irq_o low after completion 4 of 4 (round %0d)", k / 4));
      host.write(REG_IRQ_STATUS, 32'h1 << IRQ_COMPLETION);
      irq_low("after clearing COMPLETION");
    end
    wait_all(20_000);
  end

  // interrupt coalescing by timer
  step("interrupt coalescing by timer");
  host.write(REG_IRQ_COALESCE, (32'd1000 << 16) | 32'd200);
  clear_events();
  seen = completions_seen;
  submit((sq_tail + 7) % RING_ENTRIES);
  wait_completions(seen + 1, 20_000);
  while (cycle < last_completion_cycle + 900) @(posedge clk);
  irq_low("900 cycles into a 1000-cycle timer");
  while (cycle < last_completion_cycle + 1100) @(posedge clk);
  check(irq, "irq_o low 1100 cycles into a 1000-cycle timer");
  host.read(REG_IRQ_STATUS, data);
  check(data[IRQ_COMPLETION], "COMPLETION after the timer");
  wait_all(20_000);
  clear_events();
endtask

// VALIDATION
task automatic test_validate();
  int unsigned tag;

  // table unlocked
  step("table unlocked");
  load_cases("dv/tests/cases/top_unlocked.cases", RESP_SLVERR);
  bring_up(0);
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();

  // descriptor checks with the table locked
  step("descriptor checks with the table locked");
  lock_consts();
  load_cases("dv/tests/cases/top_validate.cases", RESP_SLVERR);
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();
  expect_no_error("descriptor checks");

  // abort of a tag that matches no job
  step("abort of a tag that matches no job");
  host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
  clear_events();
  abort(32'h5A);
  expect_error(EV_ABORT_UNKNOWN_TAG, 32'h5A, "abort while idle");
  expect_bit(REG_STICKY, EV_ABORT_UNKNOWN_TAG - 1, 1, "abort while idle");
  expect_bit(REG_IRQ_STATUS, IRQ_ERROR, 1, "abort while idle");
  check(irq, "irq_o low after an error event with ERROR enabled");
  clear_events();
  irq_low("after clearing ERROR");

  tag = cases[find_case("hash_ok")].tag;
  submit_named("hash_ok");
  wait_sq_head(sq_tail, 20_000, "hash_ok fetched");
  abort((tag + 1) % 256);
  expect_error(EV_ABORT_UNKNOWN_TAG, (tag + 1) % 256, "abort of another tag");
  wait_all();
  expect_no_error("validation");
endtask

// HASH_G2 END TO END
task automatic test_hash();
  longint start;
  longint total;
  load_cases("dv/tests/cases/top_hash.cases", RESP_DECERR);
  bring_up();
  host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMPLETION);

  start = cycle;
  submit_named("hash_one");
  wait_all(0, 1);
  $display("one HASH_G2 job: %0d cycles from doorbell to completion",
           last_completion_cycle - start);
  if ($test$plusargs("hash_one")) return;  // gate-level runs stop after the first job

  foreach (cases[i]) begin
    if (cases[i].name.substr(
            0, 8
        ) == "hash_len_" || cases[i].name.substr(
            0, 13
        ) == "hash_dst_slot_") begin
      post(unsigned'(i));
    end
  end
  doorbell();
  wait_all(0, 1);

  start = cycle;
  for (int unsigned k = 0; k < 16; k++) post(find_case($sformatf("hash_flight_%0d", k)));
  doorbell();
  wait_all(0, 1);
  $display("16 HASH_G2 jobs: %0d cycles", last_completion_cycle - start);

  host.read64(REG_PERF_COMPLETIONS, total);
  check(total == 24, $sformatf("PERF_COMPLETIONS reads %0d, expected 24", total));
  host.expect_reg(REG_STATUS, IDLE_LOCKED, '1, "idle after HASH_G2 jobs");
  expect_no_error("HASH_G2");
endtask

// RESULT WRITE SPLIT AT 4 KIB
task automatic test_split();
  job_case_t split;
  load_cases("dv/tests/cases/top_hash.cases", RESP_DECERR);
  bring_up();
  split = cases[find_case("hash_split_4k")];
  submit_named("hash_split_4k");
  submit_named("hash_msg_read_error");
  submit_named("hash_one");
  wait_all();
  check(aw_cycle_of.exists(split.out_addr) && aw_cycle_of.exists(split.out_addr + 64'd96),
        "hash_split_4k: both halves of the result were written");
  expect_no_error("split result");
endtask

// ABORT IN EVERY PHASE
task automatic test_abort();
  job_case_t job;
  bit        found;
  longint    read_cycle;
  longint    work_cycles;

  load_cases("dv/tests/cases/top_hash.cases", RESP_DECERR);
  bring_up();

  // still in the submission ring: nothing to abort
  step("still in the submission ring: nothing to abort");
  host.write(REG_CTRL, 32'h0);
  job = cases[find_case("hash_abort_queued")];
  submit_named("hash_abort_queued", ST_OK);
  wait_cycles(200);
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort before fetch");
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  read_cycle = cycle;
  wait_all();
  wait_burst(job.out_addr, job.out_addr + 64'(RESULT_BYTES), 1, 0, 1, found);
  work_cycles = aw_cycle_of[job.out_addr] - read_cycle;
  $display("message read to result write: %0d cycles", work_cycles);

  // message read
  step("message read");
  job = cases[find_case("hash_abort_read")];
  submit_named("hash_abort_read", ST_ABORTED);
  wait_burst(job.msg_addr, job.msg_addr + 4096, 0, 0, 100_000, found);
  abort(job.tag);
  wait_all();

  // early field work
  step("early field work");
  job = cases[find_case("hash_abort_field")];
  submit_named("hash_abort_field", ST_ABORTED);
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  wait_cycles(2000);
  abort(job.tag);
  wait_all();

  // late field work, well before the result write of a job alone
  step("late field work, well before the result write of a job alone");
  job = cases[find_case("hash_abort_late_field")];
  submit_named("hash_abort_late_field", ST_ABORTED);
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  wait_cycles(work_cycles > 4000 ? unsigned'(32'(work_cycles - 3000)) : 1000);
  abort(job.tag);
  wait_all();

  // result write started: the job is past its point of no return
  step("result write started: the job is past its point of no return");
  job = cases[find_case("hash_abort_write")];
  submit_named("hash_abort_write", ST_OK);
  wait_burst(job.out_addr, job.out_addr + 64'(RESULT_BYTES), 1, 0, 3_000_000, found);
  check(found, "result write of hash_abort_write");
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort after the point of no return");
  wait_all();

  // one job among several
  step("one job among several");
  job = cases[find_case("hash_abort_neighbour")];
  for (int unsigned k = 0; k < 3; k++) post(find_case($sformatf("hash_flight_%0d", k)));
  post(find_case("hash_abort_neighbour"), ST_ABORTED);
  doorbell();
  wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 100_000, found);
  wait_cycles(2000);
  abort(job.tag);
  wait_all();
  expect_no_error("aborts");
endtask

// PERFORMANCE
localparam real PERF_MUL_USE_TARGET = 80.0;  // percent of cycles
localparam longint PERF_PER_JOB_TARGET = 14_000;

// Every case of the loaded file, kept at most 48 posted ahead of the completions, measured by the
// performance counters from the first post to the last completion
task automatic perf_batch(output longint cycles, output longint mul, output longint lin,
                          output longint done);
  longint      at_start    [4];
  longint      at_end      [4];
  longint      start;
  int unsigned posted = 0;
  int unsigned jobs;
  int unsigned seen_before;

  jobs = unsigned'(cases.size());
  seen_before = completions_seen;

  host.read64(REG_PERF_CYCLES, at_start[0]);
  host.read64(REG_PERF_MUL_ISSUES, at_start[1]);
  host.read64(REG_PERF_LIN_ISSUES, at_start[2]);
  host.read64(REG_PERF_COMPLETIONS, at_start[3]);
  start = cycle;
  while (completions_seen - seen_before < jobs && cycle - start < 20_000_000) begin
    if (posted < jobs && posted - (completions_seen - seen_before) < 48) begin
      while (posted < jobs && posted - (completions_seen - seen_before) < 48) begin
        post(posted);
        posted++;
      end
      doorbell();
    end
    wait_cycles(256);
    service_completions();
  end
  host.read64(REG_PERF_CYCLES, at_end[0]);
  host.read64(REG_PERF_MUL_ISSUES, at_end[1]);
  host.read64(REG_PERF_LIN_ISSUES, at_end[2]);
  host.read64(REG_PERF_COMPLETIONS, at_end[3]);
  wait_all(100_000);

  check(completions_seen - seen_before == jobs, $sformatf(
        "perf run finished %0d of %0d jobs", completions_seen - seen_before, jobs));
  cycles = at_end[0] - at_start[0];
  mul = at_end[1] - at_start[1];
  lin = at_end[2] - at_start[2];
  done = at_end[3] - at_start[3];
endtask

task automatic test_perf();
  longint cycles;
  longint mul;
  longint lin;
  longint done;
  int unsigned jobs;
  real    mul_use;
  real    lin_use;
  real    per_job;

  load_cases("dv/tests/cases/top_batch.cases", RESP_DECERR);
  jobs = unsigned'(cases.size());
  bring_up();
  perf_batch(cycles, mul, lin, done);
  mul_use = 100.0 * real'(mul) / real'(cycles);
  lin_use = 100.0 * real'(lin) / real'(cycles);
  per_job = real'(cycles) / real'(jobs);
  $display("perf: %0d jobs, %0d cycles, PERF_COMPLETIONS %0d", jobs, cycles, done);
  $display("perf: multiplier issue slots used %.1f%% (target at least %.0f%%)", mul_use,
           PERF_MUL_USE_TARGET);
  $display("perf: cycles per completion %.0f (target at most %0d)", per_job, PERF_PER_JOB_TARGET);
  $display("perf: linear lane issue slots used %.1f%% (no target)", lin_use);
  check(mul_use >= PERF_MUL_USE_TARGET, $sformatf(
        "multiplier issue slots used %.1f%%, target at least %.0f%%", mul_use, PERF_MUL_USE_TARGET));
  check(per_job <= real'(PERF_PER_JOB_TARGET), $sformatf(
        "%.0f cycles per HASH_G2 completion, target at most %0d", per_job, PERF_PER_JOB_TARGET));
endtask

// ROBUSTNESS
// The 256 good jobs of the perf run alone, then again with a malformed job after each good one,
// on the same seed and ready pattern. Good job k shares its tag with the malformed job posted 128
// good jobs away, and a job waits while another of its tag is in flight. Each figure is the
// cycles from the first post to the last good completion, per good job.
task automatic test_perf_robust();
  int unsigned good_jobs = 256;
  int unsigned posted = 0;
  int unsigned seen_before;
  int unsigned good_done = 0;
  int unsigned index;
  bit          counted[256];
  bit          rung;
  longint      start;
  longint      good_last = 0;
  real         per_good_alone;
  real         per_good;
  real         drop;
  longint      cycles[2];
  longint      done[2];

  load_cases("dv/tests/cases/top_robust.cases", RESP_DECERR);
  bring_up();

  step("good jobs alone");
  host.read64(REG_PERF_CYCLES, cycles[0]);
  host.read64(REG_PERF_COMPLETIONS, done[0]);
  start = cycle;
  while (completions_seen < good_jobs && cycle - start < 20_000_000) begin
    rung = 0;
    while (posted < good_jobs && posted - completions_seen < 48) begin
      post(posted);
      posted++;
      rung = 1;
    end
    if (rung) doorbell();
    wait_cycles(256);
    service_completions();
  end
  host.read64(REG_PERF_CYCLES, cycles[1]);
  host.read64(REG_PERF_COMPLETIONS, done[1]);
  wait_all(100_000);
  for (int unsigned k = 0; k < good_jobs; k++) begin
    if (expected[k].cpl_aw_cycle > good_last) good_last = expected[k].cpl_aw_cycle;
  end
  check(completions_seen == good_jobs, $sformatf(
        "%0d of %0d good jobs completed alone", completions_seen, good_jobs));
  per_good_alone = real'(good_last - start) / real'(good_jobs);
  $display("perf-robust: %0d good jobs alone, %0d cycles to the last completion", good_jobs,
           good_last - start);
  $display("figure: cycles per completion %.0f alone by PERF_CYCLES, as make perf reads it (PERF_COMPLETIONS %0d)",
           real'(cycles[1] - cycles[0]) / real'(good_jobs), done[1] - done[0]);

  step("good and malformed jobs");
  posted = 0;
  good_last = 0;
  seen_before = completions_seen;
  start = cycle;
  while (completions_seen - seen_before < 2 * good_jobs && cycle - start < 40_000_000) begin
    for (int unsigned k = 0; k < good_jobs; k++) begin
      if (!counted[k] && posted > 2 * k && expected[k].case_index == k && !expected[k].pending) begin
        counted[k] = 1;
        good_done++;
        if (expected[k].cpl_aw_cycle > good_last) good_last = expected[k].cpl_aw_cycle;
      end
    end

    rung = 0;
    while (posted < 2 * good_jobs && posted - (completions_seen - seen_before) < 48) begin
      index = posted % 2 == 0 ? posted / 2 : good_jobs + (posted / 2 + good_jobs / 2) % good_jobs;
      if (expected[cases[index].tag].pending) break;
      post(index);
      posted++;
      rung = 1;
    end
    if (rung) doorbell();

    wait_cycles(256);
    service_completions();
  end
  foreach (counted[k]) begin
    if (!counted[k] && expected[k].case_index == k && !expected[k].pending) begin
      counted[k] = 1;
      good_done++;
      if (expected[k].cpl_aw_cycle > good_last) good_last = expected[k].cpl_aw_cycle;
    end
  end
  wait_all(100_000);

  check(good_done == good_jobs, $sformatf("%0d of %0d good jobs completed", good_done, good_jobs));
  per_good = real'(good_last - start) / real'(good_jobs);
  drop = 100.0 * (1.0 - per_good_alone / per_good);
  $display("perf-robust: %0d jobs, %0d cycles to the last good completion, %0d to the last",
           2 * good_jobs, good_last - start, last_completion_cycle - start);
  $display("figure: cycles per good completion %.0f alone, %.0f with a malformed job after each",
           per_good_alone, per_good);
  $display("figure: good-job throughput %.1f%% below the run without malformed jobs (limit 10%%)",
           drop);
  check(drop <= 10.0, $sformatf("good-job throughput %.1f%% below the run without malformed jobs",
                                drop));
endtask

// BUILD WITHOUT PAIRING
task automatic test_no_pairing();
  load_cases("dv/tests/cases/top_no_pairing.cases", RESP_DECERR);
  read_build();
  bring_up();
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();
  expect_no_error("build without pairing");
endtask

// CHECK_G1 AND CHECK_G2
function automatic bit has_prefix(string text, string prefix);
  return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
endfunction

function automatic bit has_suffix(string text, string suffix);
  return text.len() >= suffix.len() && text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
endfunction

function automatic bit is_rejection(int unsigned status);
  string name = status_name(status);
  return name == "BAD_FLAGS" || name == "X_OUT_OF_RANGE" || name == "INFINITY"
      || name == "BUS_ERROR";
endfunction

// A job that does not complete is cleared by a reset, so the cases after it still run alone
task automatic check_alone(int unsigned index, inout int unsigned done);
  longint start = cycle;
  submit(index);
  wait_all(0, 0, 1);
  if (completions_seen < completions_expected) begin
    $display("%s: no completion, block reset", cases[index].name);
    reset_dut();
    bring_up();
    done = 0;
  end else begin
    $display("%s: %s in %0d cycles", cases[index].name, status_name(cases[index].status),
             last_completion_cycle - start);
    done++;
  end
endtask

// Deciding byte to the completion's address handshake. A rejection decided by the descriptor
// names the descriptor's address instead of the case's offending byte.
task automatic measure_rejection(string name, longint target, logic [63:0] descriptor = '1);
  job_case_t job = cases[find_case(name)];
  logic [63:0] deciding = descriptor == '1 ? job.offending : descriptor;
  logic [63:0] beat = deciding & ~64'hF;
  longint latency;
  if (!read_cycle_of.exists(beat) || expected[job.tag].cpl_aw_cycle < 0
      || expected[job.tag].completed_status != job.status) begin
    check(0, $sformatf("%s: not measured, deciding byte at %h not read or wrong completion", name,
                       deciding));
    return;
  end
  latency = expected[job.tag].cpl_aw_cycle - read_cycle_of[beat];
  $display("figure: %s, %0d cycles from the deciding byte to the completion write (target %0d)",
           name, latency, target);
  check(latency <= target, $sformatf("%s: %0d cycles, target %0d", name, latency, target));
endtask

function automatic longint rejection_target(job_case_t job);
  return job.status == ST_NOT_ON_CURVE ? 60_000 : 1_000;
endfunction

// The latency cases on an idle engine, then the same behind 15 HASH_G2 jobs in field work. The
// busy contexts also hold a descriptor in admission for an abort.
task automatic check_latency(string group, inout int unsigned done);
  string      prefix = {group, "_latency_"};
  bit         found;
  job_case_t  job;
  longint     start;

  step("rejection latency on an idle engine");
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, prefix) && has_suffix(cases[i].name, "_idle")) begin
      submit(unsigned'(i));
      wait_all();
      measure_rejection(cases[i].name, rejection_target(cases[i]));
      done++;
    end
  end

  step("rejection latency behind 15 HASH_G2 jobs");
  for (int unsigned k = 0; k < 15; k++) post(find_case($sformatf("busy_hash_%0d", k)));
  doorbell();
  for (int unsigned k = 0; k < 15; k++) begin
    job = cases[find_case($sformatf("busy_hash_%0d", k))];
    wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 200_000, found);
    check(found, $sformatf("message read of busy_hash_%0d", k));
  end
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, prefix) && has_suffix(cases[i].name, "_busy")) begin
      submit(unsigned'(i));
      start = cycle;
      while (expected[cases[i].tag].pending && cycle - start < 3 * rejection_target(cases[i])) begin
        wait_cycles(16);
      end
      check(!expected[cases[i].tag].pending, $sformatf("%s completed", cases[i].name));
      measure_rejection(cases[i].name, rejection_target(cases[i]));
      done++;
    end
  end

  step("abort of a descriptor waiting for admission");
  post(find_case({group, "_valid_0_negated"}));
  job = cases[find_case({group, "_abort_queued"})];
  post(find_case(job.name), ST_ABORTED);
  doorbell();
  wait_sq_head(sq_tail, 20_000, "descriptor held for admission");
  abort(job.tag);
  wait_all();
  done += 17;
endtask

// Encoding read of a checking job at or after a cycle
task automatic wait_encoding_read(job_case_t job, longint after, string what);
  logic [63:0] addr = job.opcode == OPC_CHECK_G2 ? job.sig_addr : job.key_addr;
  bit          found;
  wait_burst(addr, addr + 96, 0, after, 20_000, found);
  check(found, $sformatf("%s: encoding read of %s", what, job.name));
endtask

// Abort in each phase of a checking job
task automatic check_aborts(string group, inout int unsigned done);
  job_case_t job;
  longint    posted;
  longint    read_cycle;
  longint    work_cycles;

  step("abort before fetch");
  host.write(REG_CTRL, 32'h0);
  job = cases[find_case({group, "_abort_queued"})];
  posted = cycle;
  submit(find_case(job.name));
  wait_cycles(200);
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort before fetch");
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_encoding_read(job, posted, "abort before fetch");
  read_cycle = cycle;
  wait_all();
  work_cycles = expected[job.tag].cpl_aw_cycle > read_cycle ?
      expected[job.tag].cpl_aw_cycle - read_cycle : 0;
  $display("%s: encoding read to completion write %0d cycles", job.name, work_cycles);
  done++;

  step("abort at the encoding read");
  job = cases[find_case({group, "_abort_read"})];
  posted = cycle;
  submit(find_case(job.name), ST_ABORTED);
  wait_encoding_read(job, posted, "abort at the encoding read");
  abort(job.tag);
  wait_all();
  done++;

  step("abort in early field work");
  job = cases[find_case({group, "_abort_field"})];
  posted = cycle;
  submit(find_case(job.name), ST_ABORTED);
  wait_encoding_read(job, posted, "abort in early field work");
  wait_cycles(2000);
  abort(job.tag);
  wait_all();
  done++;

  // Late enough that most of the field work is done, early enough to stay clear of completion
  step("abort in late field work");
  job = cases[find_case({group, "_abort_late_field"})];
  posted = cycle;
  submit(find_case(job.name), ST_ABORTED);
  wait_encoding_read(job, posted, "abort in late field work");
  wait_cycles(work_cycles > 10_000 ? unsigned'(32'(work_cycles * 7 / 10)) : 1000);
  abort(job.tag);
  wait_all();
  done++;

  step("abort of one job among several");
  job = cases[find_case({group, "_abort_neighbour"})];
  posted = cycle;
  post(find_case({group, "_valid_0"}));
  post(find_case({group, "_valid_1_negated"}));
  post(find_case(job.name), ST_ABORTED);
  post(find_case({group, "_valid_1"}));
  doorbell();
  wait_encoding_read(job, posted, "abort of one job among several");
  wait_cycles(2000);
  abort(job.tag);
  wait_all();
  done += 4;

  step("abort after completion");
  job = cases[find_case({group, "_abort_done"})];
  submit(find_case(job.name));
  wait_all();
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort after completion");
  done++;
endtask

task automatic test_check(string group);
  longint      start;
  longint      total;
  int unsigned done = 0;
  string       prefix = {group, "_"};

  load_cases({"dv/tests/cases/top_check_", group, ".cases"}, RESP_DECERR);
  bring_up();

  // Rejections before field work run alone, so a late one is seen by itself. The cases with
  // field work share the engine.
  step("rejections before field work, one at a time");
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, prefix) && !has_prefix(cases[i].name, {prefix, "abort_"})
        && !has_prefix(cases[i].name, {prefix, "latency_"}) && is_rejection(cases[i].status)) begin
      check_alone(unsigned'(i), done);
    end
  end

  step("cases with field work, in flight together");
  start = cycle;
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, prefix) && !has_prefix(cases[i].name, {prefix, "abort_"})
        && !has_prefix(cases[i].name, {prefix, "latency_"}) && !is_rejection(cases[i].status)) begin
      post(unsigned'(i));
      done++;
    end
  end
  doorbell();
  wait_all();
  $display("cases with field work: %0d cycles", last_completion_cycle - start);

  check_latency(group, done);
  check_aborts(group, done);

  // CHECK_G2 and HASH_G2 in flight together
  if (group == "g2") begin
    step("CHECK_G2 and HASH_G2 in flight together");
    start = cycle;
    for (int unsigned k = 0; k < 4; k++) begin
      post(find_case($sformatf("mix_hash_%0d", k)));
      post(find_case($sformatf("mix_g2_valid_%0d", k)));
    end
    post(find_case("mix_g2_order_13"));
    post(find_case("mix_g2_outside_subgroup"));
    post(find_case("mix_g2_not_on_curve"));
    post(find_case("mix_g2_infinity"));
    doorbell();
    wait_all();
    done += 12;
    $display("12 mixed jobs: %0d cycles", last_completion_cycle - start);
  end

  host.read64(REG_PERF_COMPLETIONS, total);
  check(total == longint'(done), $sformatf("PERF_COMPLETIONS reads %0d, expected %0d", total, done));
  host.expect_reg(REG_STATUS, IDLE_LOCKED, '1, {"idle after the checking jobs of ", group});
  expect_no_error({"CHECK of ", group});
endtask

// RESET OF THE BLOCK ALONE
// The first register write after the reset rings the doorbell for a CHECK_G2 job at ring entry 0,
// and the fetch follows the ring setup as closely as the register port allows. The constants and
// DST slots are loaded again afterwards.
task automatic first_fetch(string name, string what);
  post(find_case(name));
  host.write(REG_SQ_TAIL, 32'h1);
  host.write(REG_SQ_BASE_LO, SQ_BASE[31:0]);
  host.write(REG_SQ_BASE_HI, SQ_BASE[63:32]);
  host.write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
  host.write(REG_CQ_BASE_HI, CQ_BASE[63:32]);
  cq_base = CQ_BASE;
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_all();
  check(completions_seen == 1, $sformatf("%s: first job completed", what));
  load_consts("dv/tests/cases/loaded_consts.hex");
  lock_consts();
  load_case_dsts();
endtask

task automatic test_reset_drain();
  longint      start;
  logic [31:0] status;
  int unsigned bursts;
  bit          both = 0;

  load_cases("dv/tests/cases/top_reset.cases", RESP_DECERR);
  bring_up();

  // reads and writes outstanding together
  step("traffic with reads and writes outstanding");
  for (int unsigned k = 0; k < 4; k++) post(find_case($sformatf("before_hash_%0d", k)));
  for (int unsigned k = 0; k < 6; k++) begin
    post(find_case($sformatf("before_long_%0d", k)));
    post(find_case($sformatf("before_reject_%0d", k)));
  end
  doorbell();
  start = cycle;
  while (!both && cycle - start < 50_000) begin
    @(posedge clk);
    both = mem.reads_outstanding > 0 && mem.writes_outstanding > 0;
  end
  check(both, "a read and a write burst outstanding at once");

  // drain, then reset the block while the memory keeps running
  step("DRAIN, wait for BUS_IDLE, reset the block alone");
  host.write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_DRAIN));
  start = cycle;
  do host.read(REG_STATUS, status); while (!status[STATUS_BUS_IDLE] && cycle - start < 20_000);
  check(status[STATUS_BUS_IDLE], "BUS_IDLE within 20,000 cycles of DRAIN");
  check(mem.reads_outstanding == 0 && mem.writes_outstanding == 0, $sformatf(
        "BUS_IDLE with %0d reads and %0d writes outstanding at the memory",
        mem.reads_outstanding,
        mem.writes_outstanding
        ));
  bursts = unsigned'(burst_events.size());
  wait_cycles(500);
  check(burst_events.size() == bursts, "no burst issued while draining");
  reset_dut(8, 0);
  check(mem.reads_outstanding == 0 && mem.writes_outstanding == 0,
        "memory idle across the block reset");

  // the first fetch after the block reset, then a full restart of traffic
  step("first fetch after the block reset");
  first_fetch("first_after_block_reset", "block reset");

  step("traffic after the block reset");
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, "after_")) post(unsigned'(i));
  end
  for (int unsigned k = 0; k < 4; k++) post(find_case($sformatf("before_hash_%0d", k)));
  doorbell();
  wait_all();
  expect_no_error("after the block reset");

  // the same with the fabric reset as well, in mid-traffic
  step("reset of block and fabric in mid-traffic");
  for (int unsigned k = 0; k < 4; k++) begin
    post(find_case($sformatf("before_long_%0d", k)));
    post(find_case($sformatf("before_reject_%0d", k)));
  end
  doorbell();
  start = cycle;
  both = 0;
  while (!both && cycle - start < 50_000) begin
    @(posedge clk);
    both = mem.reads_outstanding > 0;
  end
  check(both, "a read burst outstanding before the fabric reset");
  reset_dut(5, 1);
  first_fetch("first_after_fabric_reset", "block and fabric reset");
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, "after_")) post(unsigned'(i));
  end
  doorbell();
  wait_all();
  expect_no_error("after the fabric reset");
endtask

// VERIFY_FAST AND VERIFY_AGG
function automatic bit runs_in_batch(string name);
  return !has_suffix(name, "_abort") && !has_prefix(name, "busy_")
      && name != "fast_key_table_last_beat_error" && name != "fast_64_affine_keys";
endfunction

// With +verify_short the batch leaves out its two longest jobs, 128 compressed keys and 16 pairs,
// which check their keys and pairs one after another. The key table error behind 15 jobs is a
// test of its own.
task automatic test_verify();
  job_case_t job;
  longint    posted;
  bit        found;
  bit        short_batch = $test$plusargs("verify_short");

  load_cases("dv/tests/cases/top_verify.cases", RESP_SLVERR);
  bring_up();

  step(short_batch ? "verify cases but the two longest, in flight together" :
       "every verify case, in flight together");
  foreach (cases[i]) begin
    if (runs_in_batch(cases[i].name) && !(short_batch && cases[i].name inside
        {"fast_one_key_128_times", "agg_16_pairs"})) begin
      post(unsigned'(i));
    end
  end
  doorbell();
  wait_all();

  step("abort of each verify command in field work");
  foreach (cases[i]) begin
    if (has_suffix(cases[i].name, "_abort")) begin
      job = cases[i];
      posted = cycle;
      submit(unsigned'(i), ST_ABORTED);
      wait_burst(job.sig_addr, job.sig_addr + 96, 0, posted, 20_000, found);
      check(found, $sformatf("%s: signature read", job.name));
      wait_cycles(5000);
      abort(job.tag);
      wait_all();
    end
  end

  step("jobs admitted with the table unlocked");
  host.write(REG_CONST_CTRL, 32'h0);
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 0, "unlock while idle");
  load_cases("dv/tests/cases/top_unlocked.cases", RESP_SLVERR);
  submit_named("fast_unlocked");
  submit_named("agg_unlocked");
  wait_all();
  expect_no_error("verify with the table unlocked");
endtask

// The failing job completes once, and the abort that follows finds no job of its tag
task automatic test_verify_busy();
  job_case_t job;
  longint    posted;

  load_cases("dv/tests/cases/top_verify.cases", RESP_SLVERR);
  bring_up();

  step("key table error behind 15 jobs, then an abort of its tag");
  job = cases[find_case("fast_key_table_last_beat_error")];
  foreach (cases[i]) if (has_prefix(cases[i].name, "busy_")) post(unsigned'(i));
  post(find_case(job.name));
  doorbell();
  posted = cycle;
  while (expected[job.tag].pending && cycle - posted < batch_budget()) wait_cycles(16);
  check(!expected[job.tag].pending, "fast_key_table_last_beat_error completed");
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort after the key table error");
  wait_all();
  expect_no_error("verify behind 15 jobs");
endtask

// Rejections of a signature or key in the verify commands, on an idle engine and behind 15
// HASH_G2 jobs in field work
task automatic test_verify_latency();
  job_case_t   job;
  bit          found;
  longint      start;
  logic [63:0] descriptor;

  load_cases("dv/tests/cases/top_verify_latency.cases", RESP_SLVERR);
  bring_up();

  step("verify rejections on an idle engine");
  foreach (cases[i]) begin
    if (has_suffix(cases[i].name, "_idle")) begin
      descriptor = SQ_BASE + 64'(sq_tail * DESC_BYTES);
      forget_reads(descriptor, DESC_BYTES);
      submit(unsigned'(i));
      wait_all();
      measure_rejection(cases[i].name, rejection_target(cases[i]),
                        cases[i].has_offending ? '1 : descriptor);
    end
  end

  step("verify rejections behind 15 HASH_G2 jobs");
  for (int unsigned k = 0; k < 15; k++) post(find_case($sformatf("busy_hash_%0d", k)));
  doorbell();
  for (int unsigned k = 0; k < 15; k++) begin
    job = cases[find_case($sformatf("busy_hash_%0d", k))];
    wait_burst(job.msg_addr, job.msg_addr + 64, 0, 0, 200_000, found);
    check(found, $sformatf("message read of busy_hash_%0d", k));
  end
  foreach (cases[i]) begin
    if (has_suffix(cases[i].name, "_busy")) begin
      submit(unsigned'(i));
      start = cycle;
      while (expected[cases[i].tag].pending && cycle - start < batch_budget()) wait_cycles(16);
      check(!expected[cases[i].tag].pending, $sformatf("%s completed", cases[i].name));
      measure_rejection(cases[i].name, rejection_target(cases[i]));
    end
  end
  wait_all();
  expect_no_error("verify rejections");
endtask

// One job of 127 records per run, agg_127_pairs unless +case names the other
task automatic test_verify_agg_127();
  string name;
  if (!$value$plusargs("case=%s", name)) name = "agg_127_pairs";
  load_cases("dv/tests/cases/top_verify_agg_127.cases", RESP_SLVERR);
  bring_up();
  submit_named(name);
  wait_all();
  expect_no_error($sformatf("VERIFY_AGG of 127 records (%s)", name));
endtask

// Doorbell write to the completion's address handshake, on an idle engine
task automatic test_verify_figure();
  job_case_t job;
  longint    start;
  load_cases("dv/tests/cases/top_verify.cases", RESP_SLVERR);
  bring_up();
  job = cases[find_case("fast_64_affine_keys")];
  post(find_case(job.name));
  start = cycle;
  doorbell();
  wait_all();
  if (expected[job.tag].cpl_aw_cycle < 0 || expected[job.tag].completed_status != ST_OK) begin
    check(0, "VERIFY_FAST of 64 trusted keys not measured, the job did not complete OK");
    return;
  end
  $display("figure: VERIFY_FAST with 64 AFFINE_TRUSTED keys, %0d cycles from doorbell to completion write (target 300000)",
           expected[job.tag].cpl_aw_cycle - start);
  check(expected[job.tag].cpl_aw_cycle - start <= 300_000,
        "VERIFY_FAST of 64 trusted keys within 300,000 cycles");
endtask

// RANDOM MIX
// Three rounds, with memory ready at random, in bursts and always, and the error windows of the
// case file answered with SLVERR, DECERR and SLVERR. With +mix_every=N, round r runs only the
// jobs whose index is r modulo N. The full mix runs every job in every round.
task automatic test_mix();
  ready_mode_e modes[3] = '{READY_RANDOM, READY_BURSTS, READY_ALWAYS};
  logic [1:0]  responses[3] = '{RESP_SLVERR, RESP_DECERR, RESP_SLVERR};
  int unsigned every;
  if (!$value$plusargs("mix_every=%d", every)) every = 1;
  for (int round = 0; round < 3; round++) begin
    step($sformatf("mix round %0d", round));
    load_cases("dv/tests/cases/top_mix.cases", responses[round]);
    if (round == 0) bring_up();
    ready_mode = modes[round];
    foreach (cases[i]) if (every == 1 || i % every == round) post(unsigned'(i));
    doorbell();
    wait_all();
  end
  expect_no_error("mix");
endtask

// BUILD WITHOUT G1
task automatic test_no_g1();
  load_cases("dv/tests/cases/top_no_g1.cases", RESP_DECERR);
  read_build();
  bring_up();
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();
  expect_no_error("build without G1");
endtask

// SIGN BITS
// CHECK_G1 and CHECK_G2 accept either root, so their status cannot show a wrong sign. The
// VERIFY_FAST jobs carry a key and a signature of the same kind, and flipping either sign bit
// must turn OK into INVALID.
task automatic test_sign();
  load_cases("dv/tests/cases/top_sign.cases", RESP_SLVERR);
  bring_up();
  step("keys and signatures whose Montgomery form has the other sign, with each sign bit");
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();
  expect_no_error("sign bits");
endtask

// Budget of the jobs still in flight, for a wait after a long job of the batch has failed early
function automatic void rebudget();
  batch_solo  = 0;
  batch_share = 0;
  foreach (expected[i]) begin
    if (expected[i].pending) begin
      longint solo;
      longint share;
      job_cycles(cases[expected[i].case_index], solo, share);
      if (solo > batch_solo) batch_solo = solo;
      batch_share += share;
    end
  end
endfunction

// CONTEXT REUSE AFTER A KEY TABLE ERROR
// The failing job's context is the only one free while the 15 others run, so the next job is
// admitted there.
task automatic test_reuse();
  job_case_t   job;
  job_case_t   reuse;
  longint      start;
  bit          found;
  int unsigned busy_done;

  load_cases("dv/tests/cases/top_reuse.cases", RESP_SLVERR);
  bring_up();

  step("key table error behind 15 jobs, then an abort of its tag");
  job = cases[find_case("key_table_last_beat_error")];
  foreach (cases[i]) if (has_prefix(cases[i].name, "busy_")) post(unsigned'(i));
  post(find_case(job.name));
  doorbell();
  start = cycle;
  while (expected[job.tag].pending && cycle - start < 100_000) wait_cycles(16);
  check(!expected[job.tag].pending, "key_table_last_beat_error completed");
  rebudget();
  abort(job.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort after the key table error");

  step("a new job in the context of the failed one");
  reuse = cases[find_case("reuse_fast")];
  start = cycle;
  submit(find_case(reuse.name));
  wait_burst(reuse.sig_addr, reuse.sig_addr + 96, 0, start, 50_000, found);
  check(found, "signature read of reuse_fast");
  busy_done = 0;
  foreach (cases[i]) begin
    if (has_prefix(cases[i].name, "busy_") && !expected[cases[i].tag].pending) busy_done++;
  end
  check(busy_done == 0, $sformatf(
        "%0d busy jobs completed before reuse_fast was admitted, so its context is not known",
        busy_done));
  wait_all();
  expect_no_error("context reuse after the key table error");
endtask

// VERIFY_AGG AFTER VERIFY_FAST
// Sixteen VERIFY_FAST jobs of one signature S1 run together, one in each context, and are aborted
// once they hash, after pair 0 holds (-g1, S1). Whichever context a VERIFY_AGG then takes, a
// stale pair 0 would pass the forged job and fail the other.
task automatic test_stale_pair();
  job_case_t job;
  longint    start;
  bit        found;

  load_cases("dv/tests/cases/top_stale_pair.cases", RESP_SLVERR);
  bring_up();

  step("16 VERIFY_FAST jobs of one signature, aborted in their hash");
  start = cycle;
  for (int unsigned k = 0; k < 16; k++) post(find_case($sformatf("prime_%0d", k)), ST_ABORTED);
  doorbell();
  for (int unsigned k = 0; k < 16; k++) begin
    job = cases[find_case($sformatf("prime_%0d", k))];
    wait_burst(job.msg_addr, job.msg_addr + 64, 0, start, 250_000, found);
    check(found && expected[job.tag].pending, $sformatf("message read of %s while in flight", job.name));
  end
  for (int unsigned k = 0; k < 16; k++) abort(cases[find_case($sformatf("prime_%0d", k))].tag);
  wait_all(100_000);

  step("VERIFY_AGG jobs in contexts that last held a VERIFY_FAST");
  submit_named("agg_forged");
  submit_named("agg_own");
  wait_all();
  expect_no_error("VERIFY_AGG after VERIFY_FAST");
endtask

// POOL PAGES
// Little-endian address in host memory, such as a field of a pair record
function automatic logic [63:0] mem_address(logic [63:0] addr);
  logic [63:0] value;
  for (int unsigned k = 0; k < 8; k++) value[8*k+:8] = mem_peek(addr + 64'(k));
  return value;
endfunction

// Message of the first record, which a VERIFY_AGG reads only once it holds its pages
function automatic logic [63:0] first_message(job_case_t job);
  return mem_address(job.key_addr + 64'd8);
endfunction

// Count the readings of one beat from now on, by forgetting it each time it is read
task automatic count_readings(logic [63:0] beat, int unsigned count, longint limit, output bit found);
  longint      start = cycle;
  int unsigned seen = 0;
  forget_reads(beat, BEAT_BYTES);
  while (seen < count && cycle - start < limit) begin
    @(posedge clk);
    if (read_cycle_of.exists(beat)) begin
      seen++;
      forget_reads(beat, BEAT_BYTES);
    end
  end
  found = seen == count;
endtask

task automatic test_pool();
  job_case_t   job;
  job_case_t   waiter;
  job_case_t   full[2];
  job_case_t   holder;
  longint      start;
  longint      granted[2];
  bit          asked[2];
  longint      asked_cycle[2];
  bit          found;
  logic [63:0] last_key;

  load_cases("dv/tests/cases/top_pool.cases", RESP_SLVERR);
  bring_up();
  shared_tags = 1;

  step("15 holders of one page each, all under one tag");
  start = cycle;
  for (int unsigned k = 0; k < 15; k++) post(find_case($sformatf("holder_%0d", k)), ST_ABORTED);
  doorbell();
  for (int unsigned k = 0; k < 15; k++) begin
    job = cases[find_case($sformatf("holder_%0d", k))];
    wait_burst(first_message(job), first_message(job) + 64, 0, start, 250_000, found);
    check(found, $sformatf("%s granted its page (first message read)", job.name));
  end

  // The waiter reads its keys twice before it asks for pages (the first pass and the key check)
  // and a third time once it holds them, starting with the first record.
  step("a job that needs two pages waits, and is aborted there");
  waiter = cases[find_case("waiter")];
  last_key = mem_address(waiter.key_addr + 64'(32 * (waiter.count - 1)));
  start = cycle;
  post(find_case(waiter.name), ST_ABORTED);
  doorbell();
  count_readings(last_key, 2, 200_000, found);
  check(found, "second reading of the waiter's last key");
  wait_cycles(20_000);
  wait_burst(first_message(waiter), first_message(waiter) + 64, 0, start, 1, found);
  check(!found && expected[waiter.tag].pending, "the waiter holds no page and is in flight");
  abort(waiter.tag);
  start = cycle;
  while (expected[waiter.tag].pending && cycle - start < 20_000) wait_cycles(16);
  check(!expected[waiter.tag].pending, "the waiter completed after its abort");

  step("one ABORT ends the 15 page holders");
  job = cases[find_case("holder_0")];
  check(expected[job.tag].pending && tag_sharers.size() == 14, $sformatf(
        "15 holders in flight before their abort, %0d found", tag_sharers.size() + 1));
  abort(job.tag);
  wait_all(50_000);

  // The holder asks for its page long before the 127-record jobs have checked every key, and it
  // completes INVALID only after its multi-pairing, so both of them wait for it.
  step("a holder of one page completes INVALID while two jobs that need all 16 pages wait");
  holder = cases[find_case("invalid_holder")];
  start = cycle;
  post(find_case(holder.name));
  for (int unsigned k = 0; k < 2; k++) begin
    full[k] = cases[find_case($sformatf("full_%0d", k))];
    post(find_case(full[k].name));
  end
  doorbell();
  for (int unsigned k = 0; k < 2; k++) begin
    fork
      automatic int unsigned index = k;
      begin
        count_readings(mem_address(full[index].key_addr + 64'(32 * (full[index].count - 1))), 2,
                       400_000, asked[index]);
        asked_cycle[index] = cycle;
      end
    join_none
  end
  wait fork;
  wait_burst(first_message(holder), first_message(holder) + 64, 0, start, 1, found);
  check(found, "invalid_holder was granted its page before the 16-page jobs checked their keys");
  for (int unsigned k = 0; k < 2; k++) begin
    check(asked[k] && expected[holder.tag].pending, $sformatf(
          "%s checked every key while invalid_holder was in flight", full[k].name));
  end
  wait_all(700_000);
  check(expected[holder.tag].completed_status == ST_INVALID, "invalid_holder completed INVALID");
  $display("16-page jobs checked every key at %0d and %0d, invalid_holder completed at %0d",
           asked_cycle[0] - start, asked_cycle[1] - start, expected[holder.tag].cpl_aw_cycle - start);
  for (int unsigned k = 0; k < 2; k++) begin
    wait_burst(first_message(full[k]), first_message(full[k]) + 64, 0, start, 1, found);
    check(found, $sformatf("%s was granted its pages", full[k].name));
    granted[k] = -1;
    foreach (burst_events[i]) begin
      if (!burst_events[i].is_write && burst_events[i].addr == first_message(full[k])
          && burst_events[i].cycle >= start && granted[k] < 0) begin
        granted[k] = burst_events[i].cycle;
      end
    end
  end
  check(granted[0] > expected[holder.tag].cpl_aw_cycle
        && granted[1] > expected[holder.tag].cpl_aw_cycle, $sformatf(
        "a 16-page job was granted before invalid_holder completed at %0d (grants at %0d and %0d)",
        expected[holder.tag].cpl_aw_cycle, granted[0], granted[1]));
  check(granted[0] > expected[full[1].tag].cpl_aw_cycle
        || granted[1] > expected[full[0].tag].cpl_aw_cycle, $sformatf(
        "the 16-page grants overlap: first message reads at %0d and %0d, completions at %0d and %0d",
        granted[0], granted[1], expected[full[0].tag].cpl_aw_cycle,
        expected[full[1].tag].cpl_aw_cycle));
  shared_tags = 0;
  expect_no_error("pool pages");
endtask

// HOST REWRITES BETWEEN READINGS
// Once every beat of the region has been read, the rewrite goes into host memory at once, and
// the next reading must come after it.
task automatic rewrite_after_first_reading(int unsigned index, longint limit);
  logic   [63:0] lo = '1;
  logic   [63:0] hi = '0;
  longint        start = cycle;
  longint        written;
  bit            all_read = 0;
  foreach (rewrites[i]) begin
    if (rewrites[i].case_index == index) begin
      if (rewrites[i].addr < lo) lo = rewrites[i].addr;
      if (rewrites[i].addr + 64'(rewrites[i].length) > hi) hi = rewrites[i].addr + 64'(rewrites[i].length);
    end
  end
  while (!all_read && cycle - start < limit) begin
    @(posedge clk);
    all_read = 1;
    for (logic [63:0] beat = lo & ~64'hF; beat < hi; beat += 64'(BEAT_BYTES)) begin
      if (!read_cycle_of.exists(beat)) all_read = 0;
    end
  end
  check(all_read, $sformatf("%s: first reading of %h", cases[index].name, lo));
  foreach (rewrites[i]) begin
    if (rewrites[i].case_index == index) begin
      for (int unsigned k = 0; k < rewrites[i].length; k++) begin
        mem_poke(rewrites[i].addr + 64'(k), rewrites[i].value[8*k+:8]);
      end
    end
  end
  written = cycle;
  forget_reads(lo, 32'(hi - lo));
  while (!read_cycle_of.exists(lo & ~64'hF) && cycle - start < limit) @(posedge clk);
  check(read_cycle_of.exists(lo & ~64'hF) && read_cycle_of[lo & ~64'hF] > written + 3, $sformatf(
        "%s: second reading %0s after the rewrite at %0d", cases[index].name,
        read_cycle_of.exists(lo & ~64'hF) ? "too close" : "not seen", written));
endtask

task automatic test_rewrite();
  load_cases("dv/tests/cases/top_rewrite.cases", RESP_SLVERR);
  bring_up();
  step("keys and signatures rewritten between their readings");
  foreach (rewrites[i]) forget_reads(rewrites[i].addr, rewrites[i].length);
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  foreach (cases[i]) begin
    fork
      automatic int unsigned index = unsigned'(i);
      rewrite_after_first_reading(index, 200_000);
    join_none
  end
  wait fork;
  wait_all();
  foreach (cases[i]) begin
    $display("%s: %s", cases[i].name, status_name(expected[cases[i].tag].completed_status));
  end
  expect_no_error("rewrites");
endtask

// ABORTS SPREAD OVER THE VERIFY PHASES
// Each job is aborted a fixed delay after an anchor of its own: the n-th read burst that starts at
// a beat of its signature, keys, records or message, or its completion. A job still in flight at
// the abort completes ABORTED. A job that committed first keeps its own status, and its abort then
// finds no job of its tag. Two jobs of the list run to completion beside the others: a VERIFY_AGG
// that holds one pool page and completes INVALID, and a 127-record job that waits for all 16 pages
// and fails on the first message it reads once granted.
localparam longint ABORT_SPREAD_CYCLES = 700_000;
// A completion is written this soon after its commit, so an abort written earlier than this
// before the completion write reached the job in flight.
localparam longint COMMIT_TO_COMPLETION = 1_000;

longint abort_issued[256];

task automatic abort_when_due(int unsigned index);
  job_case_t   job = cases[index];
  int unsigned seen = 0;
  int unsigned next = 0;
  if (job.abort_reading == 0) begin
    while (expected[job.tag].pending) wait_cycles(16);
  end else begin
    while (seen < job.abort_reading && expected[job.tag].pending) begin
      @(posedge clk);
      for (; next < burst_events.size(); next++) begin
        if (!burst_events[next].is_write && burst_events[next].addr >= job.abort_anchor
            && burst_events[next].addr < job.abort_anchor + 64'(BEAT_BYTES)) begin
          seen++;
        end
      end
    end
    check(seen == job.abort_reading, $sformatf(
          "%s: reading %0d of %h not seen before its completion", job.name, job.abort_reading,
          job.abort_anchor));
  end
  wait_cycles(job.abort_delay);
  abort_issued[job.tag] = cycle;
  abort(job.tag);
endtask

task automatic test_abort_verify();
  int unsigned unknown [256];
  int unsigned aborted = 0;
  logic [31:0] count;
  logic [31:0] entry;
  longint      start;
  longint      granted = -1;
  bit          asked;
  bit          found;
  bit          timeline = $test$plusargs("abort_timeline");
  job_case_t   holder;
  job_case_t   waiter;

  load_cases("dv/tests/cases/top_abort_verify.cases", RESP_SLVERR);
  bring_up();
  holder = cases[find_case("pool_holder")];
  waiter = cases[find_case("pool_waiter")];

  step("VERIFY_FAST and VERIFY_AGG jobs, each aborted at its own point");
  foreach (cases[i]) begin
    post(unsigned'(i), ST_ABORTED);
    expected[cases[i].tag].alt_status = cases[i].status;
  end
  start = cycle;
  doorbell();
  foreach (cases[i]) begin
    fork
      automatic int unsigned index = unsigned'(i);
      abort_when_due(index);
    join_none
  end

  // The holder asks for its page long before the waiter has checked all 127 keys, and completes
  // only after its multi-pairing.
  count_readings(mem_address(waiter.key_addr + 64'(32 * (waiter.count - 1))), 2,
                 ABORT_SPREAD_CYCLES, asked);
  check(asked && expected[holder.tag].pending,
        "pool_waiter checked every key while pool_holder was in flight");
  wait_burst(first_message(holder), first_message(holder) + 64, 0, start, 1, found);
  check(found, "pool_holder was granted its page before pool_waiter asked for the pool");
  wait_all(ABORT_SPREAD_CYCLES);
  wait fork;
  foreach (burst_events[i]) begin
    if (!burst_events[i].is_write && burst_events[i].addr == first_message(waiter)
        && granted < 0) begin
      granted = burst_events[i].cycle;
    end
  end
  check(granted > expected[holder.tag].cpl_aw_cycle, $sformatf(
        "pool_waiter read its first message at %0d, pool_holder completed at %0d", granted - start,
        expected[holder.tag].cpl_aw_cycle - start));

  // Every abort that found no job is logged, and nothing else is
  wait_cycles(100);
  host.read(REG_ERRLOG_COUNT, count);
  repeat (count[4:0]) begin
    host.read(REG_ERRLOG, entry);
    if (entry[31] && entry[30:24] == 7'(EV_ABORT_UNKNOWN_TAG)) unknown[entry[7:0]]++;
    else check(0, $sformatf("unexpected error log entry %h", entry));
  end
  expect_bit(REG_STICKY, EV_ERRLOG_OVERFLOW - 1, 0, "aborts that found no job");

  foreach (cases[i]) begin
    job_case_t job = cases[i];
    expect_t   result = expected[job.tag];
    if (result.completed_status == ST_ABORTED) begin
      aborted++;
      check(unknown[job.tag] == 0 && result.cpl_aw_cycle > abort_issued[job.tag], $sformatf(
            "%s: ABORTED at %0d, abort issued at %0d, %0d error log entries", job.name,
            result.cpl_aw_cycle, abort_issued[job.tag], unknown[job.tag]));
    end else begin
      check(unknown[job.tag] == 1
            && abort_issued[job.tag] + COMMIT_TO_COMPLETION > result.cpl_aw_cycle, $sformatf(
            "%s: %s at %0d, abort issued at %0d, %0d error log entries", job.name,
            status_name(result.completed_status), result.cpl_aw_cycle, abort_issued[job.tag],
            unknown[job.tag]));
    end
    $display("%s: %s, abort at %0d, completion at %0d", job.name,
             status_name(result.completed_status), abort_issued[job.tag] - start,
             result.cpl_aw_cycle - start);
    if (timeline) begin
      logic [63:0] base = job.sig_addr & ~64'hF_FFFF;
      foreach (burst_events[k]) begin
        if (!burst_events[k].is_write && burst_events[k].addr >= base
            && burst_events[k].addr < base + 64'h10_0000) begin
          $display("  read %h at %0d", burst_events[k].addr - base, burst_events[k].cycle - start);
        end
      end
    end
  end
  $display("%0d of %0d jobs ABORTED, %0d cycles", aborted, cases.size(),
           last_completion_cycle - start);
  expect_no_error("aborts spread over the verify phases");
endtask

// PAGE HOLDER ABORTED IN ITS PER-PAIR WORK
// Each point runs a VERIFY_AGG of 122 records, which takes all 16 pool pages, and a VERIFY_AGG of
// two records that asks for one page behind it. The holder is aborted at its point in its per-pair
// work, counted from its grant, and the waiting job is then granted one of the released pages and
// must complete with the model's status. The next holder is posted once that grant is seen, so it
// checks its keys while the waiting job runs and takes the pool when that job ends.

// Ends the run once a test has taken longer than its expected cycles allow
longint run_limit = 0;
string  run_what = "";

always @(posedge clk) begin
  if (run_limit > 0 && cycle > run_limit) begin
    check(0, $sformatf("watchdog: %s still running at cycle %0d", run_what, cycle));
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fatal(1, "watchdog: %s did not finish in its cycles", run_what);
  end
end

task automatic test_watchdog(longint limit, string what);
  run_limit = cycle + limit;
  run_what  = what;
endtask

function automatic logic [63:0] last_key(job_case_t job);
  return mem_address(job.key_addr + 64'(32 * (job.count - 1)));
endfunction

// First read burst that starts at a beat at or after a cycle, or -1
function automatic longint first_read(logic [63:0] addr, longint after);
  foreach (burst_events[i]) begin
    if (!burst_events[i].is_write && burst_events[i].addr == addr && burst_events[i].cycle >= after) begin
      return burst_events[i].cycle;
    end
  end
  return -1;
endfunction

// A VERIFY_AGG asks for pages once it has read its last key twice. The watch runs beside the
// test, so that it sees readings made while the test waits on something else.
bit keys_checked[256];
bit keys_watched[256];

task automatic watch_key_checks(job_case_t job, longint limit);
  keys_checked[job.tag] = 0;
  keys_watched[job.tag] = 0;
  fork
    begin
      bit found;
      count_readings(last_key(job), 2, limit, found);
      keys_checked[job.tag] = found;
      keys_watched[job.tag] = 1;
    end
  join_none
endtask

task automatic wait_key_checks(job_case_t job);
  while (!keys_watched[job.tag]) wait_cycles(16);
  check(keys_checked[job.tag], $sformatf("%s checked every key", job.name));
endtask

localparam longint ABORT_POOL_CYCLES = 2_400_000;

task automatic test_abort_pool();
  job_case_t   holder;
  job_case_t   waiter;
  job_case_t   previous;
  longint      start;
  longint      granted;
  longint      aborted;
  longint      waiter_granted;
  bit          found;
  bit          has_previous = 0;
  int unsigned points = 0;
  int unsigned limit;
  bit          timeline = $test$plusargs("abort_timeline");

  load_cases("dv/tests/cases/top_abort_pool.cases", RESP_SLVERR);
  bring_up();
  test_watchdog(ABORT_POOL_CYCLES, "the page holder aborts");
  foreach (cases[i]) if (cases[i].has_abort) points++;
  if ($value$plusargs("abort_pool_points=%d", limit) && limit < points) points = limit;

  holder = cases[find_case("holder_0")];
  start = cycle;
  submit(find_case(holder.name), ST_ABORTED);
  watch_key_checks(holder, 300_000);
  for (int unsigned k = 0; k < points; k++) begin
    holder = cases[find_case($sformatf("holder_%0d", k))];
    waiter = cases[find_case($sformatf("next_%0d", k))];
    step($sformatf("%s aborted %0d cycles after reading %0d of %h from its grant", holder.name,
                   holder.abort_delay, holder.abort_reading, holder.abort_anchor));

    // The waiting job is posted once the holder has asked for the pool
    wait_key_checks(holder);
    submit(find_case(waiter.name));
    watch_key_checks(waiter, 300_000);
    wait_burst(first_message(holder), first_message(holder) + 64, 0, start, 400_000, found);
    check(found, $sformatf("%s was granted the pool (first message read)", holder.name));
    granted = first_read(first_message(holder), start);
    if (has_previous) begin
      check(granted > expected[previous.tag].cpl_aw_cycle && !expected[previous.tag].pending,
            $sformatf("%s was granted at %0d, before %s completed", holder.name, granted,
                      previous.name));
    end

    // Abort point in the per-pair work
    count_readings(holder.abort_anchor, holder.abort_reading, 400_000, found);
    check(found, $sformatf("%s: reading %0d of %h after the grant", holder.name,
                           holder.abort_reading, holder.abort_anchor));
    wait_cycles(holder.abort_delay);
    wait_key_checks(waiter);
    check(expected[waiter.tag].pending && first_read(first_message(waiter), start) < 0,
          $sformatf("%s waits for a page while %s holds the pool", waiter.name, holder.name));
    abort(holder.tag);
    aborted = cycle;

    // The waiting job takes a page that the holder released
    wait_burst(first_message(waiter), first_message(waiter) + 64, 0, start, 20_000, found);
    waiter_granted = first_read(first_message(waiter), start);
    check(found && waiter_granted > aborted, $sformatf(
          "%s read its first message at %0d, %s was aborted at %0d", waiter.name,
          waiter_granted - start, holder.name, aborted - start));
    while (expected[holder.tag].pending && cycle - aborted < 20_000) wait_cycles(16);
    check(!expected[holder.tag].pending, $sformatf("%s completed after its abort", holder.name));
    $display("%s: granted at %0d, aborted %0d cycles later, completion at %0d", holder.name,
             granted - start, aborted - granted, expected[holder.tag].cpl_aw_cycle - start);
    if (timeline) begin
      logic [63:0] base = holder.sig_addr & ~64'hF_FFFF;
      foreach (burst_events[i]) begin
        if (!burst_events[i].is_write && burst_events[i].addr >= base
            && burst_events[i].addr < base + 64'h10_0000 && burst_events[i].cycle >= granted - 20_000) begin
          $display("  read %h at %0d", burst_events[i].addr - base, burst_events[i].cycle - granted);
        end
      end
    end

    // The next holder checks its keys while this waiting job runs
    previous = waiter;
    has_previous = 1;
    start = cycle;
    if (k + 1 < points) begin
      submit(find_case($sformatf("holder_%0d", k + 1)), ST_ABORTED);
      watch_key_checks(cases[find_case($sformatf("holder_%0d", k + 1))], 300_000);
    end
    while (expected[waiter.tag].pending && cycle - start < 600_000) wait_cycles(64);
    check(!expected[waiter.tag].pending, $sformatf("%s completed", waiter.name));
    $display("%s: %s, granted %0d cycles after the abort, completion %0d cycles after the grant",
             waiter.name, status_name(expected[waiter.tag].completed_status),
             waiter_granted - aborted, expected[waiter.tag].cpl_aw_cycle - waiter_granted);
  end
  wait_all(100_000);
  expect_no_error("page holder aborted in its per-pair work");
endtask

// ABORTS IN THE PAIRING OF VERIFY_FAST
// Rounds of four VERIFY_FAST jobs of one trusted key run with memory always ready, each job rung
// alone a fixed stagger after the one before. The timing round gives each position the cycles
// from its message read to its completion write. In the band round the four jobs share one tag,
// and one ABORT is written a few cycles before the earliest completion timed for the band, so that
// no abort speeds up the jobs still running and the four positions end up spread over the last
// cycles before their commit. In the last round two jobs are aborted in their Miller loop and
// final exponentiation beside two that run to completion. A job that committed before its abort
// keeps its own status, and an abort that then finds no job is logged.
localparam longint ABORT_PAIRING_CYCLES = 1_300_000;
localparam int unsigned PAIRING_STAGGER = 300;

task automatic ring_staggered(input int unsigned index[4], output int unsigned ring[4]);
  for (int unsigned k = 0; k < 4; k++) begin
    ring[k] = sq_tail;
    if (cases[index[k]].has_abort) begin
      post(index[k], ST_ABORTED);
      if (expected[cases[index[k]].tag].ring_index == ring[k]) begin
        expected[cases[index[k]].tag].alt_status = cases[index[k]].status;
      end else begin
        tag_sharers[tag_sharers.size() - 1].alt_status = cases[index[k]].status;
      end
    end else begin
      post(index[k]);
    end
    doorbell();
    if (k < 3) wait_cycles(PAIRING_STAGGER);
  end
endtask

// Completion entry written since a ring position for a submission ring index: status and the
// cycle of its address handshake
function automatic void find_completion(int unsigned from, int unsigned ring, output int unsigned status,
                                        output longint written);
  status  = ST_FROM_CASE;
  written = -1;
  for (int unsigned e = from; e != cq_next; e = (e + 1) % RING_ENTRIES) begin
    logic [63:0] addr = cq_base + 64'(e * CPL_BYTES);
    if (32'(mem_peek(addr + 64'd4)) == ring && aw_cycle_of.exists(addr)) begin
      status  = 32'(mem_peek(addr + 64'd1));
      written = aw_cycle_of[addr];
    end
  end
endfunction

task automatic count_unknown_tags(ref int unsigned unknown[256]);
  logic [31:0] count;
  logic [31:0] entry;
  foreach (unknown[i]) unknown[i] = 0;
  wait_cycles(100);
  host.read(REG_ERRLOG_COUNT, count);
  repeat (count[4:0]) begin
    host.read(REG_ERRLOG, entry);
    if (entry[31] && entry[30:24] == 7'(EV_ABORT_UNKNOWN_TAG)) unknown[entry[7:0]]++;
    else check(0, $sformatf("unexpected error log entry %h", entry));
  end
endtask

task automatic test_abort_pairing();
  int unsigned unknown[256];
  int unsigned index[4];
  int unsigned ring[4];
  longint      timed[4];
  longint      message[4];
  longint      issued[4];
  longint      start;
  longint      band_abort;
  int unsigned from;
  int unsigned status;
  int unsigned own_status = 0;
  longint      written;
  job_case_t   job;

  ready_mode = READY_ALWAYS;
  load_cases("dv/tests/cases/top_abort_pairing.cases", RESP_SLVERR);
  bring_up();
  test_watchdog(ABORT_PAIRING_CYCLES, "the pairing aborts");

  step("timing round");
  for (int unsigned k = 0; k < 4; k++) index[k] = find_case($sformatf("timing_%0d", k));
  start = cycle;
  ring_staggered(index, ring);
  wait_all(400_000);
  for (int unsigned k = 0; k < 4; k++) begin
    job = cases[index[k]];
    message[k] = first_read(job.msg_addr, start);
    timed[k] = expected[job.tag].cpl_aw_cycle - message[k];
    check(message[k] > 0, $sformatf("%s: message read", job.name));
    $display("%s: %s, message read at %0d, completion %0d cycles later", job.name,
             status_name(expected[job.tag].completed_status), message[k] - start, timed[k]);
  end

  step("band round under one tag, one ABORT just before the earliest timed completion");
  for (int unsigned k = 0; k < 4; k++) index[k] = find_case($sformatf("band_%0d", k));
  shared_tags = 1;
  from = cq_next;
  start = cycle;
  ring_staggered(index, ring);
  band_abort = -1;
  for (int unsigned k = 0; k < 4; k++) begin
    job = cases[index[k]];
    do begin
      message[k] = first_read(job.msg_addr, start);
      if (message[k] < 0) wait_cycles(16);
    end while (message[k] < 0 && cycle - start < 200_000);
    check(message[k] > 0, $sformatf("%s: message read", job.name));
    if (band_abort < 0 || message[k] + timed[k] < band_abort) band_abort = message[k] + timed[k];
  end
  band_abort -= longint'(cases[index[0]].abort_delay);
  while (cycle < band_abort) @(posedge clk);
  abort(cases[index[0]].tag);
  band_abort = cycle;
  wait_all(50_000);
  shared_tags = 0;
  count_unknown_tags(unknown);
  for (int unsigned k = 0; k < 4; k++) begin
    job = cases[index[k]];
    find_completion(from, ring[k], status, written);
    check(written > 0, $sformatf("%s: completion found", job.name));
    if (status == ST_ABORTED) begin
      check(written > band_abort, $sformatf("%s: ABORTED at %0d, abort at %0d", job.name, written,
                                            band_abort));
    end else begin
      own_status++;
      check(band_abort + COMMIT_TO_COMPLETION > written, $sformatf(
            "%s: %s at %0d, abort at %0d", job.name, status_name(status), written, band_abort));
    end
    $display("%s: %s, abort %0d cycles before the timed completion, completion %0d cycles after the abort",
             job.name, status_name(status), message[k] + timed[k] - band_abort, written - band_abort);
  end
  check(unknown[cases[index[0]].tag] == (own_status == 4 ? 1 : 0), $sformatf(
        "band abort: %0d error log entries with %0d of 4 jobs committed first",
        unknown[cases[index[0]].tag], own_status));

  step("two jobs aborted in their pairing beside two that run to completion");
  index[0] = find_case("pairing_0");
  index[1] = find_case("pairing_1");
  index[2] = find_case("after_ok");
  index[3] = find_case("after_invalid");
  start = cycle;
  ring_staggered(index, ring);
  for (int unsigned k = 0; k < 2; k++) begin
    fork
      automatic int unsigned position = k;
      automatic job_case_t aborted = cases[index[k]];
      begin
        longint read;
        do begin
          @(posedge clk);
          read = first_read(aborted.msg_addr, start);
        end while (read < 0 && cycle - start < 200_000);
        check(read > 0, $sformatf("%s: message read", aborted.name));
        message[position] = read;
        while (cycle < read + timed[position] - longint'(aborted.abort_delay)) @(posedge clk);
        issued[position] = cycle;
        abort(aborted.tag);
      end
    join_none
  end
  wait fork;
  wait_all(400_000);
  count_unknown_tags(unknown);
  for (int unsigned k = 0; k < 2; k++) begin
    expect_t result;
    job = cases[index[k]];
    result = expected[job.tag];
    if (result.completed_status == ST_ABORTED) begin
      check(unknown[job.tag] == 0 && result.cpl_aw_cycle > issued[k], $sformatf(
            "%s: ABORTED at %0d, abort issued at %0d, %0d error log entries", job.name,
            result.cpl_aw_cycle, issued[k], unknown[job.tag]));
    end else begin
      check(unknown[job.tag] == 1 && issued[k] + COMMIT_TO_COMPLETION > result.cpl_aw_cycle,
            $sformatf("%s: %s at %0d, abort issued at %0d, %0d error log entries", job.name,
                      status_name(result.completed_status), result.cpl_aw_cycle, issued[k],
                      unknown[job.tag]));
    end
    $display("%s: %s, abort %0d cycles before the timed completion", job.name,
             status_name(result.completed_status), message[k] + timed[k] - issued[k]);
  end
  expect_no_error("aborts in the pairing of VERIFY_FAST");
endtask

// IDENTIFICATION
task automatic test_build();
  step("ID and BUILD after reset");
  check_identity("after reset");
  ignored_write(REG_BUILD);
  check_identity("after a write");

  step("ID and BUILD after a job");
  load_cases("dv/tests/cases/top_filler.cases", RESP_SLVERR);
  bring_up(0, 0);
  submit_named("filler_0");
  wait_all(20_000);
  check_identity("after a job");
  expect_no_error("identification");
endtask

`include "hbv_tb_tests_agg_abort.svh"
`include "hbv_tb_tests_spec.svh"
`include "hbv_tb_tests_ring_reuse.svh"

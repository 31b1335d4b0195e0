// RESTART AGAINST ERROR RESPONSES
// A completion write or a descriptor read is held at the memory, and its response (or the last
// beat of the read) is let go so that it is taken a chosen number of cycles from the cycle in
// which the RESTART write is taken. An error response with RESTART taken in its cycle or later
// must restart the queue, and one taken earlier must leave the queue stopped until the next
// RESTART. With an OKAY response the same placements restart a running queue, which must change
// nothing. Every case ends with a job posted behind it, which must complete.
localparam int RESTART_FIRST = -14;
localparam int RESTART_LAST = 8;
localparam int RESTART_NEAR_FIRST = -3;
localparam int RESTART_NEAR_LAST = 2;
localparam longint RESTART_LEAD = 8;  // planning edge to the first placed handshake
localparam longint RESTART_B_DELAY = 1;  // hold released to the B handshake
localparam longint RESTART_R_DELAY = 4;  // hold released to the last of four descriptor beats
localparam int unsigned RESTART_DESC_BEATS = DESC_BYTES / BEAT_BYTES;
localparam longint RESTART_STOP_CYCLES = 300;  // a stopped queue must stay stopped this long
localparam longint RESTART_WAIT_CYCLES = 3_000;  // a held burst seen, an entry written again
localparam longint RESTART_FOLLOW_CYCLES = 5_000;  // the job posted behind a case
localparam longint RESTART_CASE_CYCLES = 40_000;  // one case, with a reset and bring-up after a hang
localparam longint RESTART_FLIGHT_GAP = 1_000;  // between RESTARTs while a CHECK_G2 runs
localparam longint RESTART_FLIGHT_CYCLES = 2 * CHECK_G2_SOLO + RESTART_CASE_CYCLES;

// PORT LOG
// Stamps come from this block's own edge count, which equals the cycle counter as a test process
// reads it at a falling edge.
typedef struct {
  logic [3:0]  id;
  logic [63:0] addr;
  longint      start;  // AW or AR handshake
  longint      done;  // B handshake, or the last R beat
  logic [1:0]  resp;  // B response, or that of the first failing beat
  longint      error_beat;  // first R beat with an error, -1 for none
} restart_burst_t;

typedef struct {
  logic [63:0] addr;
  longint      cycle;
  bit          is_write;
} restart_start_t;

/* verilator lint_off PROCASSINIT */
longint         restart_edges = 0;
restart_start_t restart_starts[$];
restart_burst_t restart_writes[$];  // response taken
restart_burst_t restart_reads[$];  // last beat taken
restart_burst_t restart_w_open[$];  // address taken, data pending
restart_burst_t restart_b_open[16][$];
restart_burst_t restart_r_open[16][$];
int unsigned    restart_lite_open = 0;  // register writes whose response is not yet taken
int unsigned    restart_lite_open_at_aw = 0;  // the same, when the last write address was taken
/* verilator lint_on PROCASSINIT */

always @(posedge clk) begin
  restart_burst_t burst;
  restart_edges++;
  if (!rst_n) begin
    restart_w_open.delete();
    foreach (restart_b_open[i]) restart_b_open[i].delete();
    foreach (restart_r_open[i]) restart_r_open[i].delete();
    restart_lite_open = 0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) begin
      restart_starts.push_back('{addr: m_axi_awaddr, cycle: restart_edges, is_write: 1});
      restart_w_open.push_back('{id: m_axi_awid, addr: m_axi_awaddr, start: restart_edges,
                                 done: -1, resp: RESP_OKAY, error_beat: -1});
    end
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast && restart_w_open.size() > 0) begin
      burst = restart_w_open.pop_front();
      restart_b_open[burst.id].push_back(burst);
    end
    if (m_axi_bvalid && m_axi_bready && restart_b_open[m_axi_bid].size() > 0) begin
      burst = restart_b_open[m_axi_bid].pop_front();
      burst.done = restart_edges;
      burst.resp = m_axi_bresp;
      restart_writes.push_back(burst);
    end
    if (m_axi_arvalid && m_axi_arready) begin
      restart_starts.push_back('{addr: m_axi_araddr, cycle: restart_edges, is_write: 0});
      restart_r_open[m_axi_arid].push_back('{id: m_axi_arid, addr: m_axi_araddr,
                                             start: restart_edges, done: -1, resp: RESP_OKAY,
                                             error_beat: -1});
    end
    if (m_axi_rvalid && m_axi_rready && restart_r_open[m_axi_rid].size() > 0) begin
      burst = restart_r_open[m_axi_rid].pop_front();
      if (m_axi_rresp != RESP_OKAY && burst.error_beat < 0) begin
        burst.error_beat = restart_edges;
        burst.resp = m_axi_rresp;
      end
      if (m_axi_rlast) begin
        burst.done = restart_edges;
        restart_reads.push_back(burst);
      end else begin
        restart_r_open[m_axi_rid].push_front(burst);
      end
    end
  end
  if (s_axil_bvalid && s_axil_bready && restart_lite_open > 0) restart_lite_open--;
  if (s_axil_awvalid && s_axil_awready) begin
    restart_lite_open_at_aw = restart_lite_open;
    restart_lite_open++;
  end
end

function automatic void restart_forget();
  restart_starts.delete();
  restart_writes.delete();
  restart_reads.delete();
endfunction

function automatic int unsigned restart_starts_at(logic [63:0] addr, bit is_write);
  int unsigned count = 0;
  foreach (restart_starts[i]) begin
    if (restart_starts[i].addr == addr && restart_starts[i].is_write == is_write) count++;
  end
  return count;
endfunction

// Finished bursts at an address, write responses or reads, oldest first
function automatic void restart_finished(logic [63:0] addr, bit is_write,
                                         output restart_burst_t found[$]);
  found.delete();
  if (is_write) begin
    foreach (restart_writes[i]) if (restart_writes[i].addr == addr) found.push_back(restart_writes[i]);
  end else begin
    foreach (restart_reads[i]) if (restart_reads[i].addr == addr) found.push_back(restart_reads[i]);
  end
endfunction

function automatic bit restart_data_taken(logic [63:0] addr);
  for (int id = 0; id < 16; id++) begin
    foreach (restart_b_open[id][i]) if (restart_b_open[id][i].addr == addr) return 1;
  end
  return 0;
endfunction

// HELPERS
int unsigned restart_hangs = 0;

// After a queue that did not recover, the block is reset and set up again so that the next
// offsets still run
task automatic restart_recover(string what);
  restart_hangs++;
  $display("  %s: the queue did not recover, the block is reset", what);
  error_windows.delete();
  reset_dut();
  bring_up();
  restart_forget();
endtask

// The RESTART write's address and data taken at restart_at with no earlier register write open,
// and the held burst finished at done_at with its response. The hold may be let go after the
// RESTART's own response, so the burst is waited for.
task automatic restart_placed(logic [63:0] addr, bit is_write, longint restart_at, longint done_at,
                              logic [1:0] resp, longint error_at, string what);
  restart_burst_t found[$];
  longint         start = cycle;
  restart_finished(addr, is_write, found);
  while (found.size() == 0 && cycle - start < RESTART_LEAD - longint'(RESTART_FIRST)) begin
    @(negedge clk);
    restart_finished(addr, is_write, found);
  end
  check(lite_aw_cycle == restart_at && lite_w_cycle == restart_at, $sformatf(
        "%s: RESTART taken at cycles %0d and %0d, placed at %0d", what, lite_aw_cycle, lite_w_cycle,
        restart_at));
  check(restart_lite_open_at_aw == 0, $sformatf(
        "%s: %0d earlier register writes without their response at the RESTART", what,
        restart_lite_open_at_aw));
  if (found.size() == 0) begin
    check(0, $sformatf("%s: the held %s at %h never finished", what, is_write ? "write" : "read",
                       addr));
    return;
  end
  check(found[0].done == done_at && found[0].resp == resp, $sformatf(
        "%s: held %s at %h finished at cycle %0d with %s, placed at %0d with %s", what,
        is_write ? "write" : "read", addr, found[0].done, resp_name(found[0].resp), done_at,
        resp_name(resp)));
  if (!is_write) begin
    check(found[0].error_beat == error_at, $sformatf(
          "%s: first failing beat at cycle %0d, placed at %0d", what, found[0].error_beat,
          error_at));
  end
endtask

task automatic restart_wait(longint limit, string what, output bit done);
  wait_all(limit, 0, 1);
  done = completions_seen == completions_expected && cq_head == cq_next;
  if (!done) $display("  %s: %0d of %0d completions", what, completions_seen, completions_expected);
endtask

task automatic restart_begin(string what);
  step(what);
  test_watchdog(RESTART_CASE_CYCLES, what);
  restart_forget();
  error_windows.delete();
endtask

// A held write is seen once its data is taken, a held read once its address is
function automatic bit restart_held(bit is_write, logic [63:0] addr);
  return is_write ? restart_data_taken(addr) : read_hold_ar >= 0;
endfunction

task automatic restart_wait_held(bit is_write, logic [63:0] addr, string what, output bit seen);
  longint start = cycle;
  @(negedge clk);
  while (!restart_held(is_write, addr) && cycle - start < RESTART_WAIT_CYCLES) @(negedge clk);
  seen = restart_held(is_write, addr);
  if (!seen) begin
    check(0, $sformatf("%s: %s not seen", what, is_write ? "completion write" : "descriptor read"));
    restart_recover(what);
  end
endtask

// The RESTART placed offset cycles from the held burst's response or last beat
function automatic void restart_plan(int offset, output longint restart_at, output longint burst_at);
  longint plan = cycle + RESTART_LEAD;
  restart_at = offset < 0 ? plan : plan + longint'(offset);
  burst_at = offset < 0 ? plan - longint'(offset) : plan;
endfunction

// A queue stopped on its entry must stay stopped until a further RESTART, which is then written
task automatic restart_stays_stopped(bit is_write, logic [63:0] addr, int unsigned index, int unsigned seen,
                                     string what);
  int unsigned stopped_bit = is_write ? STATUS_CQ_STOPPED : STATUS_SQ_STOPPED;
  logic [11:0] pointer = is_write ? REG_CQ_TAIL : REG_SQ_HEAD;
  string       bit_name = is_write ? "CQ_STOPPED" : "SQ_STOPPED";
  string       pointer_name = is_write ? "CQ_TAIL" : "SQ_HEAD";
  expect_bit(REG_STATUS, stopped_bit, 1, {what, ", ", bit_name});
  host.expect_reg(pointer, index, '1, {what, ", ", pointer_name, " while stopped"});
  wait_cycles(RESTART_STOP_CYCLES);
  check(restart_starts_at(addr, is_write) == 1 && completions_seen == seen, $sformatf(
        "%s: entry %s %0d times and %0d completions without a further RESTART", what,
        is_write ? "written" : "read", restart_starts_at(addr, is_write), completions_seen - seen));
  expect_bit(REG_STATUS, stopped_bit, 1, $sformatf("%s, %s %0d cycles on", what, bit_name,
                                                    RESTART_STOP_CYCLES));
  host.expect_reg(pointer, index, '1, {what, ", ", pointer_name, " before the further RESTART"});
  host.write(REG_RESTART, is_write ? 32'h2 : 32'h1);
endtask

// The entry is transferred once more after an error and exactly once otherwise, and the job is
// consumed. A case with no completion is left to a reset.
task automatic restart_again(bit is_write, logic [63:0] addr, int unsigned ring_index, int unsigned seen,
                             bit failing, bit stopped, string what, output bit hung);
  restart_burst_t found[$];
  bit             done;
  wait_completions(seen + 1, RESTART_WAIT_CYCLES);
  hung = completions_seen != seen + 1;
  if (hung) begin
    check(0, $sformatf("%s: no completion for ring index %0d%s", what, ring_index,
                       stopped ? " after the further RESTART" : ""));
    restart_recover(what);
    return;
  end
  restart_finished(addr, is_write, found);
  check(found.size() == (failing ? 2 : 1) && found[found.size()-1].resp == RESP_OKAY, $sformatf(
        "%s: entry %s %0d times", what, is_write ? "written" : "read", found.size()));
  restart_wait(RESTART_WAIT_CYCLES, what, done);
  check(done, $sformatf("%s: job not consumed", what));
endtask

// Exactly one completion of the job since `from` in the completion log, both queues running and
// nothing logged
task automatic restart_once(int unsigned tag, int unsigned ring_index, int unsigned from,
                            string what);
  int unsigned copies = 0;
  logic [31:0] status;
  for (int unsigned i = from; i < completion_log.size(); i++) begin
    if (completion_log[i].tag == tag && completion_log[i].ring_index == ring_index) copies++;
  end
  check(copies == 1, $sformatf("%s: %0d completions of ring index %0d", what, copies, ring_index));
  host.read(REG_STATUS, status);
  check(!status[STATUS_SQ_STOPPED] && !status[STATUS_CQ_STOPPED], $sformatf(
        "%s: STATUS reads %h after the job completed", what, status));
  expect_no_error(what);
endtask

// A job posted behind a case must complete
task automatic restart_follow(string what);
  bit done;
  submit_named("restart_follower");
  restart_wait(RESTART_FOLLOW_CYCLES, {what, ", the job behind it"}, done);
  check(done, $sformatf("%s: the job posted behind it did not complete", what));
  if (!done) begin
    restart_recover(what);
    return;
  end
  host.expect_reg(REG_SQ_HEAD, sq_tail, '1, {what, ", SQ_HEAD at the end"});
  host.expect_reg(REG_CQ_TAIL, cq_next, '1, {what, ", CQ_TAIL at the end"});
  expect_no_error({what, ", the job behind it"});
endtask

// COMPLETION WRITE
// The completion of a BAD_FLAGS job is held with resp, and RESTART written with value is taken
// offset cycles from the response. An OKAY response leaves the queue running.
task automatic restart_cq_case(int offset, logic [1:0] resp, logic [31:0] value);
  int unsigned    job = find_case("restart_bad_flags");
  int unsigned    tag = cases[job].tag;
  int unsigned    ring_index = sq_tail;
  int unsigned    entry_index = cq_next;
  logic [63:0]    entry = cq_base + 64'(entry_index * CPL_BYTES);
  int unsigned    seen = completions_seen;
  int unsigned    from = unsigned'(completion_log.size());
  bit             failing = resp != RESP_OKAY;
  bit             stopped = failing && offset < 0;
  longint         response_at;
  longint         restart_at;
  bit             seen_held;
  bit             hung;
  string what = $sformatf("%s completion write at entry %0d, RESTART %h taken %0d cycles from its response",
                          resp_name(resp), entry_index, value, offset);

  restart_begin(what);
  if (failing) add_error(entry, CPL_BYTES, resp, 1);
  hold_writes(entry, CPL_BYTES);
  submit(job);

  // The response is decided when the data is taken, so the window goes before the entry is
  // written again
  restart_wait_held(1, entry, what, seen_held);
  if (!seen_held) return;
  error_windows.delete();

  restart_plan(offset, restart_at, response_at);
  fork
    release_hold_at(1, response_at - RESTART_B_DELAY);
    host.write_at(REG_RESTART, value, restart_at);
  join
  @(negedge clk);
  restart_placed(entry, 1, restart_at, response_at, resp, -1, what);

  // A RESTART ahead of the error response leaves the queue stopped on the entry
  if (failing) expect_error(EV_CQ_WRITE_ERROR, entry_index, what);
  if (stopped) restart_stays_stopped(1, entry, entry_index, seen, what);

  restart_again(1, entry, ring_index, seen, failing, stopped, what, hung);
  if (hung) return;
  host.expect_reg(REG_CQ_TAIL, (entry_index + 1) % RING_ENTRIES, '1, {what, ", CQ_TAIL"});
  host.expect_reg(REG_SQ_HEAD, sq_tail, '1, {what, ", SQ_HEAD"});
  check(restart_starts_at(SQ_BASE + 64'(ring_index * DESC_BYTES), 0) == 1, $sformatf(
        "%s: descriptor read %0d times", what,
        restart_starts_at(SQ_BASE + 64'(ring_index * DESC_BYTES), 0)));
  restart_once(tag, ring_index, from, what);
  restart_follow(what);
endtask

// DESCRIPTOR READ
// A valid CHECK_G2 descriptor whose read has resp on one beat, held and let go so that its last
// beat is taken offset cycles from the RESTART written with value. An OKAY read leaves the queue
// running.
task automatic restart_sq_case(int offset, int unsigned beat, logic [1:0] resp, logic [31:0] value);
  int unsigned    job = find_case("restart_infinity");
  int unsigned    tag = cases[job].tag;
  int unsigned    ring_index = sq_tail;
  logic [63:0]    slot = SQ_BASE + 64'(ring_index * DESC_BYTES);
  int unsigned    seen = completions_seen;
  int unsigned    from = unsigned'(completion_log.size());
  bit             failing = resp != RESP_OKAY;
  bit             stopped = failing && offset < 0;
  longint         start;
  longint         last_at;
  longint         restart_at;
  bit             seen_held;
  bit             hung;
  restart_burst_t found[$];
  string what = $sformatf("%s on beat %0d of the descriptor read at ring index %0d, RESTART %h taken %0d cycles from its last beat",
                          resp_name(resp), beat, ring_index, value, offset);

  restart_begin(what);
  if (failing) add_error(slot + 64'(beat * BEAT_BYTES), BEAT_BYTES, resp, 0);
  hold_reads(slot, DESC_BYTES);
  submit(job);
  restart_wait_held(0, slot, what, seen_held);
  if (!seen_held) return;

  // The window goes once the last beat is taken, so a second reading of the entry gets OKAY
  restart_plan(offset, restart_at, last_at);
  fork
    begin
      release_hold_at(0, last_at - RESTART_R_DELAY);
      start = cycle;
      do begin
        @(negedge clk);
        restart_finished(slot, 0, found);
      end while (found.size() == 0 && cycle - start < 100);
      error_windows.delete();
    end
    host.write_at(REG_RESTART, value, restart_at);
  join
  @(negedge clk);
  restart_placed(slot, 0, restart_at, last_at, resp,
                 failing ? last_at - longint'(RESTART_DESC_BEATS - 1 - beat) : -1, what);

  // A RESTART ahead of the last beat leaves the queue stopped at the entry
  if (failing) expect_error(EV_SQ_FETCH_ERROR, ring_index, what);
  if (stopped) restart_stays_stopped(0, slot, ring_index, seen, what);

  restart_again(0, slot, ring_index, seen, failing, stopped, what, hung);
  if (hung) return;
  host.expect_reg(REG_SQ_HEAD, sq_tail, '1, {what, ", SQ_HEAD"});
  restart_once(tag, ring_index, from, what);
  restart_follow(what);
endtask

// RUNNING QUEUES
task automatic restart_idle(logic [31:0] value);
  logic  [31:0] head;
  logic  [31:0] tail;
  string        what = $sformatf("RESTART %h with both queues running and idle", value);
  step(what);
  test_watchdog(RESTART_CASE_CYCLES, what);
  host.read(REG_SQ_HEAD, head);
  host.read(REG_CQ_TAIL, tail);
  restart_forget();
  host.write(REG_RESTART, value);
  wait_cycles(RESTART_STOP_CYCLES);
  check(restart_starts.size() == 0, $sformatf("%s: %0d bursts", what, restart_starts.size()));
  host.expect_reg(REG_SQ_HEAD, head, '1, {what, ", SQ_HEAD"});
  host.expect_reg(REG_CQ_TAIL, tail, '1, {what, ", CQ_TAIL"});
  host.expect_reg(REG_STATUS, IDLE_LOCKED, '1, {what, ", STATUS"});
  expect_no_error(what);
  restart_follow(what);
endtask

// Quick jobs and a CHECK_G2 that runs for about 45,000 cycles, with RESTARTs of every kind
// written close together while the quick jobs are fetched and completed, then spread out
task automatic restart_in_flight();
  int unsigned first = sq_tail;
  int unsigned count = 0;
  bit          done;
  string       what = "RESTART of running queues with jobs in flight";
  step(what);
  test_watchdog(RESTART_FLIGHT_CYCLES, what);
  restart_forget();
  post(find_case("restart_check_ok"));
  for (int unsigned k = 0; k < 4; k++) post(find_case($sformatf("restart_quick_%0d", k)));
  doorbell();
  while (completions_seen < completions_expected) begin
    host.write(REG_RESTART, 1 + count % 3);
    wait_cycles(count < 60 ? 17 + longint'(count % 7) : RESTART_FLIGHT_GAP);
    count++;
  end
  restart_wait(0, what, done);
  check(done, $sformatf("%s: jobs did not complete", what));
  $display("  %0d RESTART writes", count);
  for (int unsigned k = 0; k < 5; k++) begin
    int unsigned index = (first + k) % RING_ENTRIES;
    check(restart_starts_at(SQ_BASE + 64'(index * DESC_BYTES), 0) == 1, $sformatf(
          "%s: ring index %0d read %0d times", what, index,
          restart_starts_at(SQ_BASE + 64'(index * DESC_BYTES), 0)));
  end
  expect_no_error(what);
  restart_follow(what);
endtask

// Under +restart_near only the offsets from RESTART_NEAR_FIRST to RESTART_NEAR_LAST run, and the
// jobs in flight are left out
int restart_first = RESTART_FIRST;
int restart_last = RESTART_LAST;

function automatic int restart_from(int first);
  return first > restart_first ? first : restart_first;
endfunction

function automatic int restart_to(int last);
  return last < restart_last ? last : restart_last;
endfunction

task automatic test_restart();
  string path = !has_pairing ? "dv/tests/cases/top_restart_no_pairing.cases"
              : !has_g1      ? "dv/tests/cases/top_restart_no_g1.cases"
              : "dv/tests/cases/top_restart.cases";
  if ($test$plusargs("restart_near")) begin
    restart_first = RESTART_NEAR_FIRST;
    restart_last  = RESTART_NEAR_LAST;
  end
  load_cases(path, RESP_SLVERR);
  read_build();
  bring_up();

  restart_idle(32'h1);
  restart_idle(32'h2);
  restart_idle(32'h3);

  for (int offset = restart_first; offset <= restart_last; offset++) begin
    restart_cq_case(offset, RESP_SLVERR, 32'h2);
  end
  for (int offset = restart_from(-2); offset <= restart_to(1); offset++) begin
    restart_cq_case(offset, RESP_DECERR, 32'h2);
  end
  for (int offset = restart_first; offset <= restart_last; offset++) begin
    restart_cq_case(offset, RESP_OKAY, offset % 2 == 0 ? 32'h3 : 32'h2);
  end

  for (int offset = restart_first; offset <= restart_last; offset++) begin
    restart_sq_case(offset, RESTART_DESC_BEATS - 1, RESP_SLVERR, 32'h1);
  end
  for (int offset = restart_from(-5); offset <= restart_to(1); offset++) begin
    restart_sq_case(offset, 1, RESP_SLVERR, 32'h1);
  end
  for (int offset = restart_from(-1); offset <= restart_to(0); offset++) begin
    restart_sq_case(offset, RESTART_DESC_BEATS - 1, RESP_DECERR, 32'h1);
  end
  for (int offset = restart_first; offset <= restart_last; offset++) begin
    restart_sq_case(offset, 0, RESP_OKAY, offset % 2 == 0 ? 32'h3 : 32'h1);
  end

  if (!$test$plusargs("restart_near")) restart_in_flight();
  run_limit = 0;
  check(restart_hangs == 0, $sformatf("%0d cases left a queue that did not recover", restart_hangs));
endtask

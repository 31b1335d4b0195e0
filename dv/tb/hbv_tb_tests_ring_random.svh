// RANDOM RING STRESS
// Short descriptors in random batches against a memory and a host that misbehave at random: held
// and failing descriptor beats, failing completion writes with their responses held, RESTARTs
// near the errors and while the queues run, a completion ring held full and aborts of tags in
// admission. Monitors of both ports keep a model of each queue, and every completion, pointer,
// stop bit and error-log entry is checked against it.
localparam longint STRESS_REJECT_TARGET = 1_000;
localparam longint STRESS_SETTLE = 200;  // an event to its stop bit or log entry
localparam longint STRESS_LAG = 24;  // a pointer may follow its transfer by a few cycles
localparam int unsigned STRESS_OUTSTANDING = 200;
localparam int unsigned STRESS_BATCHES = 16;
localparam int unsigned STRESS_BATCHES_LONG = 60;
localparam int unsigned STRESS_LAST_BEAT = DESC_BYTES / BEAT_BYTES - 1;
localparam longint STRESS_HOLD_LIMIT = 40_000;  // longest hold of a full completion ring
localparam logic [63:0] STRESS_SQ_END = SQ_BASE + 64'(RING_ENTRIES * DESC_BYTES);
localparam logic [63:0] STRESS_CQ_END = CQ_BASE + 64'(RING_ENTRIES * CPL_BYTES);

typedef enum int {
  STRESS_EARLY,  // INVALID or BAD_LENGTH, decided from the first 16 bytes
  STRESS_ADMISSION,  // rejected at admission without a context
  STRESS_QUICK,  // a job that ends on its encoding
  STRESS_LONG,  // a valid check
  STRESS_HASH  // a valid hash, which has a point of no return
} stress_kind_e;

typedef enum int {
  STRESS_PLAIN,
  STRESS_HELD,  // CQ_HEAD moved so that the ring fills after a few completions
  STRESS_FILLED  // CQ_HEAD left alone until the ring fills
} stress_mode_e;

typedef struct {
  int unsigned  case_index;
  int unsigned  tag;
  int unsigned  ring_index;
  stress_kind_e kind;
  bit           rung;
  longint       rung_cycle;
  bit           taken;
  int unsigned  readings;
  longint       first_beat;  // of the latest reading
  longint       excluded_first;
  longint       read_end;  // last beat of the latest reading, -1 while it runs
  int           error_beat;  // first failing beat of the latest reading, -1 for none
  bit           done;
  bit           aborted;
  bit           abort_tried;
  bit           admission_abort;  // aborted while it waited in admission
} stress_job_t;

typedef struct {
  int unsigned value;
  longint      cycle;
} stress_step_t;

typedef struct {
  int unsigned code;
  int unsigned info;
} stress_event_t;

typedef struct {
  logic [3:0]  id;
  logic [63:0] addr;
  int unsigned beats;
  int unsigned done;
} stress_burst_t;

bit            stress_watch = 0;
stress_job_t   stress_jobs[$];
int            stress_owner[RING_ENTRIES];
int unsigned   stress_pool_early[$];
int unsigned   stress_pool_admission[$];
int unsigned   stress_pool_quick[$];
int unsigned   stress_pool_long[$];
int unsigned   stress_pool_hash[$];

// SUBMISSION QUEUE MODEL
int unsigned   stress_fetch_next = 0;
int unsigned   stress_rung_tail = 0;  // SQ_TAIL as last written
bit            sq_stop = 0;
longint        sq_stop_cycle = -1;
longint        sq_stop_changed = 0;
int unsigned   sq_stop_entry = 0;
stress_step_t  sq_head_steps[$];

// COMPLETION QUEUE MODEL
int unsigned   cq_tail_model = 0;
int unsigned   cq_head_model = 0;
int unsigned   cq_write_next = 0;  // entry of the next completion write
bit            cq_stop = 0;
longint        cq_stop_cycle = -1;
longint        cq_stop_changed = 0;
int unsigned   cq_stop_entry = 0;
stress_step_t  cq_tail_steps[$];
longint        cq_valid_from[RING_ENTRIES];  // first AWVALID cycle of the latest write of each entry
longint        cq_valid_excluded[RING_ENTRIES];

// PORT MONITORS
stress_burst_t stress_reads[$];
stress_burst_t stress_writes[$];
bit            stress_aw_waiting = 0;
longint        stress_aw_from = 0;
longint        stress_aw_excluded = 0;
logic [11:0]   stress_lite_addr = 0;
logic [31:0]   stress_lite_data = 0;
bit            stress_lite_addr_taken = 0;
bit            stress_lite_data_taken = 0;
int            stress_reading = -1;  // entry whose reading is under way
longint        stress_excluded = 0;  // cycles with the ring full or the completion queue stopped
int unsigned   stress_taken = 0;
int unsigned   stress_written = 0;
longint        stress_full_since = -1;
int unsigned   stress_full_peak = 0;
int unsigned   stress_full_worst = 0;
bit            stress_full_failed = 0;
longint        stress_restart_taken[2] = '{-1, -1};  // last RESTART[0] and RESTART[1] taken
int            stress_last_rejection = -1;  // job of the latest completion of a rejected descriptor
stress_event_t stress_events[$];  // error-log entries owed
logic [31:0]   stress_sticky = 0;
int unsigned   stress_batch_events = 0;

// FIGURES
longint        stress_worst = -1;
int unsigned   stress_measured = 0;
int unsigned   stress_long_holds = 0;
int unsigned   stress_counts[string];

function automatic string stress_text(bit condition, string yes, string no);
  return condition ? yes : no;
endfunction

function automatic void stress_count(string what);
  if (!stress_counts.exists(what)) stress_counts[what] = 0;
  stress_counts[what]++;
endfunction

function automatic void stress_step(ref stress_step_t steps[$], input int unsigned value);
  steps.push_back('{value: value % RING_ENTRIES, cycle: cycle});
  if (steps.size() > 64) void'(steps.pop_front());
endfunction

// A pointer register may read any value its pointer held in the last STRESS_LAG cycles
function automatic bit stress_recent(stress_step_t steps[$], int unsigned value);
  for (int i = steps.size() - 1; i >= 0; i--) begin
    if (i < steps.size() - 1 && steps[i+1].cycle < cycle - STRESS_LAG) return 0;
    if (steps[i].value == value) return 1;
  end
  return 0;
endfunction

function automatic bit stress_full();
  return (cq_tail_model + 1) % RING_ENTRIES == cq_head_model;
endfunction

function automatic bit stress_holds_context(stress_kind_e kind);
  return kind inside {STRESS_QUICK, STRESS_LONG, STRESS_HASH};
endfunction

function automatic string stress_where(int unsigned entry);
  int job = stress_owner[entry];
  if (job < 0) return $sformatf("ring index %0d (no descriptor)", entry);
  return $sformatf("ring index %0d (%s, tag %0d)", entry, cases[stress_jobs[job].case_index].name,
                   stress_jobs[job].tag);
endfunction

// DESCRIPTOR READS
function automatic void stress_fetch(int unsigned entry);
  int job = stress_owner[entry];
  bit in_order = entry == stress_fetch_next;
  if (job < 0 || !stress_jobs[job].rung) begin
    check(0, $sformatf("fetch of %s, which the host has not rung", stress_where(entry)));
    return;
  end
  if (!in_order) begin
    check(0, $sformatf("fetch of %s, expected ring index %0d", stress_where(entry), stress_fetch_next));
  end
  if (stress_jobs[job].kind == STRESS_EARLY && stress_jobs[job].error_beat == 0) begin
    stress_count("rejected entry with a failing first beat read again");
  end
  if (sq_stop) begin
    check(0, $sformatf("fetch of %s while the submission queue is stopped since cycle %0d", stress_where(entry),
                       sq_stop_cycle));
  end
  if (!stress_jobs[job].taken) begin
    stress_jobs[job].taken = 1;
    stress_taken++;
  end
endfunction

// QUEUE STOPS
function automatic void stress_stop(int unsigned code, int unsigned entry, ref bit stop, ref longint stop_cycle,
                                    ref longint changed, ref int unsigned stop_entry);
  stress_events.push_back('{code: code, info: entry});
  stress_sticky[code-1] = 1'b1;
  stress_batch_events++;
  stop = 1;
  stop_cycle = cycle;
  changed = cycle;
  stop_entry = entry;
endfunction

function automatic void stress_restart_queue(int queue, ref bit stop, ref longint changed);
  stress_restart_taken[queue] = cycle;
  if (stop) begin
    stop = 0;
    changed = cycle;
  end
endfunction

function automatic void stress_settled(int queue, bit stopped, longint start, bit stop, longint changed,
                                       longint stop_cycle);
  if (changed > start - STRESS_SETTLE) return;
  check(stopped == stop, $sformatf("STATUS: %s_STOPPED %0b, expected %0b (%s at cycle %0d, RESTART[%0d] at %0d)",
                                   queue ? "CQ" : "SQ", stopped, stop, queue ? "write error" : "fetch error",
                                   stop_cycle, queue, stress_restart_taken[queue]));
endfunction

function automatic void stress_reading_end(int unsigned entry, int job);
  stress_jobs[job].read_end = cycle;
  stress_reading = -1;
  if (stress_jobs[job].error_beat < 0) begin
    stress_fetch_next = (entry + 1) % RING_ENTRIES;
    stress_step(sq_head_steps, stress_fetch_next);
    return;
  end
  for (int i = error_windows.size() - 1; i >= 0; i--) begin
    if (!error_windows[i].on_write && error_windows[i].lo >= SQ_BASE + 64'(entry * DESC_BYTES)
        && error_windows[i].lo < SQ_BASE + 64'((entry + 1) * DESC_BYTES)) begin
      error_windows.delete(i);
    end
  end
  stress_stop(EV_SQ_FETCH_ERROR, entry, sq_stop, sq_stop_cycle, sq_stop_changed, sq_stop_entry);
  stress_count($sformatf("descriptor fetch error on beat %0d", stress_jobs[job].error_beat));
  if (stress_jobs[job].kind == STRESS_EARLY && stress_jobs[job].error_beat > 0) begin
    stress_fetch_next = (entry + 1) % RING_ENTRIES;
    stress_step(sq_head_steps, stress_fetch_next);
  end else begin
    stress_fetch_next = entry;
  end
endfunction

function automatic void stress_descriptor_beat(int unsigned entry, int unsigned beat, logic [1:0] resp,
                                               bit burst_last);
  int job = stress_owner[entry];
  if (job < 0) return;
  if (beat == 0) begin
    stress_jobs[job].readings++;
    stress_jobs[job].first_beat = cycle;
    stress_jobs[job].excluded_first = stress_excluded;
    stress_jobs[job].read_end = -1;
    stress_jobs[job].error_beat = -1;
    stress_reading = entry;
  end else if (stress_reading != int'(entry)) begin
    check(0, $sformatf("beat %0d of %s outside a reading of the entry", beat, stress_where(entry)));
    return;
  end
  if (resp != RESP_OKAY && stress_jobs[job].error_beat < 0) stress_jobs[job].error_beat = beat;
  if (beat == STRESS_LAST_BEAT) begin
    check(burst_last, $sformatf("last beat of %s does not end its burst", stress_where(entry)));
    stress_reading_end(entry, job);
  end
endfunction

// COMPLETION WRITES
function automatic void stress_completion(int unsigned entry);
  logic [63:0] addr = CQ_BASE + 64'(entry * CPL_BYTES);
  int unsigned tag = 32'(mem_peek(addr));
  int unsigned status = 32'(mem_peek(addr + 64'd1));
  int unsigned ring_index = 32'(mem_peek(addr + 64'd4));
  int          job = stress_owner[ring_index];
  longint      latency;
  if (job < 0 || stress_jobs[job].tag != tag) begin
    check(0, $sformatf("completion entry %0d names tag %0d and %s", entry, tag, stress_where(ring_index)));
    return;
  end
  if (stress_jobs[job].done) begin
    check(0, $sformatf("second completion (%s) for %s", status_name(status), stress_where(ring_index)));
    return;
  end
  if (stress_jobs[job].readings == 0) begin
    check(0, $sformatf("completion for %s, which was never read", stress_where(ring_index)));
  end
  stress_jobs[job].done = 1;

  // A rejected descriptor leaves admission only once its completion is queued, and the entry
  // behind a descriptor aborted in admission is read after the abort, so rejections and those
  // aborts complete in ring order. An early rejection comes from a first beat with an OKAY
  // response, and anything else is decided once the whole entry has arrived without an error
  // response.
  if (stress_jobs[job].kind inside {STRESS_EARLY, STRESS_ADMISSION} || stress_jobs[job].admission_abort) begin
    if (job < stress_last_rejection) begin
      check(0, $sformatf("rejection of %s completed after that of %s, which follows it in the ring",
                         stress_where(ring_index), stress_where(stress_jobs[stress_last_rejection].ring_index)));
    end
    stress_last_rejection = job;
  end
  if (stress_jobs[job].kind != STRESS_EARLY) begin
    if (stress_jobs[job].read_end < 0 || stress_jobs[job].error_beat >= 0
        || cq_valid_from[entry] < stress_jobs[job].read_end) begin
      check(0, $sformatf("%s completed %s at cycle %0d, its latest reading %s", stress_where(ring_index),
                         status_name(status), cq_valid_from[entry],
                         stress_text(stress_jobs[job].read_end < 0, "still under way",
                                     stress_text(stress_jobs[job].error_beat >= 0,
                                                 $sformatf("failed on beat %0d", stress_jobs[job].error_beat),
                                                 $sformatf("ended at cycle %0d", stress_jobs[job].read_end)))));
    end
  end else if (stress_jobs[job].error_beat == 0 || cq_valid_from[entry] < stress_jobs[job].first_beat) begin
    check(0, $sformatf("%s completed %s at cycle %0d, the first beat of its latest reading %s at cycle %0d",
                       stress_where(ring_index), status_name(status), cq_valid_from[entry],
                       stress_text(stress_jobs[job].error_beat == 0, "failed", "arrived"),
                       stress_jobs[job].first_beat));
  end
  if (stress_jobs[job].kind != STRESS_EARLY || !(status inside {ST_INVALID, 7})) return;

  // first beat of the reading to the completion's AWVALID, less the excluded cycles
  latency = (cq_valid_from[entry] - stress_jobs[job].first_beat)
      - (cq_valid_excluded[entry] - stress_jobs[job].excluded_first);
  stress_measured++;
  if (latency > stress_worst) stress_worst = latency;
  check(latency <= STRESS_REJECT_TARGET, $sformatf(
        "%s: %s %0d cycles after its first beat (at %0d), target %0d", stress_where(ring_index),
        status_name(status), latency, stress_jobs[job].first_beat, STRESS_REJECT_TARGET));
endfunction

function automatic void stress_write_address();
  stress_burst_t burst;
  burst.id = m_axi_awid;
  burst.addr = m_axi_awaddr;
  burst.beats = 32'(m_axi_awlen) + 1;
  burst.done = 0;
  stress_writes.push_back(burst);
  if (m_axi_awaddr >= CQ_BASE && m_axi_awaddr < STRESS_CQ_END) begin
    int unsigned entry = 32'((m_axi_awaddr - CQ_BASE) / 64'(CPL_BYTES));
    cq_valid_from[entry] = stress_aw_from;
    cq_valid_excluded[entry] = stress_aw_excluded;
    check(entry == cq_write_next, $sformatf("completion written to entry %0d, expected %0d", entry,
                                            cq_write_next));
    cq_write_next = (entry + 1) % RING_ENTRIES;
    if (cq_stop) begin
      check(0, $sformatf("completion entry %0d written while the completion queue is stopped since cycle %0d",
                         entry, cq_stop_cycle));
    end
  end
endfunction

function automatic void stress_write_response();
  int          index = -1;
  logic [63:0] addr;
  foreach (stress_writes[i]) begin
    if (stress_writes[i].id == m_axi_bid) begin
      index = i;
      break;
    end
  end
  if (index < 0) return;
  addr = stress_writes[index].addr;
  stress_writes.delete(index);
  if (addr < CQ_BASE || addr >= STRESS_CQ_END) return;
  begin
    int unsigned entry = 32'((addr - CQ_BASE) / 64'(CPL_BYTES));
    check(entry == cq_tail_model, $sformatf("write response of completion entry %0d, CQ_TAIL at %0d",
                                            entry, cq_tail_model));
    if (m_axi_bresp != RESP_OKAY) begin
      stress_stop(EV_CQ_WRITE_ERROR, entry, cq_stop, cq_stop_cycle, cq_stop_changed, cq_stop_entry);
      cq_write_next = entry;
      stress_count({"completion write ", resp_name(m_axi_bresp)});
      foreach (error_windows[i]) begin
        if (error_windows[i].on_write && error_windows[i].lo == addr) begin
          error_windows.delete(i);
          break;
        end
      end
    end else begin
      stress_completion(entry);
      cq_tail_model = (entry + 1) % RING_ENTRIES;
      stress_step(cq_tail_steps, cq_tail_model);
      stress_written++;
    end
  end
endfunction

// REGISTER WRITES
// A write is taken in the cycle that completes both its address and its data handshake. The
// monitor takes beats and responses ahead of register writes, so a RESTART taken in the cycle of
// the last beat or error response finds its queue stopped and restarts it.
function automatic void stress_register_write(logic [11:0] addr, logic [31:0] data);
  case (addr)
    REG_RESTART: begin
      if (data[0]) stress_restart_queue(0, sq_stop, sq_stop_changed);
      if (data[1]) stress_restart_queue(1, cq_stop, cq_stop_changed);
    end
    REG_CQ_HEAD: cq_head_model = 32'(data[7:0]);
    REG_SQ_TAIL: begin
      while (stress_rung_tail != 32'(data[7:0])) begin
        if (stress_owner[stress_rung_tail] >= 0) begin
          stress_jobs[stress_owner[stress_rung_tail]].rung = 1;
          stress_jobs[stress_owner[stress_rung_tail]].rung_cycle = cycle;
        end
        stress_rung_tail = (stress_rung_tail + 1) % RING_ENTRIES;
      end
    end
    default: ;
  endcase
endfunction

// The monitor's locals live in these functions, because a declaration in an always block is
// initialized once only.
function automatic void stress_read_beat();
  int          index = -1;
  logic [63:0] beat;
  bit          last;
  foreach (stress_reads[i]) begin
    if (stress_reads[i].id == m_axi_rid) begin
      index = i;
      break;
    end
  end
  if (index < 0) return;
  beat = (stress_reads[index].addr & ~64'hF) + 64'(stress_reads[index].done * BEAT_BYTES);
  stress_reads[index].done++;
  last = stress_reads[index].done == stress_reads[index].beats;
  if (last) stress_reads.delete(index);
  if (beat >= SQ_BASE && beat < STRESS_SQ_END) begin
    stress_descriptor_beat(32'((beat - SQ_BASE) / 64'(DESC_BYTES)),
                           32'((beat - SQ_BASE) % 64'(DESC_BYTES) / 64'(BEAT_BYTES)), m_axi_rresp, last);
  end
endfunction

function automatic void stress_read_address();
  stress_burst_t burst;
  burst.id = m_axi_arid;
  burst.addr = m_axi_araddr;
  burst.beats = 32'(m_axi_arlen) + 1;
  burst.done = 0;
  stress_reads.push_back(burst);
  if (m_axi_araddr >= SQ_BASE && m_axi_araddr < STRESS_SQ_END) begin
    check(m_axi_araddr[5:0] == 0 && m_axi_arlen == 8'(STRESS_LAST_BEAT), $sformatf(
          "descriptor read at %h of %0d beats", m_axi_araddr, m_axi_arlen + 1));
    stress_fetch(32'((m_axi_araddr - SQ_BASE) / 64'(DESC_BYTES)));
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    stress_reads.delete();
    stress_writes.delete();
    stress_aw_waiting = 0;
    stress_lite_addr_taken = 0;
    stress_lite_data_taken = 0;
  end else if (stress_watch) begin
    if (stress_full() || cq_stop) stress_excluded++;

    // descriptors taken beyond the completions written while the ring is full
    if (stress_full()) begin
      if (stress_full_since < 0) begin
        stress_full_since = cycle;
        stress_full_peak = 0;
      end
      if (cycle - stress_full_since >= 16 && stress_taken - stress_written > stress_full_peak) begin
        stress_full_peak = stress_taken - stress_written;
        if (stress_full_peak > contexts + 3 && !stress_full_failed) begin
          stress_full_failed = 1;
          check(0, $sformatf("%0d descriptors taken beyond the completions written while the ring is full, at most %0d",
                             stress_full_peak, contexts + 3));
        end
      end
    end else if (stress_full_since >= 0) begin
      if (stress_full_peak > stress_full_worst) stress_full_worst = stress_full_peak;
      stress_full_since = -1;
      stress_full_failed = 0;
    end

    // read channels
    if (m_axi_rvalid && m_axi_rready) stress_read_beat();
    if (m_axi_arvalid && m_axi_arready) stress_read_address();

    // write channels
    if (m_axi_bvalid && m_axi_bready) stress_write_response();
    if (m_axi_awvalid && !stress_aw_waiting) begin
      stress_aw_waiting = 1;
      stress_aw_from = cycle;
      stress_aw_excluded = stress_excluded;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      stress_aw_waiting = 0;
      stress_write_address();
    end

    // register port
    if (s_axil_awvalid && s_axil_awready) begin
      stress_lite_addr = s_axil_awaddr;
      stress_lite_addr_taken = 1;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      stress_lite_data = s_axil_wdata;
      stress_lite_data_taken = 1;
    end
    if (stress_lite_addr_taken && stress_lite_data_taken) begin
      stress_lite_addr_taken = 0;
      stress_lite_data_taken = 0;
      stress_register_write(stress_lite_addr, stress_lite_data);
    end
  end
end

// HOST
function automatic stress_kind_e stress_kind_of(int unsigned index);
  case (cases[index].status)
    ST_INVALID, 7: return STRESS_EARLY;
    8, ST_NO_CONSTANTS, 12: return STRESS_ADMISSION;
    ST_OK: return cases[index].opcode inside {OPC_HASH_G2, OPC_HASH_G1} ? STRESS_HASH : STRESS_LONG;
    default: return STRESS_QUICK;
  endcase
endfunction

function automatic int stress_pick(stress_kind_e kind);
  int unsigned pool[$];
  case (kind)
    STRESS_EARLY: pool = stress_pool_early;
    STRESS_ADMISSION: pool = stress_pool_admission;
    STRESS_QUICK: pool = stress_pool_quick;
    STRESS_LONG: pool = stress_pool_long;
    default: pool = stress_pool_hash;
  endcase
  for (int attempt = 0; attempt < 6; attempt++) begin
    int unsigned index = pool[$urandom_range(pool.size() - 1, 0)];
    if (!expected[cases[index].tag].pending) return index;
  end
  foreach (pool[i]) if (!expected[cases[pool[i]].tag].pending) return pool[i];
  return -1;
endfunction

// Jobs with a context ahead of a job in ring order whose completions are not written
function automatic int unsigned stress_holders_ahead(int job);
  int unsigned holders = 0;
  for (int i = 0; i < job; i++) begin
    if (!stress_jobs[i].done && stress_holds_context(stress_jobs[i].kind)) holders++;
  end
  return holders;
endfunction

function automatic bit stress_entry_free(int unsigned entry);
  int job = stress_owner[entry];
  return job < 0 || (stress_jobs[job].done && stress_jobs[job].read_end >= 0 && stress_reading != int'(entry));
endfunction

// A descriptor sits in admission when the next entry has been rung for a while and is not
// fetched, with the submission queue running and every context held
function automatic bit stress_in_admission(int job);
  int unsigned next = (stress_jobs[job].ring_index + 1) % RING_ENTRIES;
  int          behind = stress_owner[next];
  if (!stress_holds_context(stress_jobs[job].kind) || stress_jobs[job].done || stress_jobs[job].abort_tried
      || stress_jobs[job].read_end < 0 || stress_jobs[job].error_beat >= 0 || behind <= job) begin
    return 0;
  end
  return stress_jobs[behind].rung && !stress_jobs[behind].taken && stress_fetch_next == next && !sq_stop
      && sq_stop_changed < cycle - 1_000 && stress_jobs[job].read_end < cycle - 1_000
      && stress_jobs[behind].rung_cycle < cycle - 1_000 && stress_holders_ahead(job) >= contexts;
endfunction

function automatic int unsigned stress_open();
  int unsigned open = 0;
  foreach (stress_jobs[i]) if (!stress_jobs[i].done) open++;
  return open;
endfunction

// Wait, and return early when a RESTART is due at a held beat or response
bit     sq_race_planned = 0;  // no other beat is held until the race is armed
bit     sq_race_armed = 0;
int     sq_race_entry = -1;
int     sq_race_job = -1;
bit     cq_error_armed = 0;
int     cq_error_entry = -1;
bit     cq_error_race = 0;
int     cq_error_hold = 0;
bit     stress_hold_armed = 0;  // first beat of an entry held
int     stress_hold_entry = -1;
int     stress_hold_cycles = 0;

function automatic bit stress_race_due();
  if (sq_race_armed && stress_reading == sq_race_entry && stall_until > cycle) return 1;
  if (cq_error_armed && write_hold && stress_aw_seen(cq_error_entry)) return 1;
  return 0;
endfunction

function automatic bit stress_aw_seen(int entry);
  foreach (stress_writes[i]) begin
    if (stress_writes[i].addr == CQ_BASE + 64'(entry * CPL_BYTES)) return 1;
  end
  return 0;
endfunction

task automatic stress_wait(int unsigned cycles);
  repeat (cycles) begin
    @(posedge clk);
    if (stress_race_due()) break;
  end
endtask

task automatic stress_write_from(longint at, logic [11:0] addr, logic [31:0] data);
  @(negedge clk);
  while (cycle < at - 1) @(negedge clk);
  host.write(addr, data);
endtask

// Memory faults of a descriptor about to be posted at SQ_TAIL
task automatic stress_arm_entry(int job, bit fetch_error, bit race);
  logic [63:0] entry = SQ_BASE + 64'(sq_tail * DESC_BYTES);
  bit          free_stall = !stall_armed && stall_until < cycle;
  if (fetch_error) begin
    int unsigned beat = $urandom_range(STRESS_LAST_BEAT, 0);
    add_error(entry + 64'(beat * BEAT_BYTES), BEAT_BYTES, $urandom_range(1, 0) ? RESP_SLVERR : RESP_DECERR, 0);
    if (race && free_stall) begin
      stall_after(entry + 64'((STRESS_LAST_BEAT - 1) * BEAT_BYTES), $urandom_range(300, 80));
      sq_race_planned = 0;
      sq_race_armed = 1;
      sq_race_entry = sq_tail;
      sq_race_job = job;
      return;
    end
  end
  if (free_stall && !sq_race_planned && $urandom_range(99, 0) < 30) begin
    int unsigned length;
    int unsigned pick = $urandom_range(99, 0);
    length = pick < 40 ? $urandom_range(60, 1) : pick < 70 ? $urandom_range(700, 100)
        : $urandom_range(2_600, 1_000);
    if (length >= 1_000) stress_long_holds++;
    stall_after(entry + 64'($urandom_range(STRESS_LAST_BEAT - 1, 0) * BEAT_BYTES), length);
  end else if (!read_hold && !stress_hold_armed && $urandom_range(99, 0) < 8) begin
    hold_reads(entry, DESC_BYTES);
    stress_hold_armed = 1;
    stress_hold_entry = sq_tail;
    stress_hold_cycles = $urandom_range(1_500, 50);
  end
endtask

task automatic stress_post(int index, bit fetch_error = 0, bit race = 0);
  stress_job_t job;
  job.case_index = index;
  job.tag = cases[index].tag;
  job.ring_index = sq_tail;
  job.kind = stress_kind_of(index);
  job.rung = 0;
  job.rung_cycle = -1;
  job.taken = 0;
  job.readings = 0;
  job.first_beat = -1;
  job.excluded_first = 0;
  job.read_end = -1;
  job.error_beat = -1;
  job.done = 0;
  job.aborted = 0;
  job.abort_tried = 0;
  job.admission_abort = 0;
  stress_owner[sq_tail] = stress_jobs.size();
  stress_jobs.push_back(job);
  stress_arm_entry(stress_jobs.size() - 1, fetch_error, race);
  post(index);
endtask

// Register views of the queues
task automatic stress_check_tail(output int unsigned tail);
  logic [31:0] data;
  host.read(REG_CQ_TAIL, data);
  tail = 32'(data[7:0]);
  check(data[31:8] == 0 && stress_recent(cq_tail_steps, tail), $sformatf(
        "CQ_TAIL reads %h, completions written to entry %0d", data, cq_tail_model));
endtask

task automatic stress_check_head();
  logic [31:0] data;
  host.read(REG_SQ_HEAD, data);
  check(data[31:8] == 0 && stress_recent(sq_head_steps, 32'(data[7:0])), $sformatf(
        "SQ_HEAD reads %h, descriptors read to ring index %0d", data, stress_fetch_next));
endtask

// STATUS once its stop bits have settled
task automatic stress_check_status();
  logic [31:0] data;
  longint      start = cycle;
  host.read(REG_STATUS, data);
  stress_settled(0, data[STATUS_SQ_STOPPED], start, sq_stop, sq_stop_changed, sq_stop_cycle);
  stress_settled(1, data[STATUS_CQ_STOPPED], start, cq_stop, cq_stop_changed, cq_stop_cycle);
endtask

// Pop the error log and match each entry with an event owed, in any order
task automatic stress_drain_log();
  logic [31:0] count;
  host.read(REG_ERRLOG_COUNT, count);
  repeat (count[4:0]) begin
    logic [31:0] entry;
    int          match = -1;
    host.read(REG_ERRLOG, entry);
    foreach (stress_events[i]) begin
      if (entry[31] && 32'(entry[30:24]) == stress_events[i].code
          && 32'(entry[23:0]) == stress_events[i].info) begin
        match = i;
        break;
      end
    end
    check(match >= 0, $sformatf("error log entry %h (code %0d, information %0d) matches no event", entry,
                                entry[30:24], entry[23:0]));
    if (match >= 0) stress_events.delete(match);
  end
endtask

task automatic stress_abort(int job, bit reaches);
  stress_jobs[job].abort_tried = 1;
  if (reaches) begin
    expected[stress_jobs[job].tag].status = ST_ABORTED;
    expected[stress_jobs[job].tag].alt_status = ST_FROM_CASE;
    stress_jobs[job].aborted = 1;
  end else begin
    stress_events.push_back('{code: EV_ABORT_UNKNOWN_TAG, info: stress_jobs[job].tag});
    stress_sticky[EV_ABORT_UNKNOWN_TAG-1] = 1'b1;
    stress_batch_events++;
  end
  abort(stress_jobs[job].tag);
endtask

// RESTART at a held last beat. The beat is let go at stall_until, and the RESTART is offered a
// few cycles either side of it.
task automatic stress_sq_race();
  int          offset = $urandom_range(16, 0) - 6;
  logic [31:0] bits = $urandom_range(1, 0) ? 32'h1 : 32'h3;
  longint      let_go = stall_until;
  stress_write_from(let_go + offset, REG_RESTART, bits);
  sq_race_armed = 0;
  wait_cycles(4);
  while (stress_reading == sq_race_entry && cycle < let_go + 2_000) @(posedge clk);
  if (sq_stop_cycle >= let_go - 8) begin
    longint delta = stress_restart_taken[0] - sq_stop_cycle;
    stress_count(stress_text(delta < 0, "RESTART[0] before the last beat",
                             stress_text(delta == 0, "RESTART[0] in the cycle of the last beat",
                                         "RESTART[0] after the last beat")));
    if (trace) step($sformatf("RESTART[0] %0d cycles from the last beat", delta));
  end
endtask

// RESTART at a held error response, let go after its hold
task automatic stress_cq_race();
  int          offset = $urandom_range(16, 0) - 6;
  logic [31:0] bits = $urandom_range(1, 0) ? 32'h2 : 32'h3;
  longint      let_go = cycle + longint'(cq_error_hold);
  fork
    begin
      while (cycle < let_go) @(posedge clk);
      write_hold = 0;
    end
    if (cq_error_race) stress_write_from(let_go + offset, REG_RESTART, bits);
  join
  cq_error_armed = 0;
  if (cq_error_race) begin
    longint waited = cycle;
    while (cq_stop_cycle < let_go && cycle - waited < 2_000) @(posedge clk);
    check(cq_stop_cycle >= let_go, $sformatf("no error response of completion entry %0d within 2,000 cycles",
                                              cq_error_entry));
    begin
      longint delta = stress_restart_taken[1] - cq_stop_cycle;
      stress_count(stress_text(delta < 0, "RESTART[1] before the error response",
                               stress_text(delta == 0, "RESTART[1] in the cycle of the error response",
                                           "RESTART[1] after the error response")));
      if (trace) step($sformatf("RESTART[1] %0d cycles from the error response", delta));
    end
  end
endtask

// Failing completion write a few entries ahead, with its response held
task automatic stress_arm_completion_error(bit race);
  int unsigned entry = (cq_write_next + $urandom_range(2, 0)) % RING_ENTRIES;
  logic [63:0] addr = CQ_BASE + 64'(entry * CPL_BYTES);
  add_error(addr, CPL_BYTES, $urandom_range(1, 0) ? RESP_SLVERR : RESP_DECERR, 1);
  hold_writes(addr, CPL_BYTES);
  cq_error_armed = 1;
  cq_error_entry = entry;
  cq_error_race = race;
  cq_error_hold = race || $urandom_range(1, 0) ? $urandom_range(400, 10) : 0;
endtask

task automatic stress_clear_completion_error();
  logic [63:0] addr = CQ_BASE + 64'(cq_error_entry * CPL_BYTES);
  foreach (error_windows[i]) begin
    if (error_windows[i].on_write && error_windows[i].lo == addr) begin
      error_windows.delete(i);
      break;
    end
  end
  write_hold = 0;
  cq_error_armed = 0;
endtask

// One batch of descriptors, run until every one has its completion and both queues run
task automatic stress_batch(int unsigned number, stress_mode_e mode, bit long_run);
  stress_kind_e plan[$];
  int           target = -1;
  int unsigned  room = $urandom_range(2, 0);
  int unsigned  posted = 0;
  int unsigned  first_job = stress_jobs.size();
  bit           holding = mode != STRESS_PLAIN;
  bit           fetch_error = $urandom_range(99, 0) < 40;
  bit           sq_race = fetch_error && $urandom_range(1, 0);
  bit           write_error = $urandom_range(99, 0) < 40;
  bit           cq_race = write_error && $urandom_range(1, 0);
  bit           read_abort = $urandom_range(1, 0);
  int unsigned  run_aborts = $urandom_range(1, 0);
  longint       start = cycle;
  longint       limit = 40_000;
  longint       hold_start = -1;
  longint       release_at = -1;
  longint       stop_wait = $urandom_range(400, 0);
  int unsigned  tail;
  int unsigned  longs = 0;

  // plan
  if (mode == STRESS_FILLED) begin
    repeat (RING_ENTRIES - 1 - room) plan.push_back($urandom_range(3, 0) ? STRESS_EARLY : STRESS_ADMISSION);
  end
  if (mode != STRESS_PLAIN) begin
    repeat (contexts + 2 + room) plan.push_back(STRESS_QUICK);
    repeat (2) plan.push_back($urandom_range(2, 0) ? STRESS_QUICK : STRESS_LONG);
  end
  repeat ($urandom_range(36, 6)) begin
    int unsigned pick = $urandom_range(99, 0);
    stress_kind_e kind = pick < 45 ? STRESS_EARLY : pick < 60 ? STRESS_ADMISSION : pick < 97 ? STRESS_QUICK
        : STRESS_LONG;
    if (long_run && $urandom_range(19, 0) == 0) kind = STRESS_HASH;
    plan.push_back(kind);
  end
  foreach (plan[i]) begin
    if (plan[i] == STRESS_LONG) longs++;
    if (plan[i] == STRESS_HASH) longs += 2;
  end
  limit += 1_500 * longint'(plan.size()) + (longs > 0 ? 120_000 + 10_000 * longint'(longs) : 0)
      + (holding ? STRESS_HOLD_LIMIT : 0);
  ready_mode = $urandom_range(99, 0) < 50 ? READY_RANDOM : $urandom_range(99, 0) < 70 ? READY_BURSTS : READY_ALWAYS;
  begin
    string what;
    what = $sformatf("batch %0d: %0d descriptors", number, plan.size());
    if (mode == STRESS_HELD) what = {what, $sformatf(", ring held full after %0d more", room)};
    if (mode == STRESS_FILLED) what = {what, $sformatf(", ring filled to %0d free", room)};
    if (sq_race) what = {what, ", fetch error raced"};
    else if (fetch_error) what = {what, ", fetch error"};
    if (cq_race) what = {what, ", completion error raced"};
    else if (write_error) what = {what, ", completion error"};
    if (longs > 0) what = {what, $sformatf(", %0d long", longs)};
    if (ready_mode == READY_RANDOM) what = {what, ", memory ready half the time"};
    if (ready_mode == READY_BURSTS) what = {what, ", memory stalls in bursts"};
    step(what);
  end
  stress_batch_events = 0;
  stress_sticky = 0;
  sq_race_planned = sq_race;

  if (mode == STRESS_HELD) begin
    stress_check_tail(tail);
    host.write(REG_CQ_HEAD, (tail + room + 1) % RING_ENTRIES);
  end

  while (1) begin
    bit idle;
    if (cycle - start > limit) begin
      check(0, $sformatf("watchdog: batch %0d still running after %0d cycles", number, limit));
      for (int i = first_job; i < stress_jobs.size(); i++) begin
        if (!stress_jobs[i].done) $display("  %s open, %0d readings", stress_where(stress_jobs[i].ring_index),
                                           stress_jobs[i].readings);
      end
      $display("  SQ stopped %0b, CQ stopped %0b, ring full %0b, holding %0b", sq_stop, cq_stop, stress_full(),
               holding);
      $display("  %0d of %0d posted, rung to %0d of %0d, race at the last beat %0b, failing completion armed %0b, first beat held %0b",
               posted, plan.size(), stress_rung_tail, sq_tail, sq_race_armed, cq_error_armed, stress_hold_armed);
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "watchdog: batch %0d did not finish", number);
    end
    stress_wait($urandom_range(160, 16));

    // races first, while their beat or response is held. The host can be busy elsewhere for longer
    // than the hold of the last beat, so a race whose first reading has ended is dropped.
    if (sq_race_armed && (stress_jobs[sq_race_job].readings > 1 || stress_jobs[sq_race_job].read_end >= 0)) begin
      sq_race_armed = 0;
      stress_count("RESTART[0] race dropped: the held last beat passed first");
      step($sformatf("RESTART[0] race at %s dropped: the held last beat passed first", stress_where(sq_race_entry)));
    end
    if (sq_race_armed && stress_reading == sq_race_entry && stall_until > cycle) stress_sq_race();
    if (cq_error_armed && stress_aw_seen(cq_error_entry)) stress_cq_race();

    // descriptors in chunks, the doorbell now and then, sometimes short of SQ_TAIL
    if (posted < plan.size() && $urandom_range(2, 0) != 0 && stress_open() < STRESS_OUTSTANDING) begin
      int unsigned chunk = $urandom_range(10, 1);
      while (chunk > 0 && posted < plan.size()) begin
        bit this_error = 0;
        bit this_race = 0;
        int index;
        if (!stress_entry_free(sq_tail)) break;
        index = stress_pick(plan[posted]);
        if (index < 0) break;
        if (fetch_error && $urandom_range(unsigned'(plan.size() - posted), 1) == 1) begin
          this_error = 1;
          this_race = sq_race && !sq_race_armed;
          fetch_error = 0;
        end
        stress_post(index, this_error, this_race);
        posted++;
        chunk--;
      end
    end
    if (stress_rung_tail != sq_tail && $urandom_range(2, 0) != 0) begin
      int unsigned ahead = (sq_tail + RING_ENTRIES - stress_rung_tail) % RING_ENTRIES;
      host.write(REG_SQ_TAIL, $urandom_range(3, 0) ? sq_tail
                 : (stress_rung_tail + $urandom_range(ahead, 1)) % RING_ENTRIES);
    end

    // first beat held at the memory
    if (stress_hold_armed && read_hold_ar >= 0 && cycle - read_hold_ar >= stress_hold_cycles) begin
      read_hold = 0;
      stress_hold_armed = 0;
    end

    // failing completion write
    if (write_error && !cq_error_armed && posted > 2 && stress_open() > 3 && !cq_stop) begin
      stress_arm_completion_error(cq_race);
      write_error = 0;
    end

    // completions, unless the ring is held
    if (!holding) begin
      stress_check_tail(tail);
      if (tail != cq_head_model) host.write(REG_CQ_HEAD, tail);
    end else if (hold_start < 0 && stress_full()) begin
      hold_start = cycle;
      release_at = cycle + $urandom_range(5_000, 1_500);
    end
    stress_drain_log();

    // aborts: the descriptor in admission while the ring is full, a descriptor still being read
    // and a valid check that runs
    if (holding && target < 0 && stress_full()) begin
      for (int i = first_job; i < stress_jobs.size(); i++) begin
        if (stress_in_admission(i)) begin
          target = i;
          stress_jobs[i].admission_abort = 1;
          stress_abort(i, 1);
          stress_count("abort of a descriptor waiting for a context");
          break;
        end
      end
    end
    if (read_abort) begin
      int entry = -1;
      if (stress_reading >= 0 && stall_until > cycle + 300
          && stall_beat >= SQ_BASE + 64'(stress_reading * DESC_BYTES)
          && stall_beat < SQ_BASE + 64'((stress_reading + 1) * DESC_BYTES)) begin
        entry = stress_reading;
      end else if (stress_hold_armed && read_hold_ar >= 0 && read_hold_ar + stress_hold_cycles > cycle + 300) begin
        entry = stress_hold_entry;
      end
      if (entry >= 0 && stress_owner[entry] >= 0) begin
        int job = stress_owner[entry];
        if (stress_jobs[job].kind != STRESS_EARLY && !stress_jobs[job].abort_tried && job != target
            && !stress_jobs[job].done) begin
          stress_abort(job, 0);
          read_abort = 0;
          stress_count("abort of a descriptor still being read");
        end
      end
    end
    if (run_aborts > 0) begin
      for (int i = first_job; i < stress_jobs.size(); i++) begin
        if (stress_jobs[i].kind == STRESS_LONG && i != target && !stress_jobs[i].done && !stress_jobs[i].abort_tried
            && stress_jobs[i].read_end >= 0 && stress_jobs[i].error_beat < 0
            && cycle - stress_jobs[i].read_end < 3_000) begin
          stress_abort(i, 1);
          run_aborts--;
          stress_count("abort of a running check");
          break;
        end
      end
    end

    // stopped queues, restarted after a while, and RESTARTs of running queues
    if (!(sq_race_armed && stress_reading == sq_race_entry) && !(cq_error_armed && stress_aw_seen(cq_error_entry))) begin
      if (sq_stop && cycle - sq_stop_cycle > stop_wait) begin
        stress_check_status();
        stress_check_head();
        if (sq_stop) begin
          host.write(REG_RESTART, $urandom_range(2, 0) ? 32'h1 : 32'h3);
          stress_count("RESTART[0] of a stopped queue");
        end
        stop_wait = $urandom_range(400, 0);
      end
      if (cq_stop && cycle - cq_stop_cycle > stop_wait) begin
        stress_check_status();
        stress_check_tail(tail);
        check(tail == cq_stop_entry, $sformatf("CQ_TAIL %0d while entry %0d waits for RESTART[1]", tail,
                                               cq_stop_entry));
        if (cq_stop) begin
          host.write(REG_RESTART, $urandom_range(2, 0) ? 32'h2 : 32'h3);
          stress_count("RESTART[1] of a stopped queue");
        end
        stop_wait = $urandom_range(400, 0);
      end
      if ($urandom_range(49, 0) == 0) begin
        host.write(REG_RESTART, $urandom_range(3, 1));
        stress_count("RESTART of running queues");
      end
    end
    if ($urandom_range(7, 0) == 0) begin
      stress_check_head();
      stress_check_status();
    end

    // the held ring let go
    if (holding && (hold_start >= 0 ? cycle >= release_at && (target >= 0 || cycle - hold_start > 8_000)
        : cycle - start > STRESS_HOLD_LIMIT)) begin
      stress_check_tail(tail);
      host.write(REG_CQ_HEAD, tail);
      holding = 0;
    end

    idle = posted == plan.size();
    for (int i = first_job; i < stress_jobs.size() && idle; i++) if (!stress_jobs[i].done) idle = 0;
    if (idle && cq_error_armed && !stress_aw_seen(cq_error_entry)) stress_clear_completion_error();
    if (idle && stress_rung_tail == sq_tail && !holding && !sq_stop && !cq_stop && !sq_race_armed && !cq_error_armed
        && !stress_hold_armed && cq_head_model == cq_tail_model) begin
      break;
    end
  end

  // the batch settled: both queues empty and running, the log drained
  wait_cycles(STRESS_SETTLE);
  stress_drain_log();
  foreach (stress_events[i]) begin
    check(0, $sformatf("batch %0d: no error log entry of code %0d, information %0d", number,
                       stress_events[i].code, stress_events[i].info));
  end
  stress_events.delete();
  host.expect_reg(REG_SQ_HEAD, sq_tail, '1, $sformatf("batch %0d:", number));
  host.expect_reg(REG_CQ_TAIL, cq_tail_model, '1, $sformatf("batch %0d:", number));
  host.expect_reg(REG_STATUS, (32'h1 << STATUS_IDLE) | (32'h1 << STATUS_CONST_LOCKED) | (32'h1 << STATUS_BUS_IDLE),
                  '1, $sformatf("batch %0d:", number));
  host.expect_reg(REG_STICKY, stress_sticky, '1, $sformatf("batch %0d:", number));
  host.expect_reg(REG_IRQ_STATUS, 32'(stress_batch_events > 0) << IRQ_ERROR, 32'h1 << IRQ_ERROR,
                  $sformatf("batch %0d:", number));
  check(cq_tail_model == cq_next, $sformatf("batch %0d: completion checker at entry %0d, monitor at %0d", number,
                                            cq_next, cq_tail_model));
  begin
    int unsigned open = 0;
    foreach (expected[i]) if (expected[i].pending) open++;
    check(open == 0, $sformatf("batch %0d: %0d tags pending", number, open));
  end
  clear_events();
  batch_solo = 0;
  batch_share = 0;
endtask

task automatic test_ring_random();
  bit          long_run = $test$plusargs("ring_random_long");
  int unsigned batches = long_run ? STRESS_BATCHES_LONG : STRESS_BATCHES;
  void'($value$plusargs("ring_batches=%d", batches));

  load_cases("dv/tests/cases/top_ring_random.cases", RESP_SLVERR);
  foreach (cases[i]) begin
    case (stress_kind_of(i))
      STRESS_EARLY: stress_pool_early.push_back(i);
      STRESS_ADMISSION: stress_pool_admission.push_back(i);
      STRESS_QUICK: stress_pool_quick.push_back(i);
      STRESS_LONG: stress_pool_long.push_back(i);
      default: stress_pool_hash.push_back(i);
    endcase
  end
  check(stress_pool_early.size() > 0 && stress_pool_admission.size() > 0 && stress_pool_long.size() > 0
        && stress_pool_hash.size() > 0 && stress_pool_quick.size() >= 24, "case file holds every kind of descriptor");
  foreach (stress_owner[i]) stress_owner[i] = -1;
  read_build();
  bring_up();
  stress_step(sq_head_steps, 0);
  stress_step(cq_tail_steps, 0);
  stress_watch = 1;

  // every mode early on, then at random
  for (int unsigned number = 0; number < batches; number++) begin
    stress_mode_e mode = number < 3 ? stress_mode_e'(number) : $urandom_range(3, 0) == 0 ? STRESS_HELD
        : $urandom_range(9, 0) == 0 ? STRESS_FILLED : STRESS_PLAIN;
    stress_batch(number, mode, long_run);
  end
  stress_watch = 0;

  $display("figure: INVALID and BAD_LENGTH of %0d descriptors, worst %0d cycles from the entry's first beat to the completion's AWVALID (target %0d)",
           stress_measured, stress_worst, STRESS_REJECT_TARGET);
  $display("figure: at most %0d descriptors taken beyond the completions written while the ring was full (bound %0d)",
           stress_full_worst, contexts + 3);
  $display("%0d descriptors in %0d batches, %0d entries with a beat held for 1,000 cycles or more", stress_jobs.size(),
           batches, stress_long_holds);
  foreach (stress_counts[what]) $display("  %0d: %s", stress_counts[what], what);
endtask

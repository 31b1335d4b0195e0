// REJECTIONS WHILE ANOTHER JOB WRITES
// A probe's deciding beat is held back and let go at an offset from a write of another job: the
// result of a HASH_G2 split at a 4 KiB boundary, the result of a HASH_G1, or the completion of a
// HASH_G2 refused at admission. That job reads nothing, so the probe's held burst, which holds
// every later read of its ID, cannot hold it back. The first run of each pairing lets the beat go
// as the write is offered and finds the write's cycle after the doorbell. Later runs let the beat
// go on the write's AWVALID as seen, or, for offsets ahead of it, at the cycle of the first run.
//
// The rule allows the completion write on top of the 1,000 cycles, which we read as follows. The
// interval runs from the R handshake of the deciding beat to the first cycle of the completion's
// AWVALID, less the cycles in which that completion waits for the port: another write burst has
// been offered and its last data beat is not yet taken, four write bursts are open, or an earlier
// completion has been offered and not answered (the ring is written at CQ_TAIL, which moves only
// after each response). A result write whose response the memory holds gives no such cycles, since
// its job has not finished and its completion comes after the probe's.
localparam longint WRITE_REJECT_TARGET = 1_000;
localparam int unsigned WRITE_STALL_CYCLES = 2_000;  // the beat after the deciding byte
localparam longint WRITE_HOLD_CYCLES = 400;  // write response held, from the write's offer
localparam longint WRITE_PROBE_LIMIT = 20_000;  // posting to the deciding burst's address
localparam longint WRITE_SETTLE_CYCLES = 4_000;  // held beat, last responses and the host
localparam longint WRITE_WAIT_DEPTH = 16_384;
localparam int unsigned WRITE_OPEN_LIMIT = 4;

typedef enum int unsigned {
  OTHER_HASH_G2,
  OTHER_HASH_G1,
  OTHER_COMPLETION
} other_write_e;

typedef struct {
  other_write_e other;
  int unsigned  probe;  // index into write_probes
  int           offset;  // deciding beat's arrival from the write's first AWVALID
  bit           held;  // the write's response held
} write_place_t;

string write_probes[$] = '{
    "stall_check_g1_c_i_s_at_15",
    "stall_check_g2_x_c1_above_p_24_at_15",
    "stall_agg_length0_4097_at_15",
    "stall_agg_trusted_key0_x_above_p_47_at_7",
    "stall_batch_g1_key0_c_clear_at_0",
    "stall_batch_length0_ffff_at_15"
};

// Every probe meets a completion, and the probes of each command meet the results, which take
// a whole hash each
int unsigned write_result_probes[$] = '{0, 1, 2, 4};

// Offsets of the later runs. The split result goes out as two bursts of six beats, the HASH_G1
// result as one of six and a completion as one beat.
int write_offsets_g2[$] = '{-12, -4, -1, 4, 7, 10};
int write_held_g2[$] = '{30, 150, 300, 398, 405};
int write_offsets_g1[$] = '{-2, 5};
int write_held_g1[$] = '{20, 200, 398};
int write_offsets_cpl[$] = '{-12, -4, -2, -1, 0, 1, 2, 4};
int write_held_cpl[$] = '{10, 100, 398, 405};

function automatic string other_name(other_write_e other);
  case (other)
    OTHER_HASH_G2: return "write_hash_g2_split";
    OTHER_HASH_G1: return "write_hash_g1";
    default:       return "write_bad_dst";
  endcase
endfunction

// WRITE PORT WATCH
// Every write burst since the watch was cleared, in the order of its address, and the cycles in
// which a completion would wait for the port, as a running count
typedef struct {
  logic [63:0] addr;
  longint      offer;  // first cycle of AWVALID
  longint      last_data;  // WLAST handshake
  longint      response;  // B handshake
} write_burst_t;

/* verilator lint_off PROCASSINIT */
longint       write_edges = 0;
write_burst_t write_seen[$];
int unsigned  write_data_next = 0;  // burst whose data the W channel carries
int unsigned  write_by_id[16][$];  // bursts with the address taken and no response
int unsigned  write_open = 0;
int unsigned  write_cq_open = 0;
bit           write_offering = 0;
longint       write_waits = 0;
longint       write_waits_at[16_384];
logic [63:0]  write_read_start[16][$];
int unsigned  write_read_beat[16];
logic [63:0]  probe_beat = '1;
longint       probe_arrival = -1;
/* verilator lint_on PROCASSINIT */

function automatic bit in_completion_ring(logic [63:0] addr);
  return addr >= CQ_BASE && addr < CQ_BASE + 64'(RING_ENTRIES * CPL_BYTES);
endfunction

always @(posedge clk) begin
  bit          waiting;
  int unsigned index;
  logic [63:0] beat;
  write_edges++;
  if (!rst_n) begin
    write_seen.delete();
    foreach (write_by_id[i]) write_by_id[i].delete();
    foreach (write_read_start[i]) write_read_start[i].delete();
    write_read_beat = '{default: 0};
    write_data_next = 0;
    write_open = 0;
    write_cq_open = 0;
    write_offering = 0;
  end else begin
    waiting = m_axi_awvalid || m_axi_wvalid || write_data_next < write_seen.size()
        || write_open >= WRITE_OPEN_LIMIT || write_cq_open > 0;

    // address
    if (m_axi_awvalid && !write_offering) begin
      write_seen.push_back('{addr: m_axi_awaddr, offer: write_edges, last_data: -1, response: -1});
      if (in_completion_ring(m_axi_awaddr)) write_cq_open++;
    end
    write_offering = m_axi_awvalid && !m_axi_awready;
    if (m_axi_awvalid && m_axi_awready) begin
      write_open++;
      write_by_id[m_axi_awid].push_back(write_seen.size() - 1);
    end

    // data and response
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast && write_data_next < write_seen.size()) begin
      write_seen[write_data_next].last_data = write_edges;
      write_data_next++;
    end
    if (m_axi_bvalid && m_axi_bready && write_by_id[m_axi_bid].size() > 0) begin
      index = write_by_id[m_axi_bid].pop_front();
      write_seen[index].response = write_edges;
      write_open--;
      if (in_completion_ring(write_seen[index].addr)) write_cq_open--;
    end

    // deciding beat
    if (m_axi_arvalid && m_axi_arready) write_read_start[m_axi_arid].push_back(m_axi_araddr & ~64'hF);
    if (m_axi_rvalid && m_axi_rready && write_read_start[m_axi_rid].size() > 0) begin
      beat = write_read_start[m_axi_rid][0] + 64'(write_read_beat[m_axi_rid] * BEAT_BYTES);
      if (beat == probe_beat && probe_arrival < 0) probe_arrival = write_edges;
      write_read_beat[m_axi_rid]++;
      if (m_axi_rlast) begin
        void'(write_read_start[m_axi_rid].pop_front());
        write_read_beat[m_axi_rid] = 0;
      end
    end
  end
  if (waiting) write_waits++;
  write_waits_at[14'(write_edges % WRITE_WAIT_DEPTH)] = write_waits;
end

// Cleared only with the write port quiet, so that the data order still holds
function automatic void write_watch_clear(logic [63:0] beat);
  write_seen.delete();
  write_data_next = 0;
  probe_beat = beat;
  probe_arrival = -1;
endfunction

// Bursts of one job's result, or of the completion entry that holds a tag and ring index
function automatic void bursts_of(job_case_t job, bit completion, int unsigned ring_index,
                                  output int first, output int last);
  first = -1;
  last  = -1;
  foreach (write_seen[i]) begin
    logic [63:0] addr = write_seen[i].addr;
    bit mine;
    if (completion) begin
      mine = in_completion_ring(addr) && 32'(mem_peek(addr)) == job.tag
          && 32'(mem_peek(addr + 64'd4)) == ring_index;
    end else begin
      mine = addr >= (job.out_addr & ~64'hF) && addr < job.out_addr + 64'(result_bytes(job.opcode));
    end
    if (mine) begin
      if (first < 0) first = i;
      last = i;
    end
  end
endfunction

// FIGURES
typedef struct {
  longint      worst;  // interval less the wait for the port
  longint      worst_raw;
  int unsigned placements;
  int unsigned shared;  // the probe's interval met the other write
} write_figure_t;

write_figure_t write_by_probe[string];
write_figure_t write_by_phase[string];
string         write_phases[$];
int unsigned   write_placements = 0;
int unsigned   write_unmeasured = 0;
int unsigned   write_stalled = 0;  // placements whose next beat waited on the stall

function automatic void write_figure_add(ref write_figure_t figures[string], input string key,
                                         longint net, longint raw, bit shared);
  if (!figures.exists(key)) figures[key] = '{worst: 0, worst_raw: 0, placements: 0, shared: 0};
  if (net > figures[key].worst) figures[key].worst = net;
  if (raw > figures[key].worst_raw) figures[key].worst_raw = raw;
  figures[key].placements++;
  if (shared) figures[key].shared++;
endfunction

// Checks and figures of one placement once both jobs have completed
function automatic void write_measure(string what, job_case_t probe, job_case_t other,
                                      int unsigned probe_ring, int unsigned other_ring, bit held,
                                      bit to_completion);
  int     probe_first, probe_last, first, last;
  bit     across;
  longint completion_offer;
  longint raw;
  longint waited;
  longint net;
  string  phase;
  bit     shared;

  write_placements++;
  bursts_of(probe, 1, probe_ring, probe_first, probe_last);
  bursts_of(other, to_completion, other_ring, first, last);
  if (probe_arrival < 0 || probe_first < 0 || first < 0
      || expected[probe.tag].completed_status != probe.status) begin
    write_unmeasured++;
    check(0, $sformatf("%s: not measured (deciding beat %s, completion %s, other write %s)", what,
                       probe_arrival < 0 ? "not read" : "read",
                       probe_first < 0 ? "not found" : status_name(expected[probe.tag].completed_status),
                       first < 0 ? "not found" : "found"));
    return;
  end
  completion_offer = write_seen[probe_first].offer;
  raw = completion_offer - probe_arrival;
  check(raw > 0, $sformatf("%s: completion offered %0d cycles after the deciding beat", what, raw));
  waited = raw > 0 && raw < WRITE_WAIT_DEPTH ?
      write_waits_at[14'((completion_offer - 1) % WRITE_WAIT_DEPTH)]
      - write_waits_at[14'(probe_arrival % WRITE_WAIT_DEPTH)] : 0;
  net = raw - waited;

  // Where the deciding beat fell on the other write
  if (probe_arrival < write_seen[first].offer) phase = "before AWVALID";
  else if (probe_arrival <= write_seen[last].last_data) phase = "during the data beats";
  else if (probe_arrival < write_seen[last].response) begin
    phase = held ? "response held" : "response pending";
  end else phase = "after the response";
  if (to_completion) phase = {phase, " of a completion"};
  else if (last > first) phase = {phase, " of a split result"};
  else phase = {phase, " of a result"};
  shared = probe_arrival <= write_seen[last].response && completion_offer >= write_seen[first].offer;
  across = last > first && probe_arrival < write_seen[last].offer
      && completion_offer >= write_seen[last].offer;

  $display("  deciding beat %0d cycles from the other write's AWVALID (%s): completion offered after %0d cycles, %0d of them waiting for the port, %0d counted%s",
           probe_arrival - write_seen[first].offer, phase, raw, waited, net,
           across ? ", across the 4 KiB split" : "");
  check(net <= WRITE_REJECT_TARGET, $sformatf(
        "%s: %0d cycles from the deciding byte's beat to the completion's AWVALID, %0d of them waiting for the port, target %0d",
        what, raw, waited, WRITE_REJECT_TARGET));
  if (!write_by_phase.exists(phase)) write_phases.push_back(phase);
  write_figure_add(write_by_phase, phase, net, raw, shared);
  write_figure_add(write_by_probe, probe.name, net, raw, shared);
endfunction

// First AWVALID of a burst in the window since the doorbell
task automatic wait_offer(logic [63:0] lo, logic [63:0] hi, longint doorbell_at, longint limit,
                          output longint offered);
  offered = -1;
  while (offered < 0 && cycle - doorbell_at < limit) begin
    @(negedge clk);
    foreach (write_seen[i]) begin
      if (offered < 0 && write_seen[i].addr >= (lo & ~64'hF) && write_seen[i].addr < hi) begin
        offered = write_seen[i].offer;
      end
    end
  end
endtask

task automatic release_writes_at(longint at);
  while (cycle < at) @(negedge clk);
  write_hold = 0;
endtask

// ONE PLACEMENT
// Anchor of each pairing: the other write's first AWVALID from the doorbell, and the cycles from
// letting the held burst go to the deciding beat's arrival
longint write_anchor[string];
longint write_reach[string];

task automatic write_placement(write_place_t place, bit live);
  job_case_t    probe = cases[find_case(write_probes[place.probe])];
  job_case_t    other = cases[find_case(other_name(place.other))];
  string        pair = {other.name, " and ", probe.name};
  bit           to_completion = place.other == OTHER_COMPLETION;
  logic [63:0]  entry;
  logic [63:0]  lo;
  logic [63:0]  hi;
  int unsigned  probe_ring;
  int unsigned  other_ring;
  longint       start = cycle;
  longint       other_limit;
  longint       doorbell_at;
  longint       release_at;
  longint       offered = -1;
  int           first, last;
  string        what;

  what = live ? $sformatf("%s, beat let go at the write's AWVALID", pair) :
      $sformatf("%s, beat %0d cycles from the write's AWVALID%s", pair, place.offset,
                place.held ? ", response held" : "");
  step(what);
  other_limit = to_completion ? WATCHDOG_MULTIPLE * ADMIT_CYCLES : job_limit(other.name);
  test_watchdog(WRITE_PROBE_LIMIT + other_limit + WRITE_HOLD_CYCLES + 2 * WRITE_SETTLE_CYCLES, what);
  write_watch_clear(probe.offending & ~64'hF);

  // Probe, held at its deciding beat
  hold_reads(probe.offending & ~64'hF, BEAT_BYTES);
  probe_ring = sq_tail;
  submit(find_case(probe.name));
  while (read_hold_ar < 0 && cycle - start < WRITE_PROBE_LIMIT) @(negedge clk);
  check(read_hold_ar >= 0, $sformatf("%s: the deciding beat was not asked for in %0d cycles", what,
                                     WRITE_PROBE_LIMIT));

  // Other job at a set cycle, its write response held if asked
  entry = CQ_BASE + 64'(cq_next * CPL_BYTES);
  if (to_completion) begin
    lo = entry;
    hi = entry + 64'(CPL_BYTES);
  end else begin
    lo = other.out_addr;
    hi = other.out_addr + 64'(result_bytes(other.opcode));
  end
  if (place.held) hold_writes(lo, 32'(hi - lo));
  other_ring = sq_tail;
  post(find_case(other.name));
  doorbell_at = cycle + 4;
  host.write_at(REG_SQ_TAIL, sq_tail, doorbell_at);

  // Deciding beat let go, on the write's AWVALID as seen or, ahead of it, at the cycle of the
  // first run
  if (live || place.held || longint'(place.offset) > write_reach[pair]) begin
    wait_offer(lo, hi, doorbell_at, other_limit, offered);
    check(offered >= 0, $sformatf("%s: the other write was never offered", what));
  end
  if (live) begin
    write_anchor[pair] = offered - doorbell_at;
    release_at = cycle + 1;
  end else begin
    if (offered >= 0) release_at = offered + longint'(place.offset) - write_reach[pair];
    else release_at = doorbell_at + write_anchor[pair] + longint'(place.offset) - write_reach[pair];
    if (place.held) begin
      fork
        release_writes_at(offered + WRITE_HOLD_CYCLES);
      join_none
    end
    if (offered < 0) @(negedge clk);
    while (cycle < release_at - 1) @(negedge clk);
    check(cycle == release_at - 1, $sformatf("%s: the beat was due at cycle %0d and went at %0d",
                                             what, release_at, cycle + 1));
  end

  // The beat after the deciding byte is held only once the other job has read what it needs,
  // because the memory returns one read burst at a time
  if (!to_completion || offered >= 0) stall_after(probe.offending, WRITE_STALL_CYCLES);
  stall_held = 0;
  read_hold  = 0;

  // Both completions, the held beat and the write responses
  wait_all(other_limit + WRITE_HOLD_CYCLES + WRITE_SETTLE_CYCLES);
  start = cycle;
  while ((mem.reads_outstanding > 0 || write_open > 0 || write_hold) && cycle - start < WRITE_SETTLE_CYCLES) begin
    @(negedge clk);
  end
  check(mem.reads_outstanding == 0 && write_open == 0, $sformatf(
        "%s: %0d reads and %0d writes still open", what, mem.reads_outstanding, write_open));
  if (live) write_reach[pair] = probe_arrival - release_at;
  if (stall_held) write_stalled++;

  // A beat let go ahead of the write lands within a few cycles of the offset, because the hashes
  // repeat their timing only to within a few cycles. The offset is measured, not assumed.
  bursts_of(other, to_completion, other_ring, first, last);
  if (!live && offered < 0 && first >= 0 && write_seen[first].offer - doorbell_at != write_anchor[pair]) begin
    $display("  the other write came %0d cycles after the doorbell, %0d in the first run",
             write_seen[first].offer - doorbell_at, write_anchor[pair]);
  end
  write_measure(what, probe, other, probe_ring, other_ring, place.held, to_completion);
endtask

// SWEEP
// The first run of each pairing, then the offsets, each with every probe or with the next one in
// turn
task automatic write_sweep(other_write_e other, int unsigned probes[$], int offsets[$], int held[$],
                           bit every_probe);
  int unsigned next = 0;
  foreach (probes[p]) write_placement('{other: other, probe: probes[p], offset: 0, held: 0}, 1);
  foreach (offsets[k]) begin
    foreach (probes[p]) begin
      if (every_probe || p == next) begin
        write_placement('{other: other, probe: probes[p], offset: offsets[k], held: 0}, 0);
      end
    end
    next = (next + 1) % probes.size();
  end
  foreach (held[k]) begin
    foreach (probes[p]) begin
      if (every_probe || p == next) begin
        write_placement('{other: other, probe: probes[p], offset: held[k], held: 1}, 0);
      end
    end
    next = (next + 1) % probes.size();
  end
endtask

task automatic test_stall_write();
  int unsigned every[$];

  load_cases("dv/tests/cases/top_stall_write.cases", RESP_SLVERR);
  ready_mode = READY_ALWAYS;
  bring_up();
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);

  foreach (write_probes[p]) every.push_back(p);
  write_sweep(OTHER_COMPLETION, every, write_offsets_cpl, write_held_cpl, 1);
  write_sweep(OTHER_HASH_G1, write_result_probes, write_offsets_g1, write_held_g1, 0);
  write_sweep(OTHER_HASH_G2, write_result_probes, write_offsets_g2, write_held_g2, 0);
  run_limit = 0;

  foreach (write_probes[p]) begin
    write_figure_t f;
    if (!write_by_probe.exists(write_probes[p])) continue;
    f = write_by_probe[write_probes[p]];
    $display("figure: %s, worst %0d cycles (%0d before the wait for the port) of %0d placements, %0d meeting the other write (target %0d)",
             write_probes[p], f.worst, f.worst_raw, f.placements, f.shared, WRITE_REJECT_TARGET);
  end
  foreach (write_phases[k]) begin
    write_figure_t f = write_by_phase[write_phases[k]];
    $display("figure: deciding beat %s, worst %0d cycles (%0d before the wait for the port) of %0d placements",
             write_phases[k], f.worst, f.worst_raw, f.placements);
  end
  $display("figure: %0d placements, %0d not measured, %0d with the beat after the deciding byte held for %0d cycles",
           write_placements, write_unmeasured, write_stalled, WRITE_STALL_CYCLES);
  check(write_placements >= 40, $sformatf("%0d placements, at least 40 expected", write_placements));
  expect_no_error("probes against writes of other jobs");
  batch_checker_finish("probes against writes of other jobs");
endtask

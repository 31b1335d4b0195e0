// DRAIN AT EACH KIND OF MEMORY REQUEST
// The first run of a placement finds the cycle of its burst after the doorbell, and the later runs
// land DRAIN at offsets from it. This relies on the timing repeating after each reset, which holds
// with the memory always ready, and each run checks that the burst came at the same cycle.
typedef enum int unsigned {
  AT_SLOT,
  AT_MESSAGE,
  AT_KEY,  // key of CHECK_G1, key table, pair or batch records
  AT_SIGNATURE,
  AT_RESULT,  // first burst of the result
  AT_RESULT_UPPER,  // burst of a split result from its 4 KiB boundary
  AT_COMPLETION
} port_target_e;

typedef enum int unsigned {
  SWEEP_NEAR,  // the offsets of DRAIN_NEAR in make test
  SWEEP_ONE,  // DRAIN_ONE in make test, the job runs long
  SWEEP_LIVE,  // the first run alone in make test
  SWEEP_WIDE  // outside make test only
} sweep_e;

typedef struct {
  string        job;
  port_target_e target;
  int unsigned  reading;  // which burst that starts where the first one did
  bit           held;  // the memory holds the burst's response past DRAIN
  sweep_e       sweep;
} placement_t;

localparam int DRAIN_LIVE = 2;
localparam int DRAIN_NEAR[5] = '{-3, -2, -1, 0, 1};
localparam int DRAIN_ONE = -1;
localparam int DRAIN_ONE_HELD = 1;  // the burst must be out for its response to be held
localparam int DRAIN_WIDE[8] = '{-12, -4, -3, -2, -1, 0, 1, 6};

// Responses are held this long after the CTRL write, and must keep BUS_IDLE clear meanwhile
localparam longint DRAIN_HOLD_CYCLES = 60;
localparam longint DRAIN_SETUP_CYCLES = 20_000;  // set-up, reset and the job after it
localparam int unsigned DRAIN_DST_SLOT = 1;  // the only slot that the jobs use
localparam longint DOORBELL_TO_CTRL = 3;

// Placements of each build, skipped where the case file lacks the job. The builds without G1 or
// pairing are compiled without optimization, so their placements that wait for a hash or a key
// check run in the wide sweep alone.
placement_t drain_placements[$] = '{
    '{job: "port_check_g2", target: AT_SLOT, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_check_g2", target: AT_SLOT, reading: 1, held: 1, sweep: SWEEP_NEAR},
    '{job: "port_check_g2", target: AT_COMPLETION, reading: 1, held: 1, sweep: SWEEP_NEAR},
    '{job: "port_hash_g2", target: AT_MESSAGE, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_hash_g2_long", target: AT_MESSAGE, reading: 1, held: 1, sweep: SWEEP_NEAR},
    '{job: "port_hash_g1", target: AT_MESSAGE, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_check_g1", target: AT_KEY, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_fast", target: AT_SIGNATURE, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_fast", target: AT_KEY, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_agg", target: AT_KEY, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_batch", target: AT_KEY, reading: 1, held: 0, sweep: SWEEP_NEAR},
    '{job: "port_agg", target: AT_KEY, reading: 2, held: 1, sweep: SWEEP_LIVE},
    '{job: "port_hash_g2_split", target: AT_RESULT, reading: 1, held: 1, sweep: SWEEP_LIVE},
    '{job: "port_hash_g1", target: AT_RESULT, reading: 1, held: 0, sweep: SWEEP_ONE},
    '{job: "port_hash_g1_split", target: AT_RESULT, reading: 1, held: 1, sweep: SWEEP_LIVE},
    '{job: "port_fast", target: AT_SIGNATURE, reading: 2, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_fast", target: AT_KEY, reading: 2, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_agg", target: AT_KEY, reading: 2, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_agg", target: AT_KEY, reading: 3, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_batch", target: AT_KEY, reading: 2, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_batch", target: AT_KEY, reading: 3, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_hash_g2", target: AT_RESULT, reading: 1, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_hash_g2", target: AT_RESULT, reading: 1, held: 1, sweep: SWEEP_WIDE},
    '{job: "port_hash_g2_split", target: AT_RESULT_UPPER, reading: 1, held: 0, sweep: SWEEP_WIDE},
    '{job: "port_hash_g1", target: AT_RESULT, reading: 1, held: 1, sweep: SWEEP_WIDE},
    '{job: "port_hash_g1_split", target: AT_RESULT_UPPER, reading: 1, held: 0, sweep: SWEEP_WIDE}
};

// BUS_IDLE WATCH
// Each STATUS read is judged by the bursts open from BUS_IDLE_BOUND cycles before its address
// handshake up to its data. BUS_IDLE may read 1 only if no burst was open at some edge of that
// span, and 0 only if a burst was offered, open or answered at some edge of it. The block clears
// BUS_IDLE as it offers an address, which the memory may take cycles later, so an offer counts.
// The span allows for register stages, so the watch holds in any traffic, DRAIN or not.
bit          idle_watch = 0;
int unsigned idle_watch_reads = 0;
int unsigned idle_watch_open = 0;
longint      idle_watch_edges = 0;
longint      idle_watch_quiet = -1;  // last edge after which no burst was open
longint      idle_watch_busy = -1;  // last edge with a burst open before or after it
longint      idle_watch_ar = -1;  // address handshake of the STATUS read in flight

always @(posedge clk) begin
  int unsigned open_before;
  idle_watch_edges++;
  if (!rst_n) begin
    idle_watch_open = 0;
    idle_watch_ar   = -1;
  end else begin
    open_before = idle_watch_open;
    if (m_axi_arvalid && m_axi_arready) idle_watch_open++;
    if (m_axi_awvalid && m_axi_awready) idle_watch_open++;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) idle_watch_open--;
    if (m_axi_bvalid && m_axi_bready) idle_watch_open--;
    if (idle_watch_open == 0) idle_watch_quiet = idle_watch_edges;
    if (open_before > 0 || idle_watch_open > 0 || m_axi_arvalid || m_axi_awvalid) begin
      idle_watch_busy = idle_watch_edges;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      idle_watch_ar = s_axil_araddr == REG_STATUS ? idle_watch_edges : -1;
    end
    if (s_axil_rvalid && s_axil_rready && idle_watch_ar >= 0) begin
      if (idle_watch) begin
        idle_watch_reads++;
        if (s_axil_rdata[STATUS_BUS_IDLE]) begin
          check(idle_watch_quiet >= idle_watch_ar - BUS_IDLE_BOUND, $sformatf(
                "STATUS reads %h with bursts open at every edge from %0d cycles before its address",
                s_axil_rdata, BUS_IDLE_BOUND));
        end else begin
          check(idle_watch_busy >= idle_watch_ar - BUS_IDLE_BOUND, $sformatf(
                "STATUS reads %h with no burst open or answered for %0d cycles before its data",
                s_axil_rdata, idle_watch_edges - idle_watch_busy));
        end
      end
      idle_watch_ar = -1;
    end
  end
end

function automatic bit is_result(port_target_e target);
  return target inside {AT_RESULT, AT_RESULT_UPPER};
endfunction

function automatic int case_named(string name);
  foreach (cases[i]) if (cases[i].name == name) return i;
  return -1;
endfunction

// Bytes of the chosen burst's transfer. The ring slot and the completion entry are those that
// the next post and the next completion take.
function automatic void target_window(placement_t place, job_case_t job, output logic [63:0] lo,
                                      output logic [63:0] hi, output bit is_write);
  int unsigned key_bytes = job.desc[23:16] == 8'd1 ? 96 : 48;
  logic [63:0] boundary = (job.out_addr | 64'hFFF) + 64'd1;
  is_write = place.target inside {AT_RESULT, AT_RESULT_UPPER, AT_COMPLETION};
  case (place.target)
    AT_SLOT: begin
      lo = SQ_BASE + 64'(sq_tail * DESC_BYTES);
      hi = lo + 64'(DESC_BYTES);
    end
    AT_MESSAGE: begin
      lo = job.msg_addr;
      hi = lo + 64'(job.msg_len > 0 ? job.msg_len : 1);
    end
    AT_KEY: begin
      lo = job.key_addr;
      case (job.opcode)
        OPC_CHECK_G1:    hi = lo + 64'(key_bytes);
        OPC_VERIFY_FAST: hi = lo + 64'(key_bytes * job.count);
        default:         hi = lo + 64'(BATCH_RECORD_BYTES * job.count);
      endcase
    end
    AT_SIGNATURE: begin
      lo = job.sig_addr;
      hi = lo + 64'd96;
    end
    AT_RESULT: begin
      lo = job.out_addr;
      hi = lo + 64'(result_bytes(job.opcode));
      if (hi > boundary) hi = boundary;
    end
    AT_RESULT_UPPER: begin
      lo = boundary;
      hi = job.out_addr + 64'(result_bytes(job.opcode));
    end
    default: begin
      lo = CQ_BASE + 64'(cq_next * CPL_BYTES);
      hi = lo + 64'(CPL_BYTES);
    end
  endcase
endfunction

// Offer of the given reading, at or after a cycle, or -1. The first reading is the first AR or
// AW of a burst that touches the window, and a later one starts at the same address.
function automatic longint offer_in(logic [63:0] lo, logic [63:0] hi, bit is_write,
                                    longint after, int unsigned reading);
  logic [63:0] first = '0;
  int unsigned seen = 0;
  foreach (port_offer_log[i]) begin
    if (port_offer_log[i].is_write == is_write && port_offer_log[i].cycle >= after
        && port_offer_log[i].addr < hi && port_offer_log[i].addr >= (lo & ~64'hF)) begin
      if (seen == 0) first = port_offer_log[i].addr;
      if (port_offer_log[i].addr == first) seen++;
      if (seen == reading) return port_offer_log[i].cycle;
    end
  end
  return -1;
endfunction

// Constants, DST and DRBG of the jobs, on a block fresh from reset with its rings set up
typedef struct {
  bit g2_part;
  bit g1_part;
  bit dst;
  bit seeded;
} setup_needs_t;

function automatic void add_needs(job_case_t job, inout setup_needs_t needs);
  if (job.opcode inside {OPC_HASH_G2, OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH}) begin
    needs.g2_part = 1;
  end
  if (job.opcode == OPC_HASH_G1) needs.g1_part = 1;
  if (job.opcode != OPC_CHECK_G1 && job.opcode != OPC_CHECK_G2) needs.dst = 1;
  if (job.opcode == OPC_VERIFY_BATCH) needs.seeded = 1;
endfunction

task automatic drain_setup(setup_needs_t needs);
  if (needs.g2_part) load_consts("dv/tests/cases/loaded_consts.hex", 64, 99);
  if (needs.g1_part) load_consts("dv/tests/cases/loaded_consts.hex", 128, 184);
  lock_consts();
  if (needs.dst) load_dst(DRAIN_DST_SLOT, dst_length[DRAIN_DST_SLOT]);
  if (needs.seeded) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
endtask

task automatic hold_window(logic [63:0] lo, logic [63:0] hi, bit is_write);
  if (is_write) hold_writes(lo, 32'(hi - lo));
  else hold_reads(lo, 32'(hi - lo));
endtask

// A later reading is held from the cycle before its offer, so that the earlier ones run
task automatic hold_window_at(longint at, logic [63:0] lo, logic [63:0] hi, bit is_write);
  while (cycle < at) @(negedge clk);
  hold_window(lo, hi, is_write);
endtask

task automatic release_holds_at(longint at);
  while (cycle < at) @(negedge clk);
  read_hold  = 0;
  write_hold = 0;
endtask

// One run of a placement. With live set the CTRL write follows the burst's offer, and anchor
// returns the offer's cycle counted from the doorbell; otherwise the write is taken at anchor
// plus offset. The live run of a later reading is not held, because its hold would stop the
// readings before it.
task automatic drain_point(placement_t place, bit live, int offset, inout longint anchor);
  job_case_t   job = cases[find_case(place.job)];
  logic [63:0] lo;
  logic [63:0] hi;
  bit          is_write;
  longint      doorbell_at;
  longint      drain_at;
  longint      response;
  longint      offered;
  longint      released = -1;
  logic [31:0] status;
  int unsigned clear_while_open;
  string       where;
  string       what;
  setup_needs_t needs = '{default: 0};

  // The host port takes the CTRL write three cycles after the doorbell at the earliest
  if (!live && anchor + longint'(offset) < DOORBELL_TO_CTRL) begin
    $display("  %s: DRAIN %0d cycles from the offer falls within the doorbell write, not run",
             job.name, offset);
    return;
  end
  add_needs(job, needs);
  drain_setup(needs);
  target_window(place, job, lo, hi, is_write);
  // Literal operands of ?: are padded to one width, so the words are assigned apart
  if (is_write) where = $sformatf("%s, write burst at %h", job.name, lo);
  else where = $sformatf("%s, read burst at %h", job.name, lo);
  if (place.reading > 1) where = $sformatf("%s, reading %0d", where, place.reading);
  if (place.held) where = {where, " with its response held"};
  what = live ? $sformatf("%s: DRAIN after the offer", where) :
      $sformatf("%s: DRAIN %0d cycles from the offer", where, offset);
  step(what);
  test_watchdog(job_limit(job.name) + DRAIN_SETUP_CYCLES, what);
  port_offer_log.delete();
  port_offers.delete();
  if (place.held && place.reading == 1) hold_window(lo, hi, is_write);

  // doorbell, then CTRL
  post(find_case(job.name));
  doorbell_at = cycle + 4;
  host.write_at(REG_SQ_TAIL, sq_tail, doorbell_at);
  check(lite_aw_cycle == doorbell_at && lite_w_cycle == doorbell_at, $sformatf(
        "%s: doorbell taken at cycles %0d and %0d, offered for %0d", what, lite_aw_cycle,
        lite_w_cycle, doorbell_at));
  if (live) begin
    @(negedge clk);
    while (offer_in(lo, hi, is_write, doorbell_at, place.reading) < 0
           && cycle - doorbell_at < job_limit(job.name)) begin
      @(negedge clk);
    end
    offered = offer_in(lo, hi, is_write, doorbell_at, place.reading);
    check(offered >= 0, $sformatf("%s: the burst was never offered", what));
    anchor   = offered - doorbell_at;
    drain_at = cycle + longint'(DRAIN_LIVE);
  end else begin
    drain_at = doorbell_at + anchor + longint'(offset);
  end
  if (place.held && place.reading > 1 && !live) begin
    fork
      hold_window_at(doorbell_at + anchor - 1, lo, hi, is_write);
    join_none
  end
  if (place.held) begin
    fork
      release_holds_at(drain_at + DRAIN_HOLD_CYCLES);
    join_none
  end
  host.write_at(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_DRAIN), drain_at);
  @(negedge clk);
  response = lite_b_cycle;
  check(lite_aw_cycle == drain_at && lite_w_cycle == drain_at, $sformatf(
        "%s: CTRL taken at cycles %0d and %0d, offered for %0d", what, lite_aw_cycle, lite_w_cycle,
        drain_at));

  // BUS_IDLE, and the burst's response held until the release
  wait_bus_idle(what, status, clear_while_open);
  offered = offer_in(lo, hi, is_write, doorbell_at, place.reading);
  if (place.held) begin
    while (cycle < drain_at + DRAIN_HOLD_CYCLES) @(negedge clk);
    released = drain_at + DRAIN_HOLD_CYCLES;
    if (offered >= 0 && offered < drain_at && (place.reading == 1 || !live)) begin
      check(clear_while_open > 0 && lite_ar_cycle > released, $sformatf(
            "%s: %0d STATUS reads with the response held, BUS_IDLE first read at %0d, released at %0d",
            what, clear_while_open, lite_ar_cycle, released));
    end
  end
  if (!live && offered >= 0) begin
    check(offered == doorbell_at + anchor, $sformatf(
          "%s: the burst came %0d cycles after the doorbell, %0d in the first run", what,
          offered - doorbell_at, anchor));
  end
  $display("  burst %s, BUS_IDLE %s", offered < 0 ? "not offered" :
           $sformatf("offered %0d cycles from the CTRL write", offered - drain_at),
           status[STATUS_BUS_IDLE] ? $sformatf("%0d cycles after the last response",
           lite_ar_cycle - port_last_response) : "never read");

  drain_and_reset(what, response);
  ring_setup();
  after_reset_job(what);
endtask

task automatic drain_placement(placement_t place, bit wide);
  longint anchor = 0;
  drain_point(place, 1, 0, anchor);
  if (wide) begin
    foreach (DRAIN_WIDE[k]) drain_point(place, 0, DRAIN_WIDE[k], anchor);
  end else if (place.sweep == SWEEP_NEAR) begin
    foreach (DRAIN_NEAR[k]) drain_point(place, 0, DRAIN_NEAR[k], anchor);
  end else if (place.sweep == SWEEP_ONE) begin
    drain_point(place, 0, place.held ? DRAIN_ONE_HELD : DRAIN_ONE, anchor);
  end
endtask

// DRAIN AFTER MIXED TRAFFIC
// Every job of the build runs at once with the memory ready at random, so that address handshakes
// and last responses meet in one cycle. STATUS is read without a break, and DRAIN lands once.
localparam longint DRAIN_TRAFFIC_CYCLES = 8_000;

task automatic drain_traffic();
  logic [31:0] status;
  longint      start;
  longint      response;
  string       what = "DRAIN after mixed traffic";
  setup_needs_t needs = '{default: 0};

  step(what);
  test_watchdog(DRAIN_TRAFFIC_CYCLES + 4 * DRAIN_SETUP_CYCLES, what);
  foreach (cases[i]) add_needs(cases[i], needs);
  drain_setup(needs);
  ready_mode = READY_RANDOM;
  port_offers.delete();
  foreach (cases[i]) if (cases[i].name != "after_reset_bad_flags") post(unsigned'(i));
  doorbell();
  start = cycle;
  while (cycle - start < DRAIN_TRAFFIC_CYCLES) host.read(REG_STATUS, status);
  host.write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_DRAIN));
  @(negedge clk);
  response = lite_b_cycle;
  start = cycle;
  do host.read(REG_STATUS, status);
  while (!status[STATUS_BUS_IDLE] && cycle - start < DRAIN_POLL_CYCLES);
  check(status[STATUS_BUS_IDLE], $sformatf("%s: BUS_IDLE clear %0d cycles after DRAIN", what,
                                           cycle - start));
  $display("  %0d reads and %0d writes offered, %0d STATUS reads judged", port_reads_total(),
           port_writes_total(), idle_watch_reads);
  drain_and_reset(what, response);
  ready_mode = READY_ALWAYS;
  ring_setup();
  after_reset_job(what);
endtask

function automatic int unsigned port_reads_total();
  int unsigned total = 0;
  foreach (port_offer_log[i]) if (!port_offer_log[i].is_write) total++;
  return total;
endfunction

function automatic int unsigned port_writes_total();
  return unsigned'(port_offer_log.size()) - port_reads_total();
endfunction

task automatic test_drain_ports();
  string path = "dv/tests/cases/top_drain_ports.cases";
  bit    wide = $test$plusargs("drain_wide");
  int    writes = -1;  // +drain_writes=0 or 1 runs the read or the write placements alone
  void'($value$plusargs("drain_writes=%d", writes));
  if (!has_pairing) path = "dv/tests/cases/top_drain_ports_no_pairing.cases";
  else if (!has_g1) path = "dv/tests/cases/top_drain_ports_no_g1.cases";
  load_cases(path, RESP_SLVERR);
  idle_watch = 1;
  ring_setup();
  port_offer_log.delete();
  if (writes < 0) drain_traffic();
  foreach (drain_placements[i]) begin
    if (case_named(drain_placements[i].job) < 0) continue;
    if (drain_placements[i].sweep == SWEEP_WIDE && !wide) continue;
    if (!wide && !(has_g1 && has_pairing) && drain_placements[i].sweep != SWEEP_NEAR) continue;
    if (writes >= 0 && (is_result(drain_placements[i].target)
                        || drain_placements[i].target == AT_COMPLETION) != (writes == 1)) begin
      continue;
    end
    drain_placement(drain_placements[i], wide);
  end
  run_limit = 0;
  check(idle_watch_reads > 0, "STATUS reads judged by the BUS_IDLE watch");
  $display("%0d STATUS reads judged by the BUS_IDLE watch", idle_watch_reads);
endtask

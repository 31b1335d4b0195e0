// PORT MONITOR
// Bursts issued on the memory port and not yet answered, and the cycles of the handshakes that the
// tests below place. Every stamp is taken in this block from its own edge count, which equals the
// cycle counter as the test processes read it at a falling edge. A host task returns in the edge
// of its last handshake, which this block may not have seen yet, so the tests read the stamps at
// the next falling edge.
typedef struct {
  logic [63:0] addr;
  longint      cycle;
} read_end_t;

typedef struct {
  logic [63:0] addr;
  longint      cycle;
  bit          is_write;
} port_offer_t;

/* verilator lint_off PROCASSINIT */
longint      port_edges = 0;
int unsigned port_reads_open = 0;
int unsigned port_writes_open = 0;
longint      port_last_response = 0;  // last R beat with RLAST or B response
logic [63:0] port_read_addr[16][$];
read_end_t   port_read_ends[$];
read_end_t   port_read_starts[$];  // first beat of each read burst
read_end_t   port_write_starts[$];  // address handshake of each write burst
bit          port_read_begun[16];
bit          port_ar_waiting = 0;
bit          port_aw_waiting = 0;
longint      port_offers[$];  // cycles at which a new AR or AW was offered
port_offer_t port_offer_log[$];  // the same offers with their addresses
longint      lite_aw_cycle = -1;
longint      lite_w_cycle = -1;
longint      lite_b_cycle = -1;
longint      lite_ar_cycle = -1;
int unsigned lite_ar_open = 0;  // bursts open when the last register read address was taken
int unsigned lite_r_open = 0;  // bursts open when the last register read data was taken
bit          drain_watch = 0;
int unsigned drain_requests = 0;  // AR or AW offered while drain_watch is set
/* verilator lint_on PROCASSINIT */

always @(posedge clk) begin
  port_edges++;
  if (rst_n) begin
    if ((m_axi_arvalid && !port_ar_waiting) || (m_axi_awvalid && !port_aw_waiting)) begin
      port_offers.push_back(port_edges);
      if (drain_watch) drain_requests++;
    end
    if (m_axi_arvalid && !port_ar_waiting) begin
      port_offer_log.push_back('{addr: m_axi_araddr, cycle: port_edges, is_write: 0});
    end
    if (m_axi_awvalid && !port_aw_waiting) begin
      port_offer_log.push_back('{addr: m_axi_awaddr, cycle: port_edges, is_write: 1});
    end
    port_ar_waiting = m_axi_arvalid && !m_axi_arready;
    port_aw_waiting = m_axi_awvalid && !m_axi_awready;
    if (m_axi_arvalid && m_axi_arready) begin
      port_reads_open++;
      port_read_addr[m_axi_arid].push_back(m_axi_araddr);
    end
    if (m_axi_awvalid && m_axi_awready) begin
      port_writes_open++;
      port_write_starts.push_back('{addr: m_axi_awaddr, cycle: port_edges});
    end
    if (m_axi_rvalid && m_axi_rready && !port_read_begun[m_axi_rid]) begin
      port_read_starts.push_back('{addr: port_read_addr[m_axi_rid][0], cycle: port_edges});
      port_read_begun[m_axi_rid] = 1;
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
      port_read_begun[m_axi_rid] = 0;
      port_reads_open--;
      port_read_ends.push_back('{addr: port_read_addr[m_axi_rid].pop_front(), cycle: port_edges});
      port_last_response = port_edges;
    end
    if (m_axi_bvalid && m_axi_bready) begin
      port_writes_open--;
      port_last_response = port_edges;
    end
  end
  if (s_axil_awvalid && s_axil_awready) lite_aw_cycle = port_edges;
  if (s_axil_wvalid && s_axil_wready) lite_w_cycle = port_edges;
  if (s_axil_bvalid && s_axil_bready) lite_b_cycle = port_edges;
  if (s_axil_arvalid && s_axil_arready) begin
    lite_ar_cycle = port_edges;
    lite_ar_open  = port_reads_open + port_writes_open;
  end
  if (s_axil_rvalid && s_axil_rready) lite_r_open = port_reads_open + port_writes_open;
end

// Last beat of the read burst that starts at addr, or -1
function automatic longint read_end_of(logic [63:0] addr);
  foreach (port_read_ends[i]) if (port_read_ends[i].addr == addr) return port_read_ends[i].cycle;
  return -1;
endfunction

// First beat of the read burst that starts at addr, or -1
function automatic longint read_start_of(logic [63:0] addr);
  foreach (port_read_starts[i]) begin
    if (port_read_starts[i].addr == addr) return port_read_starts[i].cycle;
  end
  return -1;
endfunction

// Address handshake of the first write burst that starts in [lo, hi), or -1
function automatic longint write_start_in(logic [63:0] lo, logic [63:0] hi);
  foreach (port_write_starts[i]) begin
    if (port_write_starts[i].addr >= lo && port_write_starts[i].addr < hi) begin
      return port_write_starts[i].cycle;
    end
  end
  return -1;
endfunction

function automatic bit any_read(logic [63:0] addr, int unsigned bytes);
  for (logic [63:0] beat = addr & ~64'hF; beat < addr + 64'(bytes); beat += 64'(BEAT_BYTES)) begin
    if (read_cycle_of.exists(beat)) return 1;
  end
  return 0;
endfunction

// The read or write hold is let go at the falling edge before rising edge `at`
task automatic release_hold_at(bit writes, longint at);
  @(negedge clk);
  while (cycle < at - 1) @(negedge clk);
  check(cycle == at - 1, $sformatf("%s hold timed for cycle %0d released at cycle %0d",
                                   writes ? "write" : "read", at, cycle + 1));
  if (writes) write_hold = 0;
  else read_hold = 0;
endtask

// STATUS.BUS_IDLE UNDER DRAIN
// Three CHECK_G2 with the infinity encoding are posted by one doorbell, and CTRL is written with
// ENABLE and DRAIN a swept number of cycles after it, so that DRAIN lands before, during and after
// their completion writes. The host then follows the Reset section: it waits for BUS_IDLE, resets
// the block alone while the memory keeps running, reads STATUS in the first cycle after reset,
// sets the block up again and runs one more job. CHECK_G2 uses neither the constants nor a DST,
// so the set-up between offsets locks the empty table and leaves the DST slots empty.
localparam int unsigned DRAIN_FIRST = 26;
localparam int unsigned DRAIN_LAST = 60;
localparam int unsigned DRAIN_EARLY = 6;  // descriptor reads under way, no job finished
localparam int unsigned DRAIN_LATE = 600;  // every completion written

// The specification gives BUS_IDLE no latency, so a STATUS read whose address is taken this many
// cycles after the last response, with no burst open, must show it. The margin covers register
// stages between the port and STATUS.
localparam longint BUS_IDLE_BOUND = 8;

// Limits on the STATUS poll after DRAIN and on one offset with its set-up
localparam longint DRAIN_POLL_CYCLES = 2_000;
localparam longint DRAIN_OFFSET_CYCLES = 8_000;  // about 1,200, and 3,300 when BUS_IDLE never sets

// Poll STATUS until BUS_IDLE reads 1 or the poll runs out. A read that shows BUS_IDLE with a burst
// open fails, and so does one without it whose address was taken BUS_IDLE_BOUND cycles or more
// after the last response with nothing open. Reads that showed it clear with a burst open are
// counted for the caller.
task automatic wait_bus_idle(string what, output logic [31:0] status,
                             output int unsigned clear_while_open);
  longint      start = cycle;
  longint      quiet_late = -1;  // first read that had to show BUS_IDLE and did not
  logic [31:0] quiet_status;
  clear_while_open = 0;
  do begin
    host.read(REG_STATUS, status);
    @(negedge clk);
    if (status[STATUS_BUS_IDLE]) begin
      check(lite_r_open == 0, $sformatf("%s: BUS_IDLE read with %0d bursts open", what, lite_r_open));
    end else begin
      if (lite_r_open > 0) clear_while_open++;
      if (quiet_late < 0 && lite_ar_open == 0
          && lite_ar_cycle >= port_last_response + BUS_IDLE_BOUND) begin
        quiet_late   = lite_ar_cycle;
        quiet_status = status;
      end
    end
  end while (!status[STATUS_BUS_IDLE] && cycle - start < DRAIN_POLL_CYCLES);
  check(quiet_late < 0, $sformatf(
        "%s: STATUS reads %h %0d cycles after the last burst was answered, and BUS_IDLE is %s",
        what, quiet_status, quiet_late - port_last_response, status[STATUS_BUS_IDLE] ?
        $sformatf("set %0d cycles after it", lite_ar_cycle - port_last_response) :
        $sformatf("still clear %0d cycles after it", cycle - port_last_response)));
  check(port_reads_open == 0 && port_writes_open == 0, $sformatf(
        "%s: %0d reads and %0d writes open after %0d cycles of polling", what, port_reads_open,
        port_writes_open, cycle - start));
endtask

// No request may be offered after the response of the CTRL write that set DRAIN, and the memory
// must hold nothing when the block alone is reset. The host then reads STATUS in the first cycle
// after the reset and finds CTRL cleared.
task automatic drain_and_reset(string what, longint response);
  int unsigned late_offers = 0;
  logic [31:0] status;

  wait_cycles(200);
  foreach (port_offers[i]) begin
    if (port_offers[i] > response) begin
      late_offers++;
      $display("  request offered at cycle %0d, %0d cycles after the response of CTRL",
               port_offers[i], port_offers[i] - response);
    end
  end
  port_offers.delete();
  check(late_offers == 0, $sformatf("%s: %0d requests offered under DRAIN", what, late_offers));
  check(mem.reads_outstanding == 0 && mem.writes_outstanding == 0, $sformatf(
        "%s: the memory holds %0d reads and %0d writes at the reset", what,
        mem.reads_outstanding, mem.writes_outstanding));
  reset_dut(8, 0);

  host.read(REG_STATUS, status);
  check(status == STATUS_RESET, $sformatf(
        "%s: STATUS reads %h in the first cycle after reset", what, status));
  host.expect_reg(REG_CTRL, 32'h0, '1, what);
endtask

task automatic after_reset_job(string what);
  submit_named("after_reset_bad_flags");
  wait_all();
  expect_no_error(what);
endtask

task automatic drain_offset(int unsigned offset);
  longint      doorbell_at;
  longint      drain_at;
  longint      response;
  logic [31:0] status;
  int unsigned completed_before;
  int unsigned clear_while_open;
  string       what = $sformatf("DRAIN %0d cycles after the doorbell", offset);

  step(what);
  test_watchdog(DRAIN_OFFSET_CYCLES, what);
  completed_before = completions_seen;
  for (int unsigned k = 0; k < 3; k++) post(find_case($sformatf("drain_infinity_%0d", k)));
  doorbell_at = cycle + 4;
  host.write_at(REG_SQ_TAIL, sq_tail, doorbell_at);
  check(lite_aw_cycle == doorbell_at && lite_w_cycle == doorbell_at, $sformatf(
        "%s: doorbell taken at cycles %0d and %0d, offered for %0d", what, lite_aw_cycle,
        lite_w_cycle, doorbell_at));
  drain_at = lite_w_cycle + longint'(offset);
  host.write_at(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_DRAIN), drain_at);
  @(negedge clk);
  response = lite_b_cycle;
  check(lite_aw_cycle == drain_at && lite_w_cycle == drain_at, $sformatf(
        "%s: CTRL taken at cycles %0d and %0d, offered for %0d", what, lite_aw_cycle, lite_w_cycle,
        drain_at));

  wait_bus_idle(what, status, clear_while_open);
  $display("  %0d of 3 completions before the reset, BUS_IDLE %s", completions_seen - completed_before,
           status[STATUS_BUS_IDLE] ? $sformatf("%0d cycles after the last response",
           lite_ar_cycle - port_last_response) : "never read");
  drain_and_reset(what, response);
  bring_up(1, 0);
  after_reset_job(what);
endtask

task automatic test_drain_idle();
  load_cases("dv/tests/cases/top_drain_idle.cases", RESP_SLVERR);
  foreach (dst_present[i]) dst_present[i] = 0;
  lock_consts();
  ring_setup();
  for (int unsigned offset = DRAIN_FIRST; offset <= DRAIN_LAST; offset++) drain_offset(offset);
  drain_offset(DRAIN_EARLY);
  drain_offset(DRAIN_LATE);
  run_limit = 0;

  // The constants and DSTs are loaded once, after the last reset
  step("HASH_G2 after the last reset");
  load_cases("dv/tests/cases/top_drain_idle.cases", RESP_SLVERR);
  host.write(REG_CONST_CTRL, 32'h0);
  load_consts("dv/tests/cases/loaded_consts.hex");
  lock_consts();
  load_case_dsts();
  submit_named("after_sweep_hash");
  wait_all();
  expect_no_error("HASH_G2 after the last reset");
endtask

// UNINSTANTIATE AGAINST THE ADMISSION OF A VERIFY_BATCH
// The descriptor read is held, then released so that its last beat comes at a known cycle, and
// the write of UNINSTANTIATE to DRBG_CTRL is taken a swept number of cycles from that beat. Either
// the command wins, and the job ends NO_SEED without reading its record, or the descriptor wins,
// the command is refused and the job runs with the DRBG instantiated.
localparam int RACE_FIRST = -10;
localparam int RACE_LAST = 10;
localparam longint RACE_RELEASE_BEATS = 4;  // release to the last of the four descriptor beats
localparam longint RACE_HOLD_CYCLES = 1_000;  // doorbell to the held descriptor read
localparam longint RACE_OFFSET_CYCLES = 30_000;  // about 3,000 with an INSTANTIATE

// Post a case with its descriptor read held at the memory, then release the read so that its
// last beat comes at a known cycle and have a register write taken offset cycles from that beat.
// A write far ahead of the beat holds the descriptor for longer. A follower is posted behind the
// case under the same doorbell, and a window given by hold_bytes is held from the release on, for
// the caller to release. The caller forgets the reads it later checks before it calls.
task automatic write_at_descriptor(int unsigned index, logic [11:0] addr, logic [31:0] data,
                                   longint offset, string what, output longint last_beat,
                                   input int follower = -1, logic [63:0] hold_addr = 0,
                                   int unsigned hold_bytes = 0);
  logic [63:0] slot = SQ_BASE + 64'(sq_tail * DESC_BYTES);
  longint      start;
  longint      release_at;

  forget_reads(slot, DESC_BYTES * 2);
  port_read_ends.delete();
  port_read_starts.delete();
  port_write_starts.delete();
  hold_reads(slot, DESC_BYTES);
  post(index);
  if (follower >= 0) post(unsigned'(follower));
  doorbell();
  start = cycle;
  while (read_hold_ar < 0 && cycle - start < RACE_HOLD_CYCLES) @(posedge clk);
  check(read_hold_ar >= 0, $sformatf("%s: descriptor read not seen", what));
  wait_cycles(16);

  release_at = cycle + 16 + (offset < -RACE_RELEASE_BEATS ? -offset - RACE_RELEASE_BEATS : 0);
  fork
    begin
      release_hold_at(0, release_at);
      if (hold_bytes > 0) hold_reads(hold_addr, hold_bytes);
    end
    host.write_at(addr, data, release_at + RACE_RELEASE_BEATS + offset);
  join
  start = cycle;
  while (read_end_of(slot) < 0 && cycle - start < 100) @(posedge clk);
  @(negedge clk);
  last_beat = read_end_of(slot);
  check(last_beat >= 0 && lite_aw_cycle - last_beat == offset && lite_w_cycle - last_beat == offset,
        $sformatf("%s: register %h taken at %0d and %0d, last descriptor beat at %0d", what, addr,
                  lite_aw_cycle, lite_w_cycle, last_beat));
endtask

bit race_valid_ran = 0;  // the valid record has run to its completion once

task automatic uninst_race_offset(int unsigned index, int offset);
  job_case_t   job = cases[index];
  logic [63:0] key_addr = batch_record_field(index, 0, 0);
  logic [63:0] sig_addr = batch_record_field(index, 0, 24);
  longint      start;
  longint      last_beat;
  logic [31:0] sticky;
  logic [31:0] drbg;
  logic [31:0] count;
  bit          refused;
  bit          cut = 0;
  longint      calls_before = 0;
  string       order;
  string       outcome;
  string       what = $sformatf("%s, UNINSTANTIATE %0d cycles from the last descriptor beat",
                                job.name, offset);

  step(what);
  test_watchdog(RACE_OFFSET_CYCLES, what);
  drbg_status(drbg);
  if (!drbg[DRBG_STATUS_INSTANTIATED]) drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  host.write(REG_STICKY, 32'h1 << STICKY_DRBG_REFUSED);
  forget_reads(job.key_addr, BATCH_RECORD_BYTES);
  forget_reads(key_addr, 96);
  forget_reads(sig_addr, 96);

  // Queued for the scalar checker ahead of the write, as drbg_command does
  drbg_command_ops.push_back(DRBG_UNINSTANTIATE);
  drbg_command_seeds.push_back('0);
  write_at_descriptor(index, REG_DRBG_CTRL, DRBG_UNINSTANTIATE, longint'(offset), what, last_beat);

  // which of the two came first
  host.read(REG_STICKY, sticky);
  refused = sticky[STICKY_DRBG_REFUSED];
  drbg_wait_idle(what);
  drbg_status(drbg);
  if (refused) begin
    void'(drbg_command_ops.pop_back());
    void'(drbg_command_seeds.pop_back());
    check(drbg[DRBG_STATUS_INSTANTIATED], $sformatf(
          "%s: UNINSTANTIATE refused but DRBG_STATUS reads %h", what, drbg));
    expect_error(EV_DRBG_REFUSED, DRBG_UNINSTANTIATE, what);
  end else begin
    host.read(REG_ERRLOG_COUNT, count);
    check(!drbg[DRBG_STATUS_INSTANTIATED] && count[4:0] == 0, $sformatf(
          "%s: UNINSTANTIATE accepted, DRBG_STATUS %h, %0d error log entries", what, drbg,
          count[4:0]));
  end

  // A valid batch takes about 280,000 cycles, so it runs to its completion at the first offset
  // whose command is refused and is aborted after the first reading of its signature at the others.
`ifdef HBV_TB_SCALAR_CHECKER
  calls_before = scalar_checker.calls;
`endif
  if (refused && job.status == ST_OK) begin
    if (race_valid_ran) begin
      cut = 1;
      expected[job.tag].status = ST_ABORTED;
      expected[job.tag].alt_status = ST_FROM_CASE;
      start = cycle;
      while (!read_cycle_of.exists(sig_addr + 64'd80) && cycle - start < RACE_OFFSET_CYCLES) begin
        @(posedge clk);
      end
      abort(job.tag);
    end else begin
      race_valid_ran = 1;
      batch_calls_expected++;
      test_watchdog(job_limit(job.name), what);
    end
  end
  wait_all();

  // An aborted batch may have drawn its scalar, which still counts as a call
`ifdef HBV_TB_SCALAR_CHECKER
  if (cut) begin
    check(scalar_checker.calls - calls_before <= 1, $sformatf(
          "%s: %0d generate calls for one record", what, scalar_checker.calls - calls_before));
    batch_calls_expected += scalar_checker.calls - calls_before;
  end
`endif

  order   = refused ? "refused" : "accepted";
  outcome = status_name(expected[job.tag].completed_status);
  check(expected[job.tag].completed_status
        == (cut ? ST_ABORTED : refused ? job.status : job.alt_status), $sformatf(
        "%s: UNINSTANTIATE %s, job completed %s", what, order, outcome));
  if (refused) begin
    check(any_read(job.key_addr, BATCH_RECORD_BYTES) && any_read(key_addr, 96)
          && any_read(sig_addr, 96), $sformatf("%s: record, key or signature not read", what));
  end else begin
    check(!any_read(job.key_addr, BATCH_RECORD_BYTES) && !any_read(key_addr, 96)
          && !any_read(sig_addr, 96), $sformatf(
          "%s: UNINSTANTIATE accepted, yet the job read its record %0b, key %0b, signature %0b",
          what, any_read(job.key_addr, BATCH_RECORD_BYTES), any_read(key_addr, 96),
          any_read(sig_addr, 96)));
  end
  $display("  UNINSTANTIATE %s, job %s", order, outcome);
endtask

task automatic test_uninst_race();
  batch_checker_present();
  load_cases("dv/tests/cases/top_batch_uninst_race.cases", RESP_SLVERR);
  bring_up();
  foreach (cases[i]) begin
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) uninst_race_offset(i, offset);
  end
  run_limit = 0;
  check(race_valid_ran, "the valid record ran to its completion at one offset at least");
  expect_no_error("UNINSTANTIATE against admission");
  batch_checker_finish("UNINSTANTIATE against admission");
endtask

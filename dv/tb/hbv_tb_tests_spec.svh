// SPECIFICATION CHECKS
// Small checks of host-visible rules, each a group that starts from reset and brings up what it
// needs, so that +spec_only=GROUP runs one alone and +spec_skip=A,B leaves groups out.
localparam longint SPEC_CYCLES = 600_000;
localparam logic [63:0] SPEC_SQ_BASE = 64'h0000_0001_FFFF_FF80;  // entry 2 carries into the high word
localparam logic [63:0] SPEC_CQ_BASE = 64'h0000_0002_FFFF_FFE0;  // entry 2 carries into the high word
localparam int unsigned SPEC_FILLERS = 16;
localparam longint SPEC_READ_CYCLES = 40_000;  // a 4 KiB message read to its last beat (about 16,200)
localparam longint SPEC_RELEASE_CYCLES = 10_000;  // eight bursts of 256 beats at half rate
localparam int unsigned SPEC_ABORT_MARGIN = 32;

string       spec_only = "";
string       spec_skip = "";
int unsigned spec_filler = 0;
longint      spec_released = 0;

function automatic bit in_list(string list, string name);
  string padded = {",", list, ","};
  string key = {",", name, ","};
  for (int i = 0; i + key.len() <= padded.len(); i++) begin
    if (padded.substr(i, i + key.len() - 1) == key) return 1;
  end
  return 0;
endfunction

function automatic bit spec_group(string name);
  if (spec_only != "") return spec_only == name;
  return !in_list(spec_skip, name);
endfunction

function automatic bit spec_mapped(logic [11:0] addr);
  return addr <= 12'h034 || addr inside {12'h040, 12'h044, 12'h048, 12'h050, 12'h060, 12'h064,
      12'h080, 12'h084, 12'h088, 12'h090, 12'h094, 12'h098, 12'h09C} || (addr >= 12'h0C0 && addr <= 12'h0DC) ||
      (addr >= 12'h100 && addr <= 12'h138);
endfunction

// Next filler of the case list; fillers complete INVALID at admission
function automatic int unsigned next_filler();
  int unsigned index = find_case($sformatf("filler_%0d", spec_filler));
  spec_filler = (spec_filler + 1) % SPEC_FILLERS;
  return index;
endfunction

task automatic spec_start(string group, string cases);
  step({"spec group ", group});
  reset_dut();
  spec_released = cycle;
  ready_mode = READY_RANDOM;
  load_cases(cases, RESP_SLVERR);
endtask

// REGISTER PORT HANDSHAKES
// The host model drives both write channels together and always takes responses at once, so
// these accesses drive its outputs one channel at a time and hold its response ready low.
task automatic lite_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobes,
                          bit data_first, int unsigned gap, int unsigned hold);
  bit          aw_done = 0;
  bit          w_done = 0;
  bit          second = 0;
  bit          held = 1;
  int unsigned waited = 0;
  logic [1:0]  resp;
  string       what = $sformatf("write %h (%0s first, gap %0d)", addr, data_first ? "data" : "address",
                                gap);
  host.acquire();
  host.bready <= 1'b0;
  if (data_first) host.drive_w(data, strobes);
  else host.drive_aw(addr);
  while (!(aw_done && w_done) && waited < 200) begin
    @(posedge clk);
    waited++;
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      host.drop_awvalid();
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      host.drop_wvalid();
    end
    if (!second && waited >= gap) begin
      second = 1;
      if (data_first) host.drive_aw(addr);
      else host.drive_w(data, strobes);
    end
  end
  check(aw_done && w_done, $sformatf("%s: address %0s, data %0s", what, aw_done ? "taken" : "waiting",
                                     w_done ? "taken" : "waiting"));
  while (!s_axil_bvalid && waited < 400) begin
    @(posedge clk);
    waited++;
  end
  check(s_axil_bvalid, $sformatf("%s: no write response", what));
  resp = s_axil_bresp;
  repeat (hold) begin
    @(posedge clk);
    if (!s_axil_bvalid || s_axil_bresp != resp) held = 0;
  end
  check(held, $sformatf("%s: write response withdrawn or changed while bready was low", what));
  check(resp == RESP_OKAY, $sformatf("%s: response %0d", what, resp));
  host.drop_awvalid();
  host.drop_wvalid();
  host.bready <= 1'b1;
  wait_cycles(3);
  check(!s_axil_bvalid, $sformatf("%s: write response still valid after it was taken", what));
  host.busy = 0;
endtask

task automatic lite_read(logic [11:0] addr, int unsigned hold, output logic [31:0] data);
  bit          held = 1;
  int unsigned waited = 0;
  logic [1:0]  resp;
  host.acquire();
  host.rready  <= 1'b0;
  host.drive_ar(addr);
  do begin
    @(posedge clk);
    waited++;
  end while (!s_axil_arready && waited < 200);
  host.drop_arvalid();
  while (!s_axil_rvalid && waited < 400) begin
    @(posedge clk);
    waited++;
  end
  check(s_axil_rvalid, $sformatf("read %h: no read data", addr));
  data = s_axil_rdata;
  resp = s_axil_rresp;
  repeat (hold) begin
    @(posedge clk);
    if (!s_axil_rvalid || s_axil_rdata != data || s_axil_rresp != resp) held = 0;
  end
  check(held, $sformatf("read %h: read data withdrawn or changed while rready was low", addr));
  check(resp == RESP_OKAY, $sformatf("read %h: response %0d", addr, resp));
  host.rready <= 1'b1;
  wait_cycles(3);
  check(!s_axil_rvalid, $sformatf("read %h: read data still valid after it was taken", addr));
  host.busy = 0;
endtask

task automatic spec_port();
  logic [31:0] data;
  step("register port: channel order, byte strobes, responses held");
  lite_write(REG_IRQ_COALESCE, 32'h0123_0045, 4'hF, 1, 3, 4);
  host.expect_reg(REG_IRQ_COALESCE, 32'h0123_0045, '1, "data before address");
  lite_write(REG_IRQ_COALESCE, 32'h0456_0078, 4'hF, 0, 3, 4);
  host.expect_reg(REG_IRQ_COALESCE, 32'h0456_0078, '1, "address before data");
  lite_write(REG_IRQ_COALESCE, 32'h0ABC_00DE, 4'h0, 0, 1, 0);
  host.expect_reg(REG_IRQ_COALESCE, 32'h0ABC_00DE, '1, "no byte strobe");
  lite_write(REG_SQ_BASE_HI, 32'hA5C3_5A3C, 4'h8, 1, 1, 2);
  host.expect_reg(REG_SQ_BASE_HI, 32'hA5C3_5A3C, '1, "one byte strobe");
  lite_write(REG_CQ_BASE_LO, 32'h1234_5670, 4'h1, 0, 6, 1);
  host.expect_reg(REG_CQ_BASE_LO, 32'h1234_5670, '1, "low byte strobe");
  lite_read(REG_ID, 5, data);
  check(data == ID_VALUE, $sformatf("ID read with rready low reads %h", data));
  lite_read(REG_CQ_BASE_LO, 3, data);
  check(data == 32'h1234_5670, $sformatf("CQ_BASE_LO read with rready low reads %h", data));
  host.write(REG_IRQ_COALESCE, 32'h1);
  host.write(REG_SQ_BASE_HI, 32'h0);
  host.write(REG_CQ_BASE_LO, 32'h0);
  reset_values("after the handshake checks");
endtask

// ADDRESS MAP
// Every unmapped word is written with ones and then read, and every register must keep its reset
// value. The write-only registers are read for their response only.
task automatic spec_map();
  logic [31:0] data;
  longint      released = spec_released;
  longint      value;
  int unsigned nonzero = 0;
  step("address map: unmapped words, BUILD, counters after reset");
  host.read64(REG_PERF_CYCLES, value);
  check(value >= 0 && value <= cycle - released + 16, $sformatf(
        "PERF_CYCLES reads %0d, %0d cycles after reset", value, cycle - released));
  host.read(REG_BUILD, data);
  check(data[15:10] == 0, $sformatf("BUILD reads %h, bits 15 to 10 set", data));

  for (int unsigned addr = 0; addr < 4096; addr += 4) begin
    if (!spec_mapped(12'(addr))) host.write(12'(addr), 32'hFFFF_FFFF);
  end
  for (int unsigned addr = 0; addr < 4096; addr += 4) begin
    host.read(12'(addr), data);
    if (!spec_mapped(12'(addr)) && data != 0) begin
      if (nonzero < 4) $display("  unmapped %h reads %h", addr, data);
      nonzero++;
    end
  end
  check(nonzero == 0, $sformatf("%0d unmapped words read nonzero", nonzero));
  reset_values("after writes to every unmapped word and reads of every word");
  check(burst_events.size() == 0, "memory traffic after register writes with the block disabled");

  host.write(REG_PERF_COMPLETIONS, 32'hFFFF_FFFF);
  host.write(REG_PERF_COMPLETIONS + 12'd4, 32'hFFFF_FFFF);
  host.write(REG_PERF_MUL_ISSUES + 12'd4, 32'hFFFF_FFFF);
  host.write(REG_PERF_CYCLES + 12'd4, 32'hFFFF_FFFF);
  host.expect_reg(REG_PERF_COMPLETIONS, 32'h0, '1, "PERF_COMPLETIONS after a write");
  host.expect_reg(REG_PERF_COMPLETIONS + 12'd4, 32'h0, '1, "PERF_COMPLETIONS after a write");
  host.expect_reg(REG_PERF_MUL_ISSUES + 12'd4, 32'h0, '1, "PERF_MUL_ISSUES after a write");
  host.read64(REG_PERF_CYCLES, value);
  check(value >= 0 && value <= cycle - released + 16, $sformatf(
        "PERF_CYCLES reads %0d after a write, %0d cycles after reset", value, cycle - released));
endtask

// ERROR LOG, STICKY AND INTERRUPT
task automatic wait_log_count(int unsigned count, string what);
  logic [31:0] data;
  longint      start = cycle;
  do host.read(REG_ERRLOG_COUNT, data); while (data[4:0] < count && cycle - start < 200);
  check(data == count, $sformatf("%s: ERRLOG_COUNT reads %0d, expected %0d", what, data, count));
endtask

task automatic irq_high(string when);
  wait_cycles(2);
  check(irq, $sformatf("%s: irq_o is low", when));
endtask

task automatic write_fixed_entry(int unsigned index);
  host.write(REG_CONST_INDEX, index);
  for (int unsigned w = 0; w < 12; w++) host.write(REG_CONST_DATA, ~(32'(index) << 8 | w));
endtask

task automatic spec_events();
  logic [31:0] data;
  step("error log order, STICKY and IRQ_STATUS clears, interrupt mask");

  // three events of different kinds, the table unlocked
  host.write(REG_CONST_INDEX, 32'd5);
  for (int unsigned w = 0; w < 11; w++) host.write(REG_CONST_DATA, 32'h1111_0000 | w);
  wait_cycles(20);
  host.expect_reg(REG_ERRLOG_COUNT, 32'h0, '1, "eleven words of fixed entry 5");
  host.write(REG_CONST_DATA, 32'h1111_000B);
  wait_log_count(1, "twelfth word of fixed entry 5");
  host.write(REG_DST_COMMIT, 32'd6);
  abort(32'h3C);
  wait_log_count(3, "three events");
  host.expect_reg(REG_STICKY, 32'h46, '1, "three events");
  host.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, '1, "three events");
  irq_low("ERROR not enabled");

  // the interrupt follows IRQ_STATUS & IRQ_ENABLE
  host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
  irq_high("ERROR enabled after it was set");
  host.write(REG_IRQ_STATUS, 32'h0);
  host.write(REG_IRQ_STATUS, 32'h1 << IRQ_COMPLETION);
  host.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, '1, "writes of 0 and of COMPLETION");
  irq_high("writes of 0 and of COMPLETION to IRQ_STATUS");
  host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMPLETION);
  irq_low("only COMPLETION enabled");
  host.write(REG_IRQ_ENABLE, 32'h3);
  irq_high("both enabled");
  host.write(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
  irq_low("ERROR cleared");
  host.expect_reg(REG_IRQ_STATUS, 32'h0, '1, "ERROR cleared");
  host.write(REG_IRQ_ENABLE, 32'h0);

  // writes to ERRLOG are ignored, and STICKY clears bit by bit
  host.write(REG_ERRLOG, 32'hFFFF_FFFF);
  host.expect_reg(REG_ERRLOG_COUNT, 32'd3, '1, "write to ERRLOG");
  host.write(REG_STICKY, 32'h02);
  host.expect_reg(REG_STICKY, 32'h44, '1, "STICKY after writing bit 1");
  host.write(REG_STICKY, 32'h0);
  host.expect_reg(REG_STICKY, 32'h44, '1, "STICKY after writing 0");
  host.write(REG_STICKY, 32'h40);
  host.expect_reg(REG_STICKY, 32'h04, '1, "STICKY after writing bit 6");
  host.write(REG_STICKY, 32'h04);
  host.expect_reg(REG_STICKY, 32'h0, '1, "STICKY after writing bit 2");

  // the log pops oldest first
  host.read(REG_ERRLOG, data);
  check(data == {1'b1, 7'(EV_CONST_WRITE_REFUSED), 24'd5}, $sformatf("first entry %h", data));
  host.read(REG_ERRLOG, data);
  check(data == {1'b1, 7'(EV_DST_COMMIT_REFUSED), 24'd6}, $sformatf("second entry %h", data));
  host.read(REG_ERRLOG, data);
  check(data == {1'b1, 7'(EV_ABORT_UNKNOWN_TAG), 24'h3C}, $sformatf("third entry %h", data));
  host.expect_reg(REG_ERRLOG, 32'h0, '1, "empty log");
  host.expect_reg(REG_ERRLOG_COUNT, 32'h0, '1, "empty log");

  // every fixed entry refuses its twelfth word; an event that finds the log full still sets its
  // STICKY bit and ERROR
  step("twelfth word of every fixed entry, then an event into a full log");
  for (int unsigned index = 0; index < 64; index++) write_fixed_entry(index);
  wait_log_count(16, "64 fixed entries");
  host.expect_reg(REG_STICKY, 32'h22, '1, "64 fixed entries");
  clear_events();
  host.expect_reg(REG_STICKY, 32'h0, '1, "cleared with the log full");
  abort(32'h77);
  wait_cycles(50);
  host.expect_reg(REG_STICKY, 32'h60, '1, "abort into a full log");
  host.expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, '1, "abort into a full log");
  host.expect_reg(REG_ERRLOG_COUNT, 32'd16, '1, "abort into a full log");
  for (int unsigned k = 0; k < 16; k++) begin
    host.read(REG_ERRLOG, data);
    check(data == {1'b1, 7'(EV_CONST_WRITE_REFUSED), 24'(k)}, $sformatf(
          "entry %0d after the fixed entries reads %h", k, data));
  end
  host.expect_reg(REG_ERRLOG, 32'h0, '1, "log emptied");
  clear_events();
endtask

// RING BASES
// Both rings start so that their third entry lies above a 4 GiB boundary.
task automatic post_at(logic [63:0] base, int unsigned index);
  logic [63:0] slot_addr = base + 64'(sq_tail * DESC_BYTES);
  for (int unsigned k = 0; k < DESC_BYTES; k++) mem_poke(slot_addr + 64'(k), cases[index].desc[8*k+:8]);
  expect_job(index, sq_tail, cases[index].status);
  sq_tail = (sq_tail + 1) % RING_ENTRIES;
endtask

task automatic spec_ring_bases();
  step("ring bases whose entries carry into the high word");
  host.write(REG_SQ_BASE_LO, SPEC_SQ_BASE[31:0]);
  host.write(REG_SQ_BASE_HI, SPEC_SQ_BASE[63:32]);
  host.write(REG_CQ_BASE_LO, SPEC_CQ_BASE[31:0]);
  host.write(REG_CQ_BASE_HI, SPEC_CQ_BASE[63:32]);
  cq_base = SPEC_CQ_BASE;
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  for (int unsigned k = 0; k < 5; k++) post_at(SPEC_SQ_BASE, next_filler());
  doorbell();
  wait_all(20_000);
  host.expect_reg(REG_SQ_HEAD, 32'd5, '1, "SQ_HEAD after five fillers");
  host.expect_reg(REG_CQ_TAIL, 32'd5, '1, "CQ_TAIL after five fillers");
  expect_no_error("ring bases");
endtask

// FETCH CONTROL AND BEAT ERRORS
// The error falls on a later beat of the second filler, which is rejected from its first 16 bytes,
// so that filler keeps its completion and SQ_HEAD passes it before the queue stops.
task automatic fetch_error_on_beat(int unsigned beat, logic [1:0] resp);
  int unsigned seen = completions_seen;
  int unsigned first = sq_tail;
  string       what = $sformatf("descriptor fetch error on beat %0d", beat);
  add_error(SQ_BASE + 64'((first + 1) % RING_ENTRIES * DESC_BYTES + beat * BEAT_BYTES), BEAT_BYTES,
            resp, 0);
  for (int unsigned k = 0; k < 3; k++) post(next_filler());
  doorbell();
  wait_completions(seen + 2, 20_000);
  wait_cycles(2000);
  check(completions_seen == seen + 2, $sformatf("%s: %0d completions, expected 2", what,
                                                completions_seen - seen));
  host.expect_reg(REG_SQ_HEAD, (first + 2) % RING_ENTRIES, '1, what);
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 1, what);
  expect_bit(REG_STICKY, EV_SQ_FETCH_ERROR - 1, 1, what);
  expect_error(EV_SQ_FETCH_ERROR, (first + 1) % RING_ENTRIES, what);
  void'(error_windows.pop_back());
  host.write(REG_RESTART, 32'h1);
  wait_all(20_000);
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 0, {what, ", after RESTART[0]"});
  expect_no_error(what);
  clear_events();
endtask

task automatic spec_fetch();
  logic [31:0] data;
  int unsigned bursts;
  int unsigned seen;
  int unsigned head;

  bring_up(0, 0);
  step("no fetch while ENABLE is clear");
  host.write(REG_CTRL, 32'h0);
  bursts = unsigned'(burst_events.size());
  post(next_filler());
  doorbell();
  wait_cycles(500);
  check(burst_events.size() == bursts, "memory traffic with ENABLE clear");
  host.expect_reg(REG_SQ_HEAD, 32'h0, '1, "SQ_HEAD with ENABLE clear");
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_all(20_000);

  step("DRAIN holds a rung descriptor, and clearing it lets the fetch go");
  host.write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_DRAIN));
  bursts = unsigned'(burst_events.size());
  head = sq_tail;
  post(next_filler());
  doorbell();
  wait_cycles(500);
  check(burst_events.size() == bursts, "memory traffic with DRAIN set");
  host.expect_reg(REG_SQ_HEAD, head, '1, "SQ_HEAD with DRAIN set");
  expect_bit(REG_STATUS, STATUS_BUS_IDLE, 1, "DRAIN set");
  host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  wait_all(20_000);

  step("descriptor fetch errors on one beat");
  fetch_error_on_beat(3, RESP_SLVERR);
  fetch_error_on_beat(1, RESP_DECERR);

  step("completion write with DECERR, then RESTART[1]");
  seen = completions_seen;
  add_error(CQ_BASE + 64'(cq_next * CPL_BYTES), CPL_BYTES, RESP_DECERR, 1);
  submit(next_filler());
  wait_cycles(3000);
  check(completions_seen == seen, "completion counted while its write fails");
  host.expect_reg(REG_CQ_TAIL, cq_next, '1, "CQ_TAIL after a DECERR completion write");
  expect_bit(REG_STATUS, STATUS_CQ_STOPPED, 1, "DECERR completion write");
  expect_bit(REG_IRQ_STATUS, IRQ_ERROR, 1, "DECERR completion write");
  expect_error(EV_CQ_WRITE_ERROR, cq_next, "DECERR completion write");
  void'(error_windows.pop_back());
  host.write(REG_RESTART, 32'h2);
  wait_all(20_000);
  expect_bit(REG_STATUS, STATUS_CQ_STOPPED, 0, "after RESTART[1]");
  expect_no_error("DECERR completion write");
  clear_events();

  step("RESTART of queues that are not stopped");
  seen = completions_seen;
  bursts = unsigned'(burst_events.size());
  host.write(REG_RESTART, 32'h3);
  wait_cycles(500);
  check(completions_seen == seen && burst_events.size() == bursts,
        "memory traffic after RESTART of running queues");
  host.expect_reg(REG_CQ_TAIL, cq_next, '1, "CQ_TAIL after RESTART of running queues");
  expect_bit(REG_STATUS, STATUS_SQ_STOPPED, 0, "RESTART of running queues");
  expect_no_error("RESTART of running queues");

  step("a completion threshold of 0 acts as 1");
  host.write(REG_IRQ_COALESCE, 32'h0);
  host.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMPLETION);
  irq_low("threshold 0, no completion yet");
  seen = completions_seen;
  submit(next_filler());
  wait_completions(seen + 1, 20_000);
  wait_cycles(50);
  check(irq, "irq_o low after one completion with threshold 0");
  host.read(REG_IRQ_STATUS, data);
  check(data[IRQ_COMPLETION], "COMPLETION after one completion with threshold 0");
  wait_all(20_000);
  host.write(REG_IRQ_ENABLE, 32'h0);
  host.write(REG_IRQ_COALESCE, 32'h1);
  clear_events();
endtask

// FULL COMPLETION RING, NO JOB IN FLIGHT
// CQ_HEAD is set four entries ahead, so the ring fills after three completions. The fillers
// behind them are rejected from their first 16 bytes, and one of them waits in admission with no
// job in flight.
task automatic spec_full_ring();
  logic [31:0] data;
  int unsigned first;
  bring_up(0, 0);
  lock_consts();
  step("unlock and DST commit while a rejected descriptor waits in admission");
  first = cq_next;
  host.write(REG_CQ_HEAD, (first + 4) % RING_ENTRIES);
  for (int unsigned k = 0; k < 8; k++) post(next_filler());
  doorbell();
  wait_completions(completions_seen + 3, 20_000);
  wait_cycles(3000);
  check(cq_next == (first + 3) % RING_ENTRIES, $sformatf(
        "%0d completions into a ring with room for 3", (cq_next + RING_ENTRIES - first) % RING_ENTRIES));
  host.read(REG_SQ_HEAD, data);
  check(data == 32'(first + 6), $sformatf(
        "SQ_HEAD %0d, expected %0d (two queued completions, one descriptor in admission, none read behind it)",
        data, first + 6));
  host.write(REG_CONST_CTRL, 32'h0);
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 1, "unlock with a descriptor in admission");
  expect_error(EV_UNLOCK_REFUSED, 0, "unlock with a descriptor in admission");
  host.write(REG_DST_STAGE_LEN, 32'd4);
  host.write(REG_DST_STAGE_DATA, 32'h6463_6261);
  host.write(REG_DST_COMMIT, 32'd6);
  expect_error(EV_DST_COMMIT_REFUSED, 6, "DST commit with a descriptor in admission");
  host.expect_reg(REG_DST_VALID, {24'h0, committed_slots()}, '1,
                  "DST commit with a descriptor in admission");
  host.write(REG_CQ_HEAD, cq_next);
  cq_head = cq_next;
  wait_all(20_000);
  host.write(REG_CONST_CTRL, 32'h0);
  expect_bit(REG_STATUS, STATUS_CONST_LOCKED, 0, "unlock once idle");
  expect_no_error("full ring");
  clear_events();
endtask

// JOBS WITH THE TABLE UNLOCKED
// CHECK_G1 and CHECK_G2 use no loaded constant, and the admission checks ahead of NO_CONSTANTS
// still decide. Every fixed entry has been offered a new value first.
task automatic spec_unlocked();
  step("jobs with the table unlocked and never loaded, after writes to every fixed entry");
  for (int unsigned index = 0; index < 64; index++) write_fixed_entry(index);
  wait_log_count(16, "64 fixed entries");
  clear_log();
  bring_up(0, 0);
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();
  expect_no_error("jobs with the table unlocked");
endtask

task automatic clear_log();
  logic [31:0] data;
  logic [31:0] count;
  host.read(REG_ERRLOG_COUNT, count);
  repeat (count[4:0]) host.read(REG_ERRLOG, data);
  clear_events();
endtask

// JOBS WITH THE TABLE LOCKED
// Descriptor fields that the opcode does not use, the admission order of the verify commands,
// a read error on one beat of an input, and inputs and a result off the beat grid across 4 KiB.
task automatic spec_jobs();
  job_case_t   unaligned;
  job_case_t   failing;
  longint      posted;
  logic [63:0] guard[2];
  int unsigned changed = 0;
  step("locked table after writes to every fixed entry");
  for (int unsigned index = 0; index < 64; index++) write_fixed_entry(index);
  wait_log_count(16, "64 fixed entries");
  clear_log();
  bring_up();
  expect_no_error("loading entries 64 to 191");

  step("unused fields, admission order, beat read errors, unaligned inputs and result");
  foreach (error_windows[i]) begin
    if (error_windows[i].lo == cases[find_case("g2_read_error_first")].sig_addr) begin
      error_windows[i].resp = RESP_DECERR;
    end
  end
  unaligned = cases[find_case("hash_unaligned_4k")];
  failing = cases[find_case("hash_write_error_abort")];
  guard[0] = unaligned.out_addr - 64'd16;
  guard[1] = unaligned.out_addr + 64'(RESULT_BYTES);
  for (int unsigned k = 0; k < 16; k++) begin
    mem_poke(guard[0] + 64'(k), 8'hC0 | 8'(k));
    mem_poke(guard[1] + 64'(k), 8'hD0 | 8'(k));
  end
  foreach (cases[i]) begin
    if (!has_prefix(cases[i].name, "busy_") && !has_prefix(cases[i].name, "held_")
        && !has_prefix(cases[i].name, "filler_") && !has_prefix(cases[i].name, "hash_abort_")
        && !has_prefix(cases[i].name, "reuse_")) begin
      post(unsigned'(i));
    end
  end
  posted = cycle;
  doorbell();

  // The job whose result write fails is aborted once that write has started, past its point of
  // no return, so the abort finds no job and the job ends BUS_ERROR.
  fork
    begin
      bit found;
      wait_burst(failing.out_addr, failing.out_addr + 64'(RESULT_BYTES), 1, posted, 400_000, found);
      check(found, "result write of hash_write_error_abort");
      abort(failing.tag);
    end
  join_none
  wait_all();
  wait fork;
  expect_error(EV_ABORT_UNKNOWN_TAG, failing.tag, "abort during a result write that fails");
  for (int unsigned k = 0; k < 16; k++) begin
    if (mem_peek(guard[0] + 64'(k)) != (8'hC0 | 8'(k))) changed++;
    if (mem_peek(guard[1] + 64'(k)) != (8'hD0 | 8'(k))) changed++;
  end
  check(changed == 0, $sformatf("%0d bytes beside the unaligned result were written", changed));
  expect_no_error("jobs with the table locked");
endtask

// ABORT AND BUS ERROR
// The memory model holds the read burst of the failing beat until the abort has had its write
// response and a margin, so the error reaches a job that is already aborted. The same job then
// runs again and is aborted once the failing beat has arrived. The host starts that write only
// after it has seen the beat, so its response comes at least three cycles after the beat, when
// the job has already ended with its error.
task automatic wait_beat(logic [63:0] beat, longint limit);
  longint start = cycle;
  while (!read_cycle_of.exists(beat) && cycle - start < limit) @(posedge clk);
endtask

task automatic spec_aborts();
  int unsigned index = find_case("hash_abort_before_error");
  job_case_t   job = cases[index];
  logic [63:0] error_beat = job.msg_addr + 64'(job.msg_len) - 64'(BEAT_BYTES);
  longint      posted;
  longint      held;
  longint      acknowledged;
  longint      delivered;
  expect_t     result;
  bring_up();

  step("abort while the read of a failing beat is held, then the error response");
  forget_reads(job.msg_addr, job.msg_len);
  hold_reads(error_beat, BEAT_BYTES);
  posted = cycle;
  submit(index, ST_ABORTED);
  while (read_hold_ar < 0 && cycle - posted < SPEC_READ_CYCLES) @(posedge clk);
  held = read_hold_ar;
  check(held >= 0, $sformatf("%s: no read burst of the failing beat within %0d cycles", job.name,
                             SPEC_READ_CYCLES));
  abort(job.tag);
  acknowledged = cycle;
  wait_cycles(SPEC_ABORT_MARGIN);
  read_hold = 0;
  wait_beat(error_beat, SPEC_RELEASE_CYCLES);
  delivered = read_cycle_of.exists(error_beat) ? read_cycle_of[error_beat] : -1;
  check(delivered > acknowledged + SPEC_ABORT_MARGIN, $sformatf(
        "%s: failing beat %0s after the abort's write response", job.name,
        delivered < 0 ? "never delivered" : "delivered before its release"));
  wait_all();
  expect_no_error("bus error after an abort");
  host.expect_reg(REG_STICKY, 32'h0, '1, "bus error after an abort");
  $display("%s, abort first: %s, burst held at %0d, abort acknowledged at %0d, failing beat at %0d",
           job.name, status_name(expected[job.tag].completed_status), held - posted,
           acknowledged - posted, delivered < 0 ? -1 : delivered - posted);

  step("abort once the failing beat has arrived");
  forget_reads(job.msg_addr, job.msg_len);
  posted = cycle;
  submit(index, ST_BUS_ERROR);
  wait_beat(error_beat, SPEC_READ_CYCLES);
  delivered = read_cycle_of.exists(error_beat) ? read_cycle_of[error_beat] : -1;
  check(delivered >= 0, $sformatf("%s: failing beat not delivered within %0d cycles", job.name,
                                  SPEC_READ_CYCLES));
  abort(job.tag);
  acknowledged = cycle;
  check(acknowledged > delivered, $sformatf("%s: abort acknowledged at %0d, failing beat at %0d",
                                            job.name, acknowledged, delivered));
  wait_all();
  result = expected[job.tag];
  expect_error(EV_ABORT_UNKNOWN_TAG, job.tag, "abort after the job completed BUS_ERROR");
  host.expect_reg(REG_STICKY, 32'h1 << (EV_ABORT_UNKNOWN_TAG - 1), '1,
                  "abort after the job completed BUS_ERROR");
  expect_no_error("abort after a bus error");
  $display("%s, error first: %s, failing beat at %0d, abort acknowledged at %0d, completion at %0d",
           job.name, status_name(result.completed_status), delivered < 0 ? -1 : delivered - posted,
           acknowledged - posted, result.cpl_aw_cycle - posted);
endtask

// ABORT IN ADMISSION AND OF A DESCRIPTOR BEING READ
// CQ_HEAD is set one entry ahead, so the completion ring is full from the start. Two CHECK_G2 jobs
// that fail on their flags fill the completion queue, sixteen more keep their contexts and the
// next descriptor waits in admission, so the one after it is not read. An abort reaches the
// waiting one. Once the ring is freed, the last is read with its second beat held, and an abort
// taken while it is being read does not reach it.
localparam int unsigned SPEC_HELD_BEAT_CYCLES = 2_000;

task automatic spec_admission();
  job_case_t   waiting;
  job_case_t   behind;
  logic [31:0] head;
  logic [63:0] behind_slot;
  int unsigned first;
  longint      start;
  longint      acknowledged;
  bring_up();
  step("abort of the descriptor in admission, none read behind it");
  waiting = cases[find_case("held_admission")];
  behind = cases[find_case("held_fetcher")];
  first = sq_tail;
  behind_slot = SQ_BASE + 64'((first + 19) % RING_ENTRIES * DESC_BYTES);
  host.write(REG_CQ_HEAD, (cq_next + 1) % RING_ENTRIES);
  for (int unsigned k = 0; k < 18; k++) post(find_case($sformatf("busy_g2_%0d", k)));
  post(find_case(waiting.name), ST_ABORTED);
  post(find_case(behind.name));
  forget_reads(behind_slot, DESC_BYTES);
  doorbell();
  start = cycle;
  do begin
    wait_cycles(POLL_CYCLES);
    host.read(REG_SQ_HEAD, head);
  end while (head != 32'((first + 19) % RING_ENTRIES) && cycle - start < 20_000);
  wait_cycles(1000);
  host.expect_reg(REG_SQ_HEAD, (first + 19) % RING_ENTRIES, '1,
                  "every context holding a finished job and one descriptor in admission");
  check(!any_read(behind_slot, DESC_BYTES), "ring entry read behind the descriptor in admission");
  check(completions_seen == 0, "completion written into a full ring");
  abort(behind.tag);
  expect_error(EV_ABORT_UNKNOWN_TAG, behind.tag, "abort of the descriptor not yet read");
  abort(waiting.tag);
  wait_cycles(1000);
  expect_no_error("abort of the descriptor in admission");
  check(!any_read(behind_slot, DESC_BYTES), "ring entry read behind the aborted descriptor in admission");

  step("abort of a descriptor while its ring entry is read");
  stall_after(behind_slot, SPEC_HELD_BEAT_CYCLES);
  stall_held = 0;
  host.write(REG_CQ_HEAD, cq_next);
  cq_head = cq_next;
  wait_beat(behind_slot, 20_000);
  check(read_cycle_of.exists(behind_slot), "first beat of the last ring entry");
  abort(behind.tag);
  acknowledged = cycle;
  check(!read_cycle_of.exists(behind_slot + 64'(BEAT_BYTES)) && stall_held, $sformatf(
        "abort acknowledged at %0d, not while the second beat of the entry was held", acknowledged));
  expect_error(EV_ABORT_UNKNOWN_TAG, behind.tag, "abort of a descriptor being read");
  wait_all();
  expect_no_error("aborts in admission");
endtask

// RING INDEX REUSE
// Two VERIFY_FAST jobs at ring indices 0 and 1 run while a lap of fillers brings SQ_TAIL round.
// The host then posts a CHECK_G2 at each index again, under a tag of its own at 0 and under the
// tag of the long job at 1, and both fail on their flags. Once they have completed, the long
// jobs are aborted.
localparam longint REUSE_LAP_CYCLES = 20_000;  // the lap takes about 4,100 cycles
localparam longint REUSE_TAIL_CYCLES = 5_000;  // the rest about 400

task automatic serve_until_head(int unsigned value, longint limit, string what);
  logic [31:0] head;
  longint      start = cycle;
  do begin
    wait_cycles(POLL_CYCLES);
    service_completions();
    host.read(REG_SQ_HEAD, head);
  end while (head[7:0] != 8'(value) && cycle - start < limit);
  check(head[7:0] == 8'(value), $sformatf("%s: SQ_HEAD %0d, expected %0d", what, head[7:0], value));
endtask

task automatic serve_until_seen(int unsigned count, longint limit, string what);
  longint start = cycle;
  while (completions_seen < count && cycle - start < limit) begin
    wait_cycles(POLL_CYCLES);
    service_completions();
  end
  check(completions_seen >= count, $sformatf("%s: %0d completions, expected %0d", what,
                                             completions_seen, count));
endtask

task automatic spec_ring_reuse();
  job_case_t   long_job[2];
  job_case_t   own_tag;
  job_case_t   same_tag;
  int unsigned filler_order[$];
  int unsigned filler_seen[$];
  int unsigned seen;
  longint      lap_start;
  bring_up();
  shared_tags = 1;
  long_job[0] = cases[find_case("reuse_long_0")];
  long_job[1] = cases[find_case("reuse_long_1")];
  own_tag = cases[find_case("reuse_own_tag")];
  same_tag = cases[find_case("reuse_same_tag")];

  step("ring indices 0 and 1 come round while their VERIFY_FAST jobs run");
  post(find_case(long_job[0].name), ST_ABORTED);
  post(find_case(long_job[1].name), ST_ABORTED);
  while (sq_tail != RING_ENTRIES - 1) begin
    filler_order.push_back(sq_tail);
    post(next_filler());
  end
  doorbell();
  serve_until_head(RING_ENTRIES - 1, REUSE_LAP_CYCLES, "first lap");

  lap_start = cycle;
  filler_order.push_back(sq_tail);
  post(next_filler());
  post(find_case(own_tag.name));
  post(find_case(same_tag.name));
  filler_order.push_back(sq_tail);
  post(next_filler());
  doorbell();
  serve_until_head(3, REUSE_TAIL_CYCLES, "second lap");
  serve_until_seen(completions_expected - 2, REUSE_TAIL_CYCLES, "fillers and the reused indices");

  // The long jobs must still run, or the indices did not come round under them. Only the CHECK_G2
  // at index 1 has completed under the tag and index of a long job.
  for (int unsigned k = 0; k < 2; k++) begin
    int unsigned named = 0;
    foreach (completion_log[i]) begin
      if (completion_log[i].tag == long_job[k].tag && completion_log[i].ring_index == k) named++;
    end
    check(first_read(SQ_BASE + 64'(k * DESC_BYTES), lap_start) >= 0, $sformatf(
          "ring index %0d not fetched again", k));
    check(named == k, $sformatf(
          "%0d completions name tag %0d and ring index %0d before the abort, expected %0d", named,
          long_job[k].tag, k, k));
  end

  step("abort of the long jobs");
  abort(long_job[0].tag);
  abort(long_job[1].tag);
  wait_all(REUSE_TAIL_CYCLES);

  // Rejected descriptors complete in ring order, because the interface specification (Rings)
  // admits descriptors in ring order
  foreach (completion_log[i]) begin
    if (completion_log[i].status == ST_INVALID) filler_seen.push_back(completion_log[i].ring_index);
  end
  check(filler_seen.size() == filler_order.size(), $sformatf(
        "%0d INVALID completions for %0d fillers", filler_seen.size(), filler_order.size()));
  foreach (filler_order[k]) begin
    if (k < filler_seen.size() && filler_seen[k] != filler_order[k]) begin
      check(0, $sformatf("INVALID completion %0d names ring index %0d, expected %0d", k, filler_seen[k],
                         filler_order[k]));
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
endtask

// SEQUENCE
task automatic test_spec();
  void'($value$plusargs("spec_only=%s", spec_only));
  void'($value$plusargs("spec_skip=%s", spec_skip));
  if (spec_skip != "") $display("spec groups left out: %s", spec_skip);
  test_watchdog(SPEC_CYCLES, "the specification checks");
  if (spec_group("port")) begin
    spec_start("port", "dv/tests/cases/top_spec.cases");
    spec_port();
  end
  if (spec_group("map")) begin
    spec_start("map", "dv/tests/cases/top_spec.cases");
    spec_map();
  end
  if (spec_group("events")) begin
    spec_start("events", "dv/tests/cases/top_spec.cases");
    spec_events();
  end
  if (spec_group("ring_bases")) begin
    spec_start("ring_bases", "dv/tests/cases/top_spec.cases");
    spec_ring_bases();
  end
  if (spec_group("fetch")) begin
    spec_start("fetch", "dv/tests/cases/top_spec.cases");
    spec_fetch();
  end
  if (spec_group("full_ring")) begin
    spec_start("full_ring", "dv/tests/cases/top_spec.cases");
    spec_full_ring();
  end
  if (spec_group("unlocked")) begin
    spec_start("unlocked", "dv/tests/cases/top_spec_unlocked.cases");
    spec_unlocked();
  end
  if (spec_group("jobs")) begin
    spec_start("jobs", "dv/tests/cases/top_spec.cases");
    spec_jobs();
  end
  if (spec_group("aborts")) begin
    spec_start("aborts", "dv/tests/cases/top_spec.cases");
    spec_aborts();
  end
  if (spec_group("admission")) begin
    spec_start("admission", "dv/tests/cases/top_spec.cases");
    spec_admission();
  end
  if (spec_group("ring_reuse")) begin
    spec_start("ring_reuse", "dv/tests/cases/top_spec.cases");
    spec_ring_reuse();
  end
  $display("spec checks: %0d cycles", cycle);
endtask

package hbv_tb_pkg;

  // REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_SQ_BASE_LO = 12'h010;
  localparam logic [11:0] REG_SQ_BASE_HI = 12'h014;
  localparam logic [11:0] REG_SQ_HEAD = 12'h018;
  localparam logic [11:0] REG_SQ_TAIL = 12'h01C;
  localparam logic [11:0] REG_CQ_BASE_LO = 12'h020;
  localparam logic [11:0] REG_CQ_BASE_HI = 12'h024;
  localparam logic [11:0] REG_CQ_TAIL = 12'h028;
  localparam logic [11:0] REG_CQ_HEAD = 12'h02C;
  localparam logic [11:0] REG_ABORT = 12'h030;
  localparam logic [11:0] REG_RESTART = 12'h034;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_IRQ_COALESCE = 12'h048;
  localparam logic [11:0] REG_STICKY = 12'h050;
  localparam logic [11:0] REG_ERRLOG = 12'h060;
  localparam logic [11:0] REG_ERRLOG_COUNT = 12'h064;
  localparam logic [11:0] REG_CONST_CTRL = 12'h080;
  localparam logic [11:0] REG_CONST_INDEX = 12'h084;
  localparam logic [11:0] REG_CONST_DATA = 12'h088;
  localparam logic [11:0] REG_DST_STAGE_LEN = 12'h090;
  localparam logic [11:0] REG_DST_STAGE_DATA = 12'h094;
  localparam logic [11:0] REG_DST_COMMIT = 12'h098;
  localparam logic [11:0] REG_DST_VALID = 12'h09C;
  localparam logic [11:0] REG_PERF_CYCLES = 12'h0C0;
  localparam logic [11:0] REG_PERF_MUL_ISSUES = 12'h0C8;
  localparam logic [11:0] REG_PERF_LIN_ISSUES = 12'h0D0;
  localparam logic [11:0] REG_PERF_COMPLETIONS = 12'h0D8;

  localparam logic [31:0] ID_VALUE = 32'h4842_4C53;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd2;
  localparam logic [31:0] STATUS_RESET = 32'h11;

  // Register fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_DRAIN = 1;
  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_SQ_STOPPED = 1;
  localparam int unsigned STATUS_CQ_STOPPED = 2;
  localparam int unsigned STATUS_CONST_LOCKED = 3;
  localparam int unsigned STATUS_BUS_IDLE = 4;
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned CONST_LOCK = 0;
  localparam int unsigned CONST_G2_COMPLETE = 1;
  localparam int unsigned CONST_G1_COMPLETE = 2;

  // Error log codes, STICKY bit is code - 1
  localparam int unsigned EV_UNLOCK_REFUSED = 1;
  localparam int unsigned EV_CONST_WRITE_REFUSED = 2;
  localparam int unsigned EV_DST_COMMIT_REFUSED = 3;
  localparam int unsigned EV_SQ_FETCH_ERROR = 4;
  localparam int unsigned EV_CQ_WRITE_ERROR = 5;
  localparam int unsigned EV_ERRLOG_OVERFLOW = 6;
  localparam int unsigned EV_ABORT_UNKNOWN_TAG = 7;

  // Statuses
  localparam int unsigned ST_OK = 0;
  localparam int unsigned ST_INVALID = 1;
  localparam int unsigned ST_NOT_ON_CURVE = 4;
  localparam int unsigned ST_BUS_ERROR = 9;
  localparam int unsigned ST_ABORTED = 10;
  localparam int unsigned ST_NO_CONSTANTS = 11;
  localparam int unsigned ST_FROM_CASE = 255;  // expected status as the case file gives it

  localparam int unsigned RESULT_BYTES = 192;  // the longer result, of HASH_G2
  localparam int unsigned G1_RESULT_BYTES = 96;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned RING_ENTRIES = 256;

  localparam int unsigned OPC_HASH_G2 = 1;
  localparam int unsigned OPC_VERIFY_FAST = 2;
  localparam int unsigned OPC_VERIFY_AGG = 3;
  localparam int unsigned OPC_CHECK_G1 = 4;
  localparam int unsigned OPC_CHECK_G2 = 5;
  localparam int unsigned OPC_HASH_G1 = 6;
  localparam int unsigned OPC_VERIFY_BATCH = 7;

  localparam int unsigned CONST_FIRST_LOADED = 64;
  localparam int unsigned CONST_LAST_LOADED = 191;

  // CYCLE BUDGETS
  // A job alone takes about its solo cycles. Each further job in flight adds about its share,
  // which is its load on the field unit. A wait fails at WATCHDOG_MULTIPLE times the sum.
  localparam longint WATCHDOG_MULTIPLE = 2;
  localparam longint ADMIT_CYCLES = 3_000;  // descriptor fetch, validation and completion write
  localparam longint CHECK_G2_SOLO = 45_000;
  localparam longint CHECK_G2_SHARE = 4_000;
  localparam longint CHECK_G1_SOLO = 40_000;
  localparam longint CHECK_G1_SHARE = 4_000;
  localparam longint VERIFY_SOLO = 300_000;  // signature check, pairing and final exponentiation
  localparam longint VERIFY_SHARE = 60_000;
  localparam longint AGG_PAIR_SOLO = 140_000;  // hash of the pair's message and its Miller loop
  localparam longint AGG_PAIR_SHARE = 12_000;
  localparam longint HASH_G1_SOLO = 70_000;  // 50,000 idle and the SHA-256 blocks of 4 KiB
  localparam longint HASH_G1_SHARE = 3_500;
  localparam longint BATCH_RECORD_SOLO = 200_000;  // a pair of VERIFY_AGG, the signature check and two ladders
  localparam longint BATCH_RECORD_SHARE = 26_000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  function automatic string resp_name(logic [1:0] resp);
    return resp == RESP_SLVERR ? "SLVERR" : resp == RESP_DECERR ? "DECERR" : "OKAY";
  endfunction

  // TEST COUNTS
  /* verilator lint_off PROCASSINIT */
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */

  function automatic void check(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  // HOST MEMORY
  // Bytes never written read as zero. The DUT-side records hold, per byte, the cycle of the
  // write burst's address handshake and of its write response.
  logic [7:0] host_mem[logic [63:0]];
  longint aw_cycle_of[logic [63:0]];
  longint ack_cycle_of[logic [63:0]];

  function automatic logic [7:0] mem_peek(logic [63:0] addr);
    if (host_mem.exists(addr)) return host_mem[addr];
    return 8'h00;
  endfunction

  function automatic void mem_poke(logic [63:0] addr, logic [7:0] value);
    host_mem[addr] = value;
  endfunction

  // First R handshake of each beat since the beat was last forgotten
  longint read_cycle_of[logic [63:0]];

  function automatic void forget_reads(logic [63:0] addr, int unsigned bytes);
    for (logic [63:0] beat = addr & ~64'hF; beat < addr + 64'(bytes); beat += 64'(BEAT_BYTES)) begin
      read_cycle_of.delete(beat);
    end
  endfunction

  function automatic void forget_writes(logic [63:0] addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      aw_cycle_of.delete(addr + 64'(i));
      ack_cycle_of.delete(addr + 64'(i));
    end
  endfunction

  // ERROR INJECTION
  typedef struct {
    logic [63:0] lo;
    logic [63:0] hi;        // exclusive
    logic [1:0]  resp;
    bit          on_write;
  } error_window_t;

  error_window_t error_windows[$];

  function automatic void add_error(logic [63:0] addr, int unsigned bytes, logic [1:0] resp,
                                    bit on_write);
    error_window_t w;
    w.lo = addr;
    w.hi = addr + 64'(bytes);
    w.resp = resp;
    w.on_write = on_write;
    error_windows.push_back(w);
  endfunction

  function automatic logic [1:0] beat_resp(logic [63:0] beat_addr, bit on_write);
    foreach (error_windows[i]) begin
      if (error_windows[i].on_write == on_write && beat_addr + 64'(BEAT_BYTES) > error_windows[i].lo
          && beat_addr < error_windows[i].hi) begin
        return error_windows[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  // READ HOLD
  // Read bursts that touch the window get no data while the hold is on, so that a register
  // write can be placed ahead of a chosen beat.
  bit read_hold = 0;
  logic [63:0] read_hold_lo = 0;
  logic [63:0] read_hold_hi = 0;  // exclusive
  longint read_hold_ar = -1;  // address handshake of the first burst held

  function automatic void hold_reads(logic [63:0] addr, int unsigned bytes);
    read_hold = 1;
    read_hold_lo = addr;
    read_hold_hi = addr + 64'(bytes);
    read_hold_ar = -1;
  endfunction

  function automatic bit read_held(logic [63:0] addr, int unsigned beats);
    logic [63:0] first = addr & ~64'hF;
    return read_hold && first + 64'(beats * BEAT_BYTES) > read_hold_lo && first < read_hold_hi;
  endfunction

  // WRITE RESPONSE HOLD
  // Write bursts that touch the window get no response while the hold is on.
  bit write_hold = 0;
  logic [63:0] write_hold_lo = 0;
  logic [63:0] write_hold_hi = 0;  // exclusive

  function automatic void hold_writes(logic [63:0] addr, int unsigned bytes);
    write_hold = 1;
    write_hold_lo = addr;
    write_hold_hi = addr + 64'(bytes);
  endfunction

  function automatic bit write_held(logic [63:0] addr, int unsigned beats);
    logic [63:0] first = addr & ~64'hF;
    return write_hold && first + 64'(beats * BEAT_BYTES) > write_hold_lo && first < write_hold_hi;
  endfunction

  // BEAT STALL
  // Once the beat that holds a chosen byte has been taken, the beat after it is held back for a
  // number of cycles with RVALID low. One shot, armed again by each call.
  bit          stall_armed = 0;
  logic [63:0] stall_beat = 0;
  int unsigned stall_cycles = 0;
  longint      stall_until = -1;  // first cycle the following beat may be offered
  bit          stall_held = 0;  // a beat waited on the stall
  bit          stall_asked = 0;  // a read burst covered the beat after the stalled one

  function automatic void stall_after(logic [63:0] addr, int unsigned cycles);
    stall_armed  = 1;
    stall_beat   = addr & ~64'hF;
    stall_cycles = cycles;
    stall_until  = -1;
  endfunction

  function automatic void stall_taken(logic [63:0] beat);
    if (stall_armed && beat == stall_beat) begin
      stall_armed = 0;
      stall_until = cycle + longint'(stall_cycles);
    end
  endfunction

  function automatic bit beat_stalled(logic [63:0] beat);
    return stall_until >= 0 && beat == stall_beat + 64'(BEAT_BYTES) && cycle < stall_until;
  endfunction

  // MEMORY TIMING
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTS
  } ready_mode_e;

  ready_mode_e ready_mode = READY_RANDOM;

  // Write bursts as the write response was given, for the completion checker
  typedef struct {
    logic [63:0] addr;
    int unsigned bytes;
    logic [1:0]  resp;
    longint      aw_cycle;
    longint      b_cycle;
  } write_record_t;

  write_record_t write_log[$];

  // Data beats that land in a watched range, in the order the memory model took them
  typedef struct {
    logic [63:0]  addr;
    logic [127:0] data;
    logic [15:0]  strobes;
    longint       cycle;
  } write_beat_t;

  logic [63:0] watch_lo[$];
  logic [63:0] watch_hi[$];  // exclusive
  write_beat_t watched_beats[$];

  function automatic void watch_writes(logic [63:0] addr, int unsigned bytes);
    watch_lo.push_back(addr);
    watch_hi.push_back(addr + 64'(bytes));
  endfunction

  function automatic bit write_watched(logic [63:0] beat_addr);
    foreach (watch_lo[i]) begin
      if (beat_addr + 64'(BEAT_BYTES) > watch_lo[i] && beat_addr < watch_hi[i]) return 1;
    end
    return 0;
  endfunction

  // Memory-port events that tests wait on
  typedef struct {
    logic [63:0] addr;
    longint      cycle;
    bit          is_write;
  } burst_event_t;

  burst_event_t burst_events[$];

  // Pool STOREs in the pair store's first column register, flushes and page grants, recorded by
  // the pool write checker while a test watches them
  typedef enum int unsigned {
    STORE_LANDED,
    STORE_ON_FREE,  // dropped, no job held the page
    STORE_ON_OTHER  // dropped, another job held the page
  } store_outcome_t;

  typedef struct {
    longint         cycle;
    int unsigned    slot;
    int unsigned    ctx;
    store_outcome_t outcome;
  } column_event_t;

  typedef struct {
    longint      cycle;
    int unsigned ctx;
  } flush_event_t;

  typedef struct {
    longint      cycle;  // first cycle of the pages in the owner table
    int unsigned ctx;
    int unsigned page;  // the job's first page
    int unsigned pages;
  } page_grant_t;

  bit            column_watch = 0;
  column_event_t column_stores[$];
  flush_event_t  flush_events[$];
  page_grant_t   page_grants[$];

  // TEST CASES
  // A case file holds the host memory, descriptor and expected outcome of each job.
  typedef struct {
    string        name;
    logic [511:0] desc;
    int unsigned  tag;
    int unsigned  status;
    logic [63:0]  out_addr;
    logic [63:0]  msg_addr;
    int unsigned  msg_len;
    bit           has_result;
    logic [7:0]   result[RESULT_BYTES];
    bit           write_error;
    int unsigned  opcode;
    int unsigned  count;
    logic [63:0]  key_addr;
    logic [63:0]  sig_addr;
    bit           has_offending;
    logic [63:0]  offending;  // byte that decides a flag or range rejection
    int unsigned  alt_status;  // a second allowed status, or ST_FROM_CASE for none
    bit           has_abort;
    logic [63:0]  abort_anchor;  // beat whose read bursts are counted
    int unsigned  abort_reading;  // 0 waits for the completion instead
    int unsigned  abort_delay;
    string        table_setting;  // table directives as written, empty for the whole table locked
    int unsigned  table_ranges;
    int unsigned  table_first[4];
    int unsigned  table_last[4];
    int unsigned  table_short;  // entry given eleven words, 0 for none
    int unsigned  table_fills;
    int unsigned  table_fill_first[2];  // written with a pattern after the ranges
    int unsigned  table_fill_last[2];
    logic [31:0]  table_lock;  // written to CONST_CTRL, 0 leaves the table unlocked
    bit           table_reset;  // reset after the whole table is loaded and locked
    logic [1:0]   table_complete;  // G1_COMPLETE and G2_COMPLETE expected once locked
  } job_case_t;

  job_case_t cases[$];

  // Host memory that a test writes between two readings of a job's inputs
  typedef struct {
    int unsigned  case_index;
    logic [63:0]  addr;
    int unsigned  length;
    logic [127:0] value;
  } rewrite_t;

  rewrite_t rewrites[$];
  int unsigned dst_length[8];
  logic [7:0] dst_bytes[8][256];
  bit dst_present[8];

  function automatic int unsigned find_case(string name);
    foreach (cases[i]) if (cases[i].name == name) return unsigned'(i);
    $fatal(1, "no case named %s", name);
    return 0;
  endfunction

  // Load a case file, fill host memory and register its error windows. Bus errors of a
  // write take resp_write, reads get SLVERR.
  function automatic void load_cases(string path, logic [1:0] resp_write);
    int                  fd;
    string               line;
    string               keyword;
    string               name;
    int unsigned         index;
    logic        [  2:0] slot;
    int unsigned         length;
    logic        [ 63:0] addr;
    logic        [127:0] value;
    logic        [511:0] desc;
    job_case_t           current;

    cases.delete();
    error_windows.delete();
    rewrites.delete();
    foreach (dst_present[i]) dst_present[i] = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open case file %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      void'($sscanf(line, "%s", keyword));
      case (keyword)
        "dst_len": begin
          void'($sscanf(line, "dst_len %d %d", slot, length));
          dst_length[slot]  = length;
          dst_present[slot] = 1;
        end
        "dst_data": begin
          void'($sscanf(line, "dst_data %d %d %d %h", slot, index, length, value));
          for (int unsigned k = 0; k < length; k++) dst_bytes[slot][index+k] = value[8*k+:8];
        end
        "case": begin
          void'($sscanf(line, "case %d %s", index, name));
          current.name = name;
          current.has_result = 0;
          current.write_error = 0;
          current.status = 0;
          current.has_offending = 0;
          current.alt_status = ST_FROM_CASE;
          current.has_abort = 0;
          current.table_setting = "";
          current.table_ranges = 0;
          current.table_short = 0;
          current.table_fills = 0;
          current.table_lock = 1;
          current.table_reset = 0;
          current.table_complete = 2'b11;
        end
        "mem": begin
          void'($sscanf(line, "mem %h %d %h", addr, length, value));
          for (int unsigned k = 0; k < length; k++) mem_poke(addr + 64'(k), value[8*k+:8]);
        end
        "read_error": begin
          void'($sscanf(line, "read_error %h %d", addr, length));
          add_error(addr, length, RESP_SLVERR, 0);
        end
        "write_error": begin
          void'($sscanf(line, "write_error %h %d", addr, length));
          add_error(addr, length, resp_write, 1);
          current.write_error = 1;
        end
        "desc": begin
          void'($sscanf(line, "desc %h", desc));
          current.desc = desc;
          current.tag = 32'(desc[15:8]);
          current.msg_len = 32'(desc[63:48]);
          current.msg_addr = desc[127:64];
          current.out_addr = desc[319:256];
          current.opcode = 32'(desc[7:0]);
          current.count = 32'(desc[47:32]);
          current.key_addr = desc[191:128];
          current.sig_addr = desc[255:192];
        end
        "offending": begin
          void'($sscanf(line, "offending %h", addr));
          current.has_offending = 1;
          current.offending = addr;
        end
        "rewrite": begin
          rewrite_t r;
          void'($sscanf(line, "rewrite %h %d %h", r.addr, r.length, r.value));
          r.case_index = unsigned'(cases.size());
          rewrites.push_back(r);
        end
        "abort_after": begin
          void'($sscanf(line, "abort_after %h %d %d", current.abort_anchor, current.abort_reading,
                        current.abort_delay));
          current.has_abort = 1;
        end
        "table_range": begin
          int unsigned first;
          int unsigned last;
          void'($sscanf(line, "table_range %d %d", first, last));
          if (current.table_ranges == 4) $fatal(1, "case %s has over 4 table ranges", current.name);
          current.table_first[current.table_ranges] = first;
          current.table_last[current.table_ranges]  = last;
          current.table_ranges++;
          current.table_setting = {current.table_setting, line};
        end
        "table_fill": begin
          int unsigned first;
          int unsigned last;
          void'($sscanf(line, "table_fill %d %d", first, last));
          if (current.table_fills == 2) $fatal(1, "case %s has over 2 table fills", current.name);
          current.table_fill_first[current.table_fills] = first;
          current.table_fill_last[current.table_fills]  = last;
          current.table_fills++;
          current.table_setting = {current.table_setting, line};
        end
        "table_short": begin
          void'($sscanf(line, "table_short %d", current.table_short));
          current.table_setting = {current.table_setting, line};
        end
        "table_lock": begin
          void'($sscanf(line, "table_lock %d", current.table_lock));
          current.table_setting = {current.table_setting, line};
        end
        "table_reset": begin
          int unsigned reset;
          void'($sscanf(line, "table_reset %d", reset));
          current.table_reset = reset != 0;
          current.table_setting = {current.table_setting, line};
        end
        "table_complete": begin
          int unsigned g2;
          int unsigned g1;
          void'($sscanf(line, "table_complete %d %d", g2, g1));
          current.table_complete = {g1 != 0, g2 != 0};
          current.table_setting = {current.table_setting, line};
        end
        "alt_status": begin
          void'($sscanf(line, "alt_status %d", current.alt_status));
        end
        "expect": begin
          void'($sscanf(line, "expect %h %d", current.tag, current.status));
        end
        "result": begin
          void'($sscanf(line, "result %h %d %h", addr, length, value));
          current.has_result = 1;
          for (int unsigned k = 0; k < length; k++) begin
            current.result[32'(addr-current.out_addr)+k] = value[8*k+:8];
          end
        end
        "end":   cases.push_back(current);
        default: ;
      endcase
    end
    $fclose(fd);
  endfunction

  // COMPLETION EXPECTATIONS
  typedef struct {
    bit          pending;
    int unsigned case_index;
    int unsigned ring_index;
    int unsigned status;
    longint      submit_cycle;
    longint      cpl_aw_cycle;  // address handshake of the completion write
    int unsigned completed_status;
    int unsigned alt_status;  // also accepted, ST_FROM_CASE for none
  } expect_t;

  expect_t expected[256];

  // Every counted completion in the order written
  typedef struct {
    int unsigned tag;
    int unsigned ring_index;
    int unsigned status;
    longint      aw_cycle;
  } completion_t;

  completion_t completion_log[$];

  // With shared_tags set, a job posted under a tag already in flight waits here until the
  // completion that names its ring index
  bit shared_tags = 0;
  expect_t tag_sharers[$];
  int unsigned completions_seen = 0;
  int unsigned completions_expected = 0;
  logic [63:0] cq_base = 0;
  int unsigned cq_next = 0;
  longint last_completion_cycle = 0;

  // Budget of the jobs posted since the last wait for all of them
  longint batch_solo = 0;
  longint batch_share = 0;

  // Keys and pairs of one job are checked one after another, so they add to the solo cycles.
  // A trusted affine key is only screened.
  function automatic void job_cycles(job_case_t c, output longint solo, output longint share);
    bit     affine = c.desc[23:16] == 8'd1;
    longint count = longint'(c.count);
    case (c.opcode)
      OPC_HASH_G2: begin
        solo  = 80_000;
        share = 10_000;
      end
      OPC_HASH_G1: begin
        solo  = HASH_G1_SOLO;
        share = HASH_G1_SHARE;
      end
      OPC_CHECK_G1: begin
        solo  = CHECK_G1_SOLO;
        share = CHECK_G1_SHARE;
      end
      OPC_CHECK_G2: begin
        solo  = CHECK_G2_SOLO;
        share = CHECK_G2_SHARE;
      end
      OPC_VERIFY_FAST: begin
        solo  = VERIFY_SOLO + count * (affine ? 1_000 : CHECK_G1_SOLO);
        share = VERIFY_SHARE + count * (affine ? 500 : CHECK_G1_SHARE);
      end
      OPC_VERIFY_AGG: begin
        solo  = VERIFY_SOLO + count * (AGG_PAIR_SOLO + (affine ? 1_000 : CHECK_G1_SOLO));
        share = VERIFY_SHARE + count * (AGG_PAIR_SHARE + (affine ? 500 : CHECK_G1_SHARE));
      end
      OPC_VERIFY_BATCH: begin
        solo  = VERIFY_SOLO + count * (BATCH_RECORD_SOLO + (affine ? 1_000 : CHECK_G1_SOLO));
        share = VERIFY_SHARE + count * (BATCH_RECORD_SHARE + (affine ? 500 : CHECK_G1_SHARE));
      end
      default: begin
        solo  = ADMIT_CYCLES;
        share = 500;
      end
    endcase
  endfunction

  function automatic longint batch_budget();
    return WATCHDOG_MULTIPLE * (ADMIT_CYCLES + batch_solo + batch_share);
  endfunction

  function automatic void expect_job(int unsigned case_index, int unsigned ring_index,
                                     int unsigned status);
    int unsigned tag = cases[case_index].tag;
    expect_t     entry;
    entry.pending = 1;
    entry.case_index = case_index;
    entry.ring_index = ring_index;
    entry.status = status;
    entry.submit_cycle = cycle;
    entry.cpl_aw_cycle = -1;
    entry.completed_status = ST_FROM_CASE;
    entry.alt_status = status == cases[case_index].status ? cases[case_index].alt_status : ST_FROM_CASE;
    if (expected[tag].pending) begin
      if (!shared_tags) $fatal(1, "tag %0d submitted twice while in flight", tag);
      tag_sharers.push_back(entry);
    end else begin
      expected[tag] = entry;
    end
    completions_expected++;
    forget_writes(cases[case_index].out_addr, RESULT_BYTES);
    if (cases[case_index].has_offending) forget_reads(cases[case_index].offending, 1);
    begin
      longint solo;
      longint share;
      job_cycles(cases[case_index], solo, share);
      if (solo > batch_solo) batch_solo = solo;
      batch_share += share;
    end
  endfunction

  function automatic int unsigned result_bytes(int unsigned opcode);
    return opcode == OPC_HASH_G1 ? G1_RESULT_BYTES : RESULT_BYTES;
  endfunction

  function automatic bit allows(expect_t entry, int unsigned status);
    return status == entry.status || status == entry.alt_status;
  endfunction

  // A completion names the ring index of its descriptor, which picks the job among those that
  // share its tag. The host may post at a ring index again once SQ_HEAD has passed it, so two
  // jobs can share both tag and index while the first still runs. The oldest of them whose
  // expected status matches is taken then, or else the oldest. The chosen job moves into
  // expected[tag].
  function automatic void select_sharer(int unsigned tag, int unsigned ring_index,
                                        int unsigned status);
    bit     current = expected[tag].pending && expected[tag].ring_index == ring_index;
    int     chosen = -1;
    bit     chosen_allows = current && allows(expected[tag], status);
    longint chosen_cycle = current ? expected[tag].submit_cycle : 0;
    foreach (tag_sharers[i]) begin
      expect_t entry = tag_sharers[i];
      bit entry_allows = allows(entry, status);
      if (cases[entry.case_index].tag != tag || entry.ring_index != ring_index) continue;
      if ((!current && chosen < 0) || (entry_allows && !chosen_allows)
          || (entry_allows == chosen_allows && entry.submit_cycle < chosen_cycle)) begin
        chosen = i;
        chosen_allows = entry_allows;
        chosen_cycle = entry.submit_cycle;
      end
    end
    if (chosen < 0) return;
    begin
      expect_t entry = tag_sharers[chosen];
      tag_sharers.delete(chosen);
      if (expected[tag].pending) tag_sharers.push_back(expected[tag]);
      expected[tag] = entry;
    end
  endfunction

  // Forget every job, as a reset does
  function automatic void clear_expectations();
    foreach (expected[i]) expected[i].pending = 0;
    tag_sharers.delete();
    completion_log.delete();
    completions_seen = 0;
    completions_expected = 0;
    cq_next = 0;
    batch_solo = 0;
    batch_share = 0;
    write_log.delete();
    burst_events.delete();
    watch_lo.delete();
    watch_hi.delete();
    watched_beats.delete();
  endfunction

  function automatic string status_name(int unsigned status);
    case (status)
      0: return "OK";
      1: return "INVALID";
      2: return "BAD_FLAGS";
      3: return "X_OUT_OF_RANGE";
      4: return "NOT_ON_CURVE";
      5: return "NOT_IN_SUBGROUP";
      6: return "INFINITY";
      7: return "BAD_LENGTH";
      8: return "BAD_DST";
      9: return "BUS_ERROR";
      10: return "ABORTED";
      11: return "NO_CONSTANTS";
      12: return "NO_SEED";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

endpackage

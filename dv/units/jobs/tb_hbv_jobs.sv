// Unit testbench of the job table, with behavioral models of the units around it.
module tb_hbv_jobs;
  import hbv_pkg::*;
  import tb_jobs_ref_pkg::*;

  parameter int unsigned RandomJobs = 3000;

  localparam hbv_cfg_t Cfg = HBV_CFG_DEFAULT;
  localparam int NumUnits = 4;  // map, g2, g1, pair
  localparam int NoUnit = -1;
  localparam int MaxJobs = 8192;
  localparam int IdleVectors = 10;

  // idle vector order
  localparam int IdleSched = 0;
  localparam int IdleOrf = 1;
  localparam int IdleFmul = 2;
  localparam int IdleDma = 3;
  localparam int IdleParse = 4;
  localparam int IdleXmd = 5;
  localparam int IdleMap = 6;  // the microcode units follow in unit order

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic head_valid, desc_valid, desc_ready, desc_drop;
  logic stage_busy, head_rejected;
  hbv_desc_t desc;
  logic [RING_IDX_W-1:0] desc_index;
  logic cpl_valid, cpl_ready;
  hbv_cpl_t cpl;
  logic abort_valid;
  logic [TAG_W-1:0] abort_tag;
  logic jobs_busy;
  logic const_locked;
  logic [CONST_PARTS-1:0] const_complete;
  logic [DST_SLOTS-1:0] dst_valid;
  logic log_valid;
  logic [7:0] log_code;
  logic [23:0] log_info;
  logic [NumUnits-1:0] start_valid, start_ready;
  hbv_start_t start[NumUnits];
  logic barrier_valid, barrier_ready;
  hbv_barrier_t barrier;
  logic dma_fail_valid, parse_fail_valid, leg_fail_valid;
  hbv_fail_t dma_fail, parse_fail, leg_fail;
  logic xmd_start_valid, xmd_start_ready;
  hbv_xmd_start_t xmd_start;
  logic xmd_done_valid;
  hbv_done_t xmd_done;
  logic parse_cmd_valid, parse_cmd_ready;
  hbv_parse_cmd_t parse_cmd;
  logic parse_done_valid;
  hbv_done_t parse_done;
  logic record_msg_valid;
  hbv_record_t record_msg;
  logic out_valid, out_ready;
  hbv_out_req_t out_req;
  logic out_done_valid;
  hbv_out_done_t out_done;
  logic page_req_valid, page_req_ready;
  hbv_page_req_t page_req;
  logic page_grant_valid;
  hbv_done_t page_grant;
  logic budget_valid;
  logic [CTX_W-1:0] budget_ctx;
  logic [31:0] budget_bytes;
  logic flush_valid;
  logic [CTX_W-1:0] flush_ctx;
  logic scalar_req_valid, scalar_req_ready;
  hbv_scalar_req_t scalar_req;
  logic scalar_rsp_valid;
  hbv_scalar_rsp_t scalar_rsp;
  logic drbg_instantiated;
  logic [IdleVectors-1:0][MAX_CONTEXTS-1:0] idle;
  logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen;

  hbv_jobs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .head_valid_i(head_valid),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_drop_i(desc_drop),
      .desc_i(desc),
      .desc_index_i(desc_index),
      .cpl_valid_o(cpl_valid),
      .cpl_ready_i(cpl_ready),
      .cpl_o(cpl),
      .abort_valid_i(abort_valid),
      .abort_tag_i(abort_tag),
      .jobs_busy_o(jobs_busy),
      .stage_busy_o(stage_busy),
      .head_rejected_o(head_rejected),
      .const_locked_i(const_locked),
      .const_complete_i(const_complete),
      .dst_valid_i(dst_valid),
      .log_valid_o(log_valid),
      .log_code_o(log_code),
      .log_info_o(log_info),
      .map_start_valid_o(start_valid[0]),
      .map_start_ready_i(start_ready[0]),
      .map_start_o(start[0]),
      .g2_start_valid_o(start_valid[1]),
      .g2_start_ready_i(start_ready[1]),
      .g2_start_o(start[1]),
      .g1_start_valid_o(start_valid[2]),
      .g1_start_ready_i(start_ready[2]),
      .g1_start_o(start[2]),
      .pair_start_valid_o(start_valid[3]),
      .pair_start_ready_i(start_ready[3]),
      .pair_start_o(start[3]),
      .barrier_valid_i(barrier_valid),
      .barrier_ready_o(barrier_ready),
      .barrier_i(barrier),
      .dma_fail_valid_i(dma_fail_valid),
      .dma_fail_i(dma_fail),
      .parse_fail_valid_i(parse_fail_valid),
      .parse_fail_i(parse_fail),
      .leg_fail_valid_i(leg_fail_valid),
      .leg_fail_i(leg_fail),
      .xmd_start_valid_o(xmd_start_valid),
      .xmd_start_ready_i(xmd_start_ready),
      .xmd_start_o(xmd_start),
      .xmd_done_valid_i(xmd_done_valid),
      .xmd_done_i(xmd_done),
      .parse_cmd_valid_o(parse_cmd_valid),
      .parse_cmd_ready_i(parse_cmd_ready),
      .parse_cmd_o(parse_cmd),
      .parse_done_valid_i(parse_done_valid),
      .parse_done_i(parse_done),
      .record_msg_valid_i(record_msg_valid),
      .record_msg_i(record_msg),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o(out_req),
      .out_done_valid_i(out_done_valid),
      .out_done_i(out_done),
      .page_req_valid_o(page_req_valid),
      .page_req_ready_i(page_req_ready),
      .page_req_o(page_req),
      .page_grant_valid_i(page_grant_valid),
      .page_grant_i(page_grant),
      .scalar_req_valid_o(scalar_req_valid),
      .scalar_req_ready_i(scalar_req_ready),
      .scalar_req_o(scalar_req),
      .scalar_rsp_valid_i(scalar_rsp_valid),
      .scalar_rsp_i(scalar_rsp),
      .drbg_instantiated_i(drbg_instantiated),
      .budget_valid_o(budget_valid),
      .budget_ctx_o(budget_ctx),
      .budget_bytes_o(budget_bytes),
      .flush_valid_o(flush_valid),
      .flush_ctx_o(flush_ctx),
      .sched_idle_i(idle[IdleSched]),
      .orf_idle_i(idle[IdleOrf]),
      .fmul_idle_i(idle[IdleFmul]),
      .dma_idle_i(idle[IdleDma]),
      .parse_idle_i(idle[IdleParse]),
      .xmd_idle_i(idle[IdleXmd]),
      .map_idle_i(idle[IdleMap]),
      .g2_idle_i(idle[IdleMap+1]),
      .g1_idle_i(idle[IdleMap+2]),
      .pair_idle_i(idle[IdleMap+3]),
      .ctx_gen_o(ctx_gen)
  );

  // REFERENCE PHASE TABLE
  // Command kinds of one phase, in the bit order of the job table's wait set.
  localparam int KindRoutine = 0;
  localparam int KindXmd = 1;
  localparam int KindParse = 2;
  localparam int KindOut = 3;
  localparam int KindPages = 4;
  localparam int KindScalar = 5;
  localparam int NumKinds = 6;

  typedef struct {
    int           unit;           // NoUnit when the phase starts no routine
    hbv_routine_e routine;
    int           routine_count;
    int           pair;           // pair number of the start
    bit           xmd;
    bit           parse;
    hbv_enc_e     enc;
    bit           pass2;
    int           parse_count;
    bit           parse_sig;      // address is sig_addr, else key_addr
    bit           out;
    int           pages;          // pool pages requested, 0 for none
    bit           scalar;         // DRBG request of the phase's record
    int           record;         // pair record of the parse and xmd commands, -1 for none
    bit           no_return;
    bit           last;
  } ref_phase_t;

  function automatic ref_phase_t make_phase(int unit, hbv_routine_e routine, int routine_count);
    ref_phase_t phase;
    phase.unit = unit;
    phase.routine = routine;
    phase.routine_count = routine_count;
    phase.pair = 0;
    phase.xmd = 0;
    phase.parse = 0;
    phase.enc = ENC_G1_COMPRESSED;
    phase.pass2 = 0;
    phase.parse_count = 1;
    phase.parse_sig = 0;
    phase.out = 0;
    phase.pages = 0;
    phase.scalar = 0;
    phase.record = -1;
    phase.no_return = 0;
    phase.last = 0;
    return phase;
  endfunction

  function automatic void add_parse(ref ref_phase_t phase, input hbv_enc_e enc, bit pass2,
                                    int count, bit sig);
    phase.parse = 1;
    phase.enc = enc;
    phase.pass2 = pass2 || (phase.unit != NoUnit);  // a screen reads the first pass
    phase.parse_count = count;
    phase.parse_sig = sig;
  endfunction

  // Only the VERIFY opcodes take kfmt.
  function automatic bit affine_keys(hbv_desc_t d);
    return d.opcode inside {OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH} &&
        d.kfmt == KFMT_AFFINE_TRUSTED;
  endfunction

  // Phases of one job, from the phase table of the architecture.
  function automatic void phases_of(hbv_desc_t d, ref ref_phase_t list[$]);
    ref_phase_t phase;
    bit affine = (d.kfmt == KFMT_AFFINE_TRUSTED);
    hbv_enc_e key_enc = affine ? ENC_G1_AFFINE : ENC_G1_COMPRESSED;
    int n = int'(d.count);
    list.delete();
    case (d.opcode)
      OPC_HASH_G2: begin
        phase = make_phase(0, RT_HASH_MAP, 1);
        phase.xmd = 1;
        list.push_back(phase);
        phase = make_phase(1, RT_G2_CLEAR_OUT, 1);
        phase.no_return = 1;
        list.push_back(phase);
        phase = make_phase(NoUnit, RT_HASH_MAP, 0);
        phase.out = 1;
        list.push_back(phase);
      end
      OPC_HASH_G1: begin
        phase = make_phase(0, RT_MAP_G1, 1);
        phase.xmd = 1;
        list.push_back(phase);
        phase = make_phase(2, RT_G1_HASH_OUT, 1);
        phase.no_return = 1;
        list.push_back(phase);
        phase = make_phase(NoUnit, RT_HASH_MAP, 0);
        phase.out = 1;
        list.push_back(phase);
      end
      // The key of CHECK_G1 is compressed whatever kfmt says.
      OPC_CHECK_G1: begin
        phase = make_phase(2, RT_G1_SCREEN, 1);
        add_parse(phase, ENC_G1_COMPRESSED, 0, 1, 0);
        list.push_back(phase);
        phase = make_phase(2, RT_G1_DECOMP, 1);
        add_parse(phase, ENC_G1_COMPRESSED, 1, 1, 0);
        list.push_back(phase);
        list.push_back(make_phase(2, RT_G1_SUBGROUP, 1));
      end
      OPC_CHECK_G2: begin
        phase = make_phase(1, RT_G2_SCREEN, 1);
        add_parse(phase, ENC_G2_COMPRESSED, 0, 1, 1);
        list.push_back(phase);
        phase = make_phase(1, RT_G2_DECOMP, 1);
        add_parse(phase, ENC_G2_COMPRESSED, 1, 1, 1);
        list.push_back(phase);
        list.push_back(make_phase(1, RT_G2_SUBGROUP, 1));
      end
      OPC_VERIFY_FAST, OPC_VERIFY_AGG: begin
        bit agg = (d.opcode == OPC_VERIFY_AGG);
        phase = make_phase(1, RT_G2_SCREEN, 1);
        add_parse(phase, ENC_G2_COMPRESSED, 0, 1, 1);
        list.push_back(phase);
        phase = make_phase(Cfg.has_g1 ? 2 : 1, RT_G1_SCREEN, n);
        add_parse(phase, agg ? ENC_PAIR_RECORD : key_enc, 0, n, 0);
        list.push_back(phase);
        phase = make_phase(1, RT_G2_DECOMP, 1);
        add_parse(phase, ENC_G2_COMPRESSED, 1, 1, 1);
        list.push_back(phase);
        phase = make_phase(1, RT_G2_SIG_PAIR, 1);
        phase.pair = PAIR_SIG;
        list.push_back(phase);
        if (agg) begin
          // every key checked into pair 1 before pages are taken, then pair by pair
          int key_unit = Cfg.has_g1 ? 2 : 1;
          for (int i = 0; i < n; i++) begin
            phase = make_phase(key_unit, RT_G1_PAIR_KEY, 1);
            phase.pair = PAIR_FIRST_DATA;
            add_parse(phase, ENC_PAIR_RECORD, 1, 1, 0);
            phase.record = i;
            list.push_back(phase);
          end
          if (n > 1) begin
            phase = make_phase(NoUnit, RT_HASH_MAP, 0);
            phase.pages = (n - 1 + 7) / 8;
            list.push_back(phase);
          end
          for (int i = 0; i < n; i++) begin
            phase = make_phase(key_unit, RT_G1_PAIR_KEY, 1);
            phase.pair = i + 1;
            add_parse(phase, ENC_PAIR_RECORD, 1, 1, 0);
            phase.record = i;
            list.push_back(phase);
            phase = make_phase(0, RT_HASH_MAP, 1);
            phase.xmd = 1;
            phase.record = i;
            list.push_back(phase);
            phase = make_phase(1, RT_G2_CLEAR_PAIR, 1);
            phase.pair = i + 1;
            list.push_back(phase);
          end
          list.push_back(make_phase(3, RT_PAIR_MILLER, n + 1));
        end else begin
          phase = make_phase(2, RT_G1_AGGREGATE, n);
          add_parse(phase, key_enc, 1, n, 0);
          list.push_back(phase);
          phase = make_phase(2, RT_G1_AFFINE, 1);
          phase.pair = PAIR_FIRST_DATA;
          list.push_back(phase);
          phase = make_phase(0, RT_HASH_MAP, 1);
          phase.xmd = 1;
          list.push_back(phase);
          phase = make_phase(1, RT_G2_CLEAR_PAIR, 1);
          phase.pair = PAIR_FIRST_DATA;
          list.push_back(phase);
          list.push_back(make_phase(3, RT_PAIR_MILLER, 2));
        end
        list.push_back(make_phase(3, RT_PAIR_FINAL, 1));
      end
      // The records are the parser's input throughout, at key_addr.
      OPC_VERIFY_BATCH: begin
        phase = make_phase(2, RT_G1_SCREEN, n);
        add_parse(phase, ENC_BATCH_KEY, 0, n, 0);
        list.push_back(phase);
        phase = make_phase(1, RT_G2_SCREEN_N, n);
        add_parse(phase, ENC_BATCH_SIG, 0, n, 0);
        list.push_back(phase);
        phase = make_phase(1, RT_G2_BATCH_INIT, 1);
        phase.pair = PAIR_SIG;
        phase.pages = (n - 1 + 7) / 8;
        list.push_back(phase);
        for (int i = 0; i < n; i++) begin
          phase = make_phase(1, RT_G2_BATCH_CHECK, 1);
          phase.pair = i + 1;
          add_parse(phase, ENC_BATCH_SIG, 1, 1, 0);
          phase.record = i;
          list.push_back(phase);
          phase = make_phase(2, RT_G1_PAIR_KEY, 1);
          phase.pair = i + 1;
          add_parse(phase, ENC_BATCH_KEY, 1, 1, 0);
          phase.record = i;
          list.push_back(phase);
        end
        for (int i = 0; i < n; i++) begin
          phase = make_phase(1, RT_G2_BATCH_SIG, 1);
          phase.pair = i + 1;
          phase.scalar = 1;
          add_parse(phase, ENC_BATCH_RECORD, 1, 1, 0);
          phase.record = i;
          list.push_back(phase);
          phase = make_phase(2, RT_G1_BATCH_KEY, 1);
          phase.pair = i + 1;
          phase.record = i;
          list.push_back(phase);
          phase = make_phase(0, RT_HASH_MAP, 1);
          phase.xmd = 1;
          phase.record = i;
          list.push_back(phase);
          phase = make_phase(1, RT_G2_CLEAR_PAIR, 1);
          phase.pair = i + 1;
          list.push_back(phase);
        end
        phase = make_phase(1, RT_G2_BATCH_SUM, 1);
        phase.pair = PAIR_SIG;
        list.push_back(phase);
        list.push_back(make_phase(3, RT_PAIR_MILLER, n + 1));
        list.push_back(make_phase(3, RT_PAIR_FINAL, 1));
      end
      default: ;
    endcase
    if (list.size() != 0) list[list.size()-1].last = 1;
  endfunction

  function automatic bit [NumKinds-1:0] kinds_of(ref_phase_t phase);
    bit [NumKinds-1:0] kinds;
    kinds[KindRoutine] = (phase.unit != NoUnit);
    kinds[KindXmd] = phase.xmd;
    kinds[KindParse] = phase.parse;
    kinds[KindOut] = phase.out;
    kinds[KindPages] = (phase.pages != 0);
    kinds[KindScalar] = phase.scalar;
    return kinds;
  endfunction


  // Bytes a job may read: each encoding and record in both passes, and its messages. VERIFY_AGG
  // reads its records and keys a third time, to check every key before it takes pages. A
  // VERIFY_BATCH reads each record with its key and with its signature in pass 1 and in the
  // checks, and alone for its message.
  function automatic longint budget_of(hbv_desc_t d);
    longint key = (d.kfmt == KFMT_AFFINE_TRUSTED) ? 96 : 48;
    longint n = longint'(d.count);
    case (d.opcode)
      OPC_HASH_G2, OPC_HASH_G1: return longint'(d.msg_len);
      OPC_CHECK_G1: return 2 * 48;
      OPC_CHECK_G2: return 2 * 96;
      OPC_VERIFY_FAST: return 2 * (96 + n * key) + longint'(d.msg_len);
      OPC_VERIFY_BATCH: return n * (2 * key + 2 * 96 + 5 * 32 + MSG_MAX_BYTES);
      default: return 2 * 96 + 3 * n * (32 + key) + n * MSG_MAX_BYTES;
    endcase
  endfunction

  // Message of pair record i of a job, as the parser model reports it.
  function automatic logic [AXI_ADDR_W-1:0] record_addr(int id, int i);
    return {32'h5000_0000 + 32'(id), 32'(i) << 12};
  endfunction

  function automatic logic [MSG_LEN_W-1:0] record_len(int id, int i);
    return MSG_LEN_W'((id * 7 + i * 13) % (MSG_MAX_BYTES + 1));
  endfunction

  // JOB RECORDS
  typedef struct {
    hbv_desc_t         desc;
    hbv_status_e       check;         // validation status
    bit                admitted;
    int                ctx;
    int                gen;
    int                phase;
    bit [NumKinds-1:0] accepted;
    bit [NumKinds-1:0] waiting;
    bit                committed;
    hbv_status_e       status;
    longint            commit_cycle;
    bit                no_return;
    int                completions;
    int                flushes;
    bit                budget_seen;
    int                scalars;       // scalar requests taken
    int                scaled_keys;   // RT_G1_BATCH_KEY routines done
  } job_t;

  job_t jobs[MaxJobs];
  ref_phase_t job_phases[MaxJobs][$];
  int submitted = 0;  // descriptors built
  int accepted_desc = 0;  // descriptors taken by the job table
  int completed = 0;
  int pending_valid[$];  // jobs taken and valid, not yet admitted
  int ctx_job[MAX_CONTEXTS];
  longint last_commit_cycle = 0;
  int running_jobs = 0;
  int max_running = 0;
  int errors = 0;
  int test_errors = 0;
  int passed = 0;
  int failed = 0;

  // counters of the covered cases
  int aborts_effective = 0;
  int aborts_late = 0;
  int aborts_unknown = 0;
  int stale_reports = 0;
  int late_reports = 0;
  int routine_failures = 0;
  int report_failures = 0;
  int collisions = 0;
  int aborts_waiting = 0;

  // outcomes of VERIFY_BATCH jobs
  int batch_ok = 0;
  int batch_seed_refused = 0;  // NO_SEED at admission
  int batch_seed_failed = 0;  // NO_SEED from a scalar answer
  int batch_aborted = 0;
  int scalar_requests = 0;
  int scalar_collisions[2] = '{0, 0};  // abort in the cycle of a scalar, a failure
  int scalar_held_aborts = 0;  // aborts while the request waited for the DRBG
  int scalar_pending_aborts = 0;  // aborts while the DRBG held the request
  int batch_page_releases = 0;

  // outcomes of HASH_G1 jobs
  int g1_ok = 0;
  int g1_result_errors = 0;  // BUS_ERROR from the result write
  int g1_aborted[3] = '{0, 0, 0};  // by phase
  int g1_aborts_late = 0;
  int g1_no_constants = 0;

  function automatic void error(string text);
    errors++;
    test_errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // STIMULUS SETTINGS
  int p_start_ready = 70;  // percent
  int p_cpl_ready = 80;
  int delay_min = 5;
  int delay_max = 60;
  int p_routine_fail = 0;  // per mille
  int p_report_fail = 0;
  int p_out_err = 0;
  int p_leg_fail = 0;
  int p_abort = 0;  // per mille per cycle
  int p_unknown_abort = 0;
  int p_stale = 0;
  int p_after_commit = 0;
  int abort_phase_target = -1;  // abort each job once in this phase
  bit collide = 0;  // answers go out when due, with same-cycle aborts
  int p_collide = 0;
  int p_scalar_collide = 0;
  bit hold_completions = 0;
  int idle_lag_max = 20;
  int p_scalar_ready = 70;  // percent
  bit hold_scalar = 0;
  int scalar_delay_min = 5;
  int scalar_delay_max = 60;
  bit drbg_seeded = 1;  // DRBG_STATUS.INSTANTIATED as the job table sees it
  bit drbg_failing = 0;  // every scalar request is answered with a failure
  int p_seed_fail = 0;  // per mille of scalar answers that fail

  // SCHEDULED EVENTS
  typedef enum int {
    EV_BARRIER,
    EV_XMD_DONE,
    EV_PARSE_DONE,
    EV_PARSE_FAIL,
    EV_OUT_DONE,
    EV_PAGE_GRANT,
    EV_RECORD,
    EV_DMA_FAIL,
    EV_LEG_FAIL,
    EV_SCALAR,
    EV_ABORT
  } event_kind_e;
  localparam int NumEventKinds = 11;

  typedef struct {
    longint      due;
    int          ctx;
    int          gen;
    bit          fail;
    hbv_status_e status;
    bit          err;
    logic [7:0]  tag;
    bit          unit_owned;    // dropped by a flush of its context
    int          record;        // EV_RECORD only
    int          job;
    bit          needs_scalar;  // a barrier that waits for the scalar of its context
  } event_t;

  event_t queue[NumEventKinds][$];

  function automatic void schedule(event_kind_e kind, int ctx, int gen, bit fail,
                                   hbv_status_e status, bit err, logic [7:0] tag, int delay);
    event_t e;
    e.due = cycle + longint'(delay);
    e.ctx = ctx;
    e.gen = gen;
    e.fail = fail;
    e.status = status;
    e.err = err;
    e.tag = tag;
    e.unit_owned = (kind != EV_ABORT);
    e.record = 0;
    e.job = -1;
    e.needs_scalar = 0;
    queue[kind].push_back(e);

    // An abort of the same job in the same cycle as this answer.
    if (kind != EV_ABORT && collide && ctx_job[ctx] >= 0 && jobs[ctx_job[ctx]].gen == gen && chance(
            kind == EV_SCALAR ? p_scalar_collide : p_collide
        )) begin
      e.unit_owned = 0;
      e.tag = jobs[ctx_job[ctx]].desc.tag;
      queue[EV_ABORT].push_back(e);
      collisions++;
      if (kind == EV_SCALAR) scalar_collisions[fail]++;
    end
  endfunction

  function automatic int random_delay();
    return $urandom_range(delay_max, delay_min);
  endfunction

  function automatic bit chance(int per_mille);
    return ($urandom_range(999, 0) < per_mille);
  endfunction

  // IDLE MODEL
  // Each unit holds a context from the work it takes until that work answers, or until a
  // flush plus a random lag. The scheduler, operand store, field unit and DMA models hold a
  // context for the whole job.
  bit [IdleVectors-1:0][MAX_CONTEXTS-1:0] active;
  longint release_at[IdleVectors][MAX_CONTEXTS];

  function automatic void hold(int vector, int ctx);
    active[vector][ctx] = 1;
    release_at[vector][ctx] = -1;
  endfunction

  function automatic void release_after(int vector, int ctx, int lag);
    if (active[vector][ctx]) release_at[vector][ctx] = cycle + longint'(lag);
  endfunction

  // REFERENCE COMMIT
  function automatic void commit(int id, hbv_status_e status);
    jobs[id].committed = 1;
    jobs[id].status = status;
    jobs[id].commit_cycle = cycle;
    running_jobs--;
  endfunction

  // Apply one cycle's events to a running job in the priority of the job table rules.
  typedef struct {
    bit          barrier;
    bit          barrier_fail;
    hbv_status_e barrier_status;
    bit          xmd;
    bit          parse;
    bit          out;
    bit          out_err;
    bit          pages;
    bit          dma_fail;
    hbv_status_e dma_status;
    bit          parse_fail;
    hbv_status_e parse_status;
    bit          leg_fail;
    hbv_status_e leg_status;
    bit          scalar;
    bit          seed_fail;
    bit          abort;
  } job_events_t;

  function automatic job_events_t no_events();
    job_events_t ev;
    ev.barrier = 0;
    ev.barrier_fail = 0;
    ev.barrier_status = ST_OK;
    ev.xmd = 0;
    ev.parse = 0;
    ev.out = 0;
    ev.out_err = 0;
    ev.pages = 0;
    ev.dma_fail = 0;
    ev.dma_status = ST_OK;
    ev.parse_fail = 0;
    ev.parse_status = ST_OK;
    ev.leg_fail = 0;
    ev.leg_status = ST_OK;
    ev.scalar = 0;
    ev.seed_fail = 0;
    ev.abort = 0;
    return ev;
  endfunction

  // Returns whether an abort of this cycle matched the job before its point of no return.
  function automatic bit apply_events(int id, job_events_t ev);
    bit [NumKinds-1:0] left;
    bit done;
    ref_phase_t phase;
    bit matched;
    bit hash_g1;
    bit batch;
    if (!jobs[id].admitted || jobs[id].committed) return 0;
    hash_g1 = (jobs[id].desc.opcode == OPC_HASH_G1);
    batch = (jobs[id].desc.opcode == OPC_VERIFY_BATCH);
    phase = job_phases[id][jobs[id].phase];
    left = jobs[id].waiting;
    if (ev.barrier) left[KindRoutine] = 0;
    if (ev.xmd) left[KindXmd] = 0;
    if (ev.parse) left[KindParse] = 0;
    if (ev.out) left[KindOut] = 0;
    if (ev.pages) left[KindPages] = 0;
    if (ev.scalar) left[KindScalar] = 0;
    done = (jobs[id].accepted == kinds_of(phase)) && left == 0;
    matched = ev.abort && !jobs[id].no_return && !(done && phase.no_return);

    if (ev.barrier && ev.barrier_fail) commit(id, ev.barrier_status);
    else if (ev.dma_fail) commit(id, ev.dma_status);
    else if (ev.parse_fail) commit(id, ev.parse_status);
    else if (ev.leg_fail) commit(id, ev.leg_status);
    else if (ev.seed_fail) begin
      commit(id, ST_NO_SEED);
      batch_seed_failed++;
    end else if (ev.out && ev.out_err) begin
      commit(id, ST_BUS_ERROR);
      if (hash_g1) g1_result_errors++;
    end else if (done && phase.last) begin
      commit(id, ST_OK);
      if (hash_g1) g1_ok++;
      if (batch) begin
        batch_ok++;
        if (jobs[id].scalars != int'(jobs[id].desc.count))
          error($sformatf("job %0d ended OK after %0d scalars", id, jobs[id].scalars));
      end
    end else if (matched) begin
      commit(id, ST_ABORTED);
      aborts_effective++;
      if (hash_g1) g1_aborted[jobs[id].phase]++;
      if (batch) batch_aborted++;
    end else begin
      if (ev.barrier && phase.routine == RT_G1_BATCH_KEY && batch) jobs[id].scaled_keys++;
      jobs[id].waiting = left;
      if (done) begin
        if (phase.no_return) jobs[id].no_return = 1;
        jobs[id].phase++;
        jobs[id].accepted = 0;
        jobs[id].waiting  = 0;
      end
    end
    if (ev.abort && !matched) begin
      aborts_late++;
      if (hash_g1) g1_aborts_late++;
    end
    return matched;
  endfunction

  // DESCRIPTORS
  hbv_desc_t submit_queue[$];
  bit [DST_SLOTS-1:0] dst_committed;

  function automatic hbv_desc_t random_desc(int bad_per_mille);
    hbv_desc_t d;
    int pick = $urandom_range(99, 0);
    d = '0;
    if (pick < 28) d.opcode = OPC_HASH_G2;
    else if (pick < 40) d.opcode = OPC_HASH_G1;
    else if (pick < 50) d.opcode = OPC_CHECK_G1;
    else if (pick < 60) d.opcode = OPC_CHECK_G2;
    else if (pick < 74) d.opcode = OPC_VERIFY_FAST;
    else if (pick < 87) d.opcode = OPC_VERIFY_AGG;
    else d.opcode = OPC_VERIFY_BATCH;
    d.tag = 8'($urandom_range(255, 0));
    d.kfmt = 8'($urandom_range(1, 0));
    d.count =
        16'($urandom_range((d.opcode inside {OPC_VERIFY_AGG, OPC_VERIFY_BATCH}) ? 127 : 128, 1));
    d.msg_len = 16'($urandom_range(4096, 0));
    d.dst_slot = 8'($urandom_range(7, 0));
    if (!dst_committed[d.dst_slot[2:0]]) d.dst_slot = 8'd1;
    if (chance(bad_per_mille)) begin
      case ($urandom_range(
          5, 0
      ))
        0: d.opcode = 8'($urandom_range(255, 8));
        1: d.kfmt = 8'($urandom_range(255, 2));
        2: d.count = $urandom_range(1, 0) ? 16'd0 : 16'($urandom_range(65535, 129));
        3: d.msg_len = 16'($urandom_range(65535, 4097));
        4: d.dst_slot = 8'($urandom_range(255, 8));
        default: d.opcode = 8'd0;
      endcase
    end
    return d;
  endfunction

  function automatic void add_desc(hbv_desc_t d);
    int   id = submitted;
    job_t job;
    if (id >= MaxJobs) $fatal(1, "more descriptors than job records");
    d.msg_addr = {32'h1000_0000 + 32'(id), 32'h0000_0000};
    d.key_addr = {32'h2000_0000 + 32'(id), 32'h0000_0040};
    d.sig_addr = {32'h3000_0000 + 32'(id), 32'h0000_0080};
    d.out_addr = {32'h4000_0000 + 32'(id), 32'h0000_00c0};
    job.desc = d;
    job.check = ST_OK;
    job.admitted = 0;
    job.ctx = -1;
    job.gen = 0;
    job.phase = 0;
    job.accepted = 0;
    job.waiting = 0;
    job.committed = 0;
    job.status = ST_OK;
    job.commit_cycle = 0;
    job.no_return = 0;
    job.completions = 0;
    job.flushes = 0;
    job.budget_seen = 0;
    job.scalars = 0;
    job.scaled_keys = 0;
    jobs[id] = job;
    phases_of(d, job_phases[id]);
    submit_queue.push_back(d);
    submitted++;
  endfunction

  // RING MODEL
  // An entry is fetched only while the stage is empty. Its first beat reaches the table as a
  // head pulse, and rest_delay cycles later the rest follows as a descriptor on offer, or as a
  // drop when the head was rejected or a later beat of the entry failed. A passed head that is
  // dropped is fetched again.
  int     rest_delay_min = 1;
  int     rest_delay_max = 6;
  int     p_rest_error = 0;  // per mille of entries with a failing later beat
  int     forced_rest_errors = 0;  // next entries with a failing later beat
  bit     entry_open = 0;  // head sent, entry not yet ended
  bit     entry_head_bad = 0;
  bit     entry_error = 0;
  longint rest_at = 0;
  longint head_cycle = 0;
  int     discards = 0;
  int     head_rejects = 0;
  int     rejected_errors = 0;

  // PER-CYCLE MODEL
  // At the falling edge, DUT outputs and the inputs set for this cycle are what the DUT
  // samples at the next rising edge, so every transfer of this cycle is known here.
  logic [GEN_W-1:0] gen_seen[MAX_CONTEXTS];
  int expect_log[$];
  bit desc_offered = 0;
  bit abort_pending[MaxJobs];
  bit pages_held[MAX_CONTEXTS];

  function automatic int gen_of(int ctx);
    return int'(ctx_gen[ctx*GEN_W+:GEN_W]);
  endfunction

  function automatic int job_at(int ctx, int gen);
    int id = ctx_job[ctx];
    if (id < 0) return -1;
    if (jobs[id].gen != gen) return -1;
    return id;
  endfunction

  task automatic observe_admissions();
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      logic [GEN_W-1:0] g = ctx_gen[c*GEN_W+:GEN_W];
      if (g != gen_seen[c]) begin
        int id;
        if (g != gen_seen[c] + 1'b1) error($sformatf("context %0d generation skipped", c));
        if (c >= int'(Cfg.num_contexts)) error($sformatf("context %0d above the build", c));
        for (int v = 0; v < IdleVectors; v++) begin
          if (!idle[v][c]) error($sformatf("context %0d reused while unit %0d busy", c, v));
        end
        if (ctx_job[c] >= 0 && jobs[ctx_job[c]].flushes != 1)
          error($sformatf("context %0d reused before its flush", c));
        if (pending_valid.size() == 0) begin
          error("admission without a valid descriptor");
        end else begin
          id = pending_valid.pop_front();
          jobs[id].admitted = 1;
          jobs[id].ctx = c;
          jobs[id].gen = int'(g);
          jobs[id].waiting = 0;
          jobs[id].accepted = 0;
          ctx_job[c] = id;
          running_jobs++;
          if (running_jobs > max_running) max_running = running_jobs;
          for (int v = IdleSched; v <= IdleDma; v++) hold(v, c);
        end
        gen_seen[c] = g;
      end
    end
  endtask

  // Check a command against the job's current phase and mark it taken.
  function automatic int take_command(int ctx, int gen, int kind, string what);
    int id = job_at(ctx, gen);
    if (id < 0) begin
      error($sformatf("%s for context %0d generation %0d holds no job", what, ctx, gen));
      return -1;
    end
    if (jobs[id].phase >= job_phases[id].size() || !kinds_of(
            job_phases[id][jobs[id].phase]
        ) [kind] || jobs[id].accepted[kind]) begin
      error($sformatf("%s out of phase for job %0d (phase %0d)", what, id, jobs[id].phase));
      return -1;
    end
    if (jobs[id].flushes != 0) error($sformatf("%s for job %0d after its flush", what, id));
    jobs[id].accepted[kind] = 1;
    jobs[id].waiting[kind]  = 1;
    return id;
  endfunction

  hbv_status_e routine_fails[] = '{ST_NOT_ON_CURVE, ST_NOT_IN_SUBGROUP, ST_INFINITY, ST_BAD_FLAGS};
  hbv_status_e parse_fails  [] = '{ST_BAD_FLAGS, ST_X_OUT_OF_RANGE, ST_INFINITY, ST_BAD_LENGTH};

  task automatic observe_commands();
    // routine starts
    for (int u = 0; u < NumUnits; u++) begin
      if (start_valid[u] && start_ready[u]) begin
        int id = take_command(
            int'(start[u].ctx), int'(start[u].gen), KindRoutine, $sformatf("start of unit %0d", u)
        );
        if (id >= 0) begin
          ref_phase_t phase = job_phases[id][jobs[id].phase];
          bit fail = chance(p_routine_fail);
          if (phase.unit != u || start[u].routine != phase.routine ||
              int'(start[u].count) != phase.routine_count || int'(start[u].pair) != phase.pair ||
              start[u].kfmt_affine != affine_keys(
                  jobs[id].desc
              ))
            error($sformatf(
                  "job %0d start %s to unit %0d, expected %s",
                  id,
                  start[u].routine.name(),
                  u,
                  phase.routine.name()
                  ));
          hold(IdleMap + u, int'(start[u].ctx));
          schedule(EV_BARRIER, int'(start[u].ctx), int'(start[u].gen), fail,
                   routine_fails[$urandom_range(routine_fails.size()-1, 0)], 0, 0, random_delay());
          // the scaled signature waits for its scalar, as the G2 sequencer does
          if (phase.routine == RT_G2_BATCH_SIG) queue[EV_BARRIER][$].needs_scalar = 1;
          if (fail) routine_failures++;
          if (phase.routine inside {RT_G1_SCREEN, RT_G2_SCREEN, RT_G2_SCREEN_N} && chance(
                  p_leg_fail
              ))
            schedule(EV_LEG_FAIL, int'(start[u].ctx), int'(start[u].gen), 1, ST_NOT_ON_CURVE, 0, 0,
                     random_delay());
        end
      end
    end

    // message expansion
    if (xmd_start_valid && xmd_start_ready) begin
      int id = take_command(int'(xmd_start.ctx), int'(xmd_start.gen), KindXmd, "xmd start");
      if (id >= 0) begin
        hbv_desc_t d = jobs[id].desc;
        ref_phase_t phase = job_phases[id][jobs[id].phase];
        logic [AXI_ADDR_W-1:0] addr = d.msg_addr;
        logic [MSG_LEN_W-1:0] len = d.msg_len;
        if (phase.record >= 0) begin
          addr = record_addr(id, phase.record);
          len  = record_len(id, phase.record);
        end
        if (xmd_start.msg_addr != addr || xmd_start.msg_len != len ||
            xmd_start.dst_slot != d.dst_slot[2:0] || xmd_start.g1 != (d.opcode == OPC_HASH_G1))
          error($sformatf("job %0d xmd start fields", id));
        if (!jobs[id].budget_seen) error($sformatf("job %0d xmd start before its budget", id));
        hold(IdleXmd, int'(xmd_start.ctx));
        if (chance(p_report_fail)) begin
          schedule(EV_DMA_FAIL, int'(xmd_start.ctx), int'(xmd_start.gen), 1, $urandom_range(1, 0
                   ) ? ST_BUS_ERROR : ST_BAD_LENGTH, 0, 0, random_delay());
          report_failures++;
        end else begin
          schedule(EV_XMD_DONE, int'(xmd_start.ctx), int'(xmd_start.gen), 0, ST_OK, 0, 0,
                   random_delay());
        end
      end
    end

    // parser
    if (parse_cmd_valid && parse_cmd_ready) begin
      int id = take_command(int'(parse_cmd.ctx), int'(parse_cmd.gen), KindParse, "parse command");
      if (id >= 0) begin
        ref_phase_t phase = job_phases[id][jobs[id].phase];
        hbv_desc_t d = jobs[id].desc;
        logic [AXI_ADDR_W-1:0] addr = phase.parse_sig ? d.sig_addr : d.key_addr;
        int delay = random_delay();
        if (phase.record >= 0) addr = d.key_addr + AXI_ADDR_W'(32 * phase.record);
        if (parse_cmd.enc != phase.enc || parse_cmd.pass2 != phase.pass2 ||
            int'(parse_cmd.count) != phase.parse_count || parse_cmd.slot != 4'd8 ||
            parse_cmd.addr != addr)
          error($sformatf("job %0d parse command fields", id));
        if (phase.record >= 0) begin
          event_t e;
          e = '{
              due: cycle + longint'(delay - $urandom_range(delay < 3 ? delay : 3, 0)),
              ctx: int'(parse_cmd.ctx),
              gen: int'(parse_cmd.gen),
              fail: 0,
              status: ST_OK,
              err: 0,
              tag: 0,
              unit_owned: 1,
              record: phase.record,
              job: id,
              needs_scalar: 0
          };
          queue[EV_RECORD].push_back(e);
        end
        if (!jobs[id].budget_seen) error($sformatf("job %0d parse before its budget", id));
        hold(IdleParse, int'(parse_cmd.ctx));
        if (chance(p_report_fail)) begin
          schedule(EV_PARSE_FAIL, int'(parse_cmd.ctx), int'(parse_cmd.gen), 1,
                   parse_fails[$urandom_range(parse_fails.size()-1, 0)], 0, 0, random_delay());
          report_failures++;
        end else begin
          schedule(EV_PARSE_DONE, int'(parse_cmd.ctx), int'(parse_cmd.gen), 0, ST_OK, 0, 0, delay);
        end
      end
    end

    // result write
    if (out_valid && out_ready) begin
      int id = take_command(int'(out_req.ctx), int'(out_req.gen), KindOut, "result write");
      if (id >= 0) begin
        if (out_req.out_addr != jobs[id].desc.out_addr ||
            out_req.g1 != (jobs[id].desc.opcode == OPC_HASH_G1))
          error($sformatf("job %0d result address or length", id));
        if (!jobs[id].no_return && !jobs[id].committed)
          error($sformatf("job %0d result write before the point of no return", id));
        hold(IdleParse, int'(out_req.ctx));
        if (chance(p_report_fail)) begin
          schedule(EV_DMA_FAIL, int'(out_req.ctx), int'(out_req.gen), 1, ST_BUS_ERROR, 0, 0,
                   random_delay());
          report_failures++;
        end
        schedule(EV_OUT_DONE, int'(out_req.ctx), int'(out_req.gen), 0, ST_OK, chance(p_out_err), 0,
                 random_delay());
      end
    end

    // pool pages, held until the flush of the context
    if (page_req_valid && page_req_ready) begin
      int id = take_command(int'(page_req.ctx), int'(page_req.gen), KindPages, "page request");
      if (id >= 0) begin
        ref_phase_t phase = job_phases[id][jobs[id].phase];
        if (int'(page_req.pages) != phase.pages)
          error($sformatf(
                "job %0d requests %0d pages, expected %0d", id, page_req.pages, phase.pages));
        hold(IdleMap + 3, int'(page_req.ctx));
        pages_held[page_req.ctx] = 1;
        schedule(EV_PAGE_GRANT, int'(page_req.ctx), int'(page_req.gen), 0, ST_OK, 0, 0,
                 random_delay());
      end
    end

    // Scalar requests: one per record, the first after the checks and each later one after the
    // scaled key of the record before it.
    scalar_taken_now = 0;
    if (scalar_req_valid && scalar_req_ready) begin
      int c = int'(scalar_req.ctx);
      int id = take_command(c, int'(scalar_req.gen), KindScalar, "scalar request");
      if (scalar_outstanding[c]) error($sformatf("second scalar request of context %0d", c));
      if (id >= 0) begin
        ref_phase_t phase = job_phases[id][jobs[id].phase];
        bit fail = drbg_failing || chance(p_seed_fail);
        if (phase.record != jobs[id].scalars || jobs[id].scaled_keys != phase.record)
          error($sformatf(
                "job %0d scalar request of record %0d after %0d scalars, %0d scaled keys",
                id,
                phase.record,
                jobs[id].scalars,
                jobs[id].scaled_keys
                ));
        jobs[id].scalars++;
        scalar_requests++;
        scalar_outstanding[c] = 1;
        scalar_taken_now = 1;
        scalar_taken_ctx = c;
        schedule(EV_SCALAR, c, int'(scalar_req.gen), fail, ST_NO_SEED, 0, 0, $urandom_range(
                 scalar_delay_max, scalar_delay_min));
      end
    end

    // budget
    if (budget_valid) begin
      int id = ctx_job[budget_ctx];
      if (id < 0 || jobs[id].budget_seen) error("budget without a new job");
      else begin
        jobs[id].budget_seen = 1;
        if (longint'(budget_bytes) != budget_of(jobs[id].desc))
          error($sformatf(
                "job %0d budget %0d, expected %0d", id, budget_bytes, budget_of(jobs[id].desc)));
      end
    end
  endtask

  // Pick this cycle's event of each kind, drive it, and apply the reference rules.
  event_t driven[NumEventKinds];
  bit driven_valid[NumEventKinds];
  bit scalar_outstanding[MAX_CONTEXTS];  // taken by the DRBG model, not yet answered
  bit scalar_delivered[MAX_CONTEXTS];  // answered and not yet used by the G2 model
  bit scalar_taken_now;
  int scalar_taken_ctx;

  // A parse command reports the message of its record before it completes.
  function automatic bit record_pending(event_t e);
    foreach (queue[EV_RECORD][i]) begin
      if (queue[EV_RECORD][i].ctx == e.ctx && queue[EV_RECORD][i].gen == e.gen) return 1;
    end
    return 0;
  endfunction

  task automatic drive_events();
    for (int k = 0; k < NumEventKinds; k++) begin
      int best = -1;
      driven_valid[k] = 0;
      for (int i = 0; i < queue[k].size(); i++) begin
        if (k == EV_PARSE_DONE && record_pending(queue[k][i])) continue;
        if (k == EV_BARRIER && queue[k][i].needs_scalar && !scalar_delivered[queue[k][i].ctx])
          continue;
        if (queue[k][i].due <= cycle && (best < 0 || queue[k][i].due < queue[k][best].due))
          best = i;
      end
      if (best >= 0 && (collide || $urandom_range(3, 0) != 0)) begin
        driven[k] = queue[k][best];
        driven_valid[k] = 1;
        queue[k].delete(best);
      end
    end

    barrier_valid = driven_valid[EV_BARRIER];
    barrier = '{
        ctx: CTX_W'(driven[EV_BARRIER].ctx),
        fail: driven[EV_BARRIER].fail,
        status: driven[EV_BARRIER].status
    };
    xmd_done_valid = driven_valid[EV_XMD_DONE];
    xmd_done = '{ctx: CTX_W'(driven[EV_XMD_DONE].ctx), gen: GEN_W'(driven[EV_XMD_DONE].gen)};
    parse_done_valid = driven_valid[EV_PARSE_DONE];
    parse_done = '{
        ctx: CTX_W'(driven[EV_PARSE_DONE].ctx),
        gen: GEN_W'(driven[EV_PARSE_DONE].gen)
    };
    parse_fail_valid = driven_valid[EV_PARSE_FAIL];
    parse_fail = '{
        ctx: CTX_W'(driven[EV_PARSE_FAIL].ctx),
        gen: GEN_W'(driven[EV_PARSE_FAIL].gen),
        status: driven[EV_PARSE_FAIL].status
    };
    out_done_valid = driven_valid[EV_OUT_DONE];
    out_done = '{
        ctx: CTX_W'(driven[EV_OUT_DONE].ctx),
        gen: GEN_W'(driven[EV_OUT_DONE].gen),
        err: driven[EV_OUT_DONE].err
    };
    dma_fail_valid = driven_valid[EV_DMA_FAIL];
    dma_fail = '{
        ctx: CTX_W'(driven[EV_DMA_FAIL].ctx),
        gen: GEN_W'(driven[EV_DMA_FAIL].gen),
        status: driven[EV_DMA_FAIL].status
    };
    leg_fail_valid = driven_valid[EV_LEG_FAIL];
    leg_fail = '{
        ctx: CTX_W'(driven[EV_LEG_FAIL].ctx),
        gen: GEN_W'(driven[EV_LEG_FAIL].gen),
        status: driven[EV_LEG_FAIL].status
    };
    record_msg_valid = driven_valid[EV_RECORD];
    record_msg = '{
        ctx: CTX_W'(driven[EV_RECORD].ctx),
        gen: GEN_W'(driven[EV_RECORD].gen),
        msg_addr: record_addr(driven[EV_RECORD].job, driven[EV_RECORD].record),
        msg_len: record_len(driven[EV_RECORD].job, driven[EV_RECORD].record)
    };
    page_grant_valid = driven_valid[EV_PAGE_GRANT];
    page_grant = '{
        ctx: CTX_W'(driven[EV_PAGE_GRANT].ctx),
        gen: GEN_W'(driven[EV_PAGE_GRANT].gen)
    };
    scalar_rsp_valid = driven_valid[EV_SCALAR];
    scalar_rsp = '{
        ctx: CTX_W'(driven[EV_SCALAR].ctx),
        gen: GEN_W'(driven[EV_SCALAR].gen),
        fail: driven[EV_SCALAR].fail,
        scalar: {1'b1, 63'($urandom) << 31 ^ 63'($urandom)}
    };
    abort_valid = driven_valid[EV_ABORT];
    abort_tag = driven[EV_ABORT].tag;
  endtask

  task automatic apply_driven();
    job_events_t ev[MAX_CONTEXTS];
    bit matched = 0;
    for (int c = 0; c < MAX_CONTEXTS; c++) ev[c] = no_events();

    // Unit answers end the unit's hold on the context.
    if (driven_valid[EV_BARRIER]) begin
      int c = driven[EV_BARRIER].ctx;
      ev[c].barrier = 1;
      ev[c].barrier_fail = driven[EV_BARRIER].fail;
      ev[c].barrier_status = driven[EV_BARRIER].status;
      for (int u = 0; u < NumUnits; u++) begin
        if (active[IdleMap+u][c] && !(u == 3 && pages_held[c])) release_after(IdleMap + u, c, 0);
      end
    end
    if (driven_valid[EV_BARRIER] && driven[EV_BARRIER].needs_scalar)
      scalar_delivered[driven[EV_BARRIER].ctx] = 0;
    if (driven_valid[EV_SCALAR]) begin
      int c = driven[EV_SCALAR].ctx;
      if (driven[EV_SCALAR].unit_owned) begin
        scalar_outstanding[c] = 0;
        if (!driven[EV_SCALAR].fail) scalar_delivered[c] = 1;
      end
    end
    if (scalar_taken_now) ev[scalar_taken_ctx].scalar = 1;
    if (driven_valid[EV_XMD_DONE]) release_after(IdleXmd, driven[EV_XMD_DONE].ctx, 0);
    if (driven_valid[EV_PARSE_DONE]) release_after(IdleParse, driven[EV_PARSE_DONE].ctx, 0);
    if (driven_valid[EV_OUT_DONE]) release_after(IdleParse, driven[EV_OUT_DONE].ctx, 0);

    // Reports reach only the job of their own generation.
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      int id = ctx_job[c];
      if (id < 0) continue;
      if (driven_valid[EV_XMD_DONE] && driven[EV_XMD_DONE].ctx == c &&
          driven[EV_XMD_DONE].gen == jobs[id].gen)
        ev[c].xmd = 1;
      if (driven_valid[EV_PARSE_DONE] && driven[EV_PARSE_DONE].ctx == c &&
          driven[EV_PARSE_DONE].gen == jobs[id].gen)
        ev[c].parse = 1;
      if (driven_valid[EV_OUT_DONE] && driven[EV_OUT_DONE].ctx == c &&
          driven[EV_OUT_DONE].gen == jobs[id].gen) begin
        ev[c].out = 1;
        ev[c].out_err = driven[EV_OUT_DONE].err;
      end
      if (driven_valid[EV_PAGE_GRANT] && driven[EV_PAGE_GRANT].ctx == c &&
          driven[EV_PAGE_GRANT].gen == jobs[id].gen)
        ev[c].pages = 1;
      if (driven_valid[EV_DMA_FAIL] && driven[EV_DMA_FAIL].ctx == c &&
          driven[EV_DMA_FAIL].gen == jobs[id].gen) begin
        ev[c].dma_fail   = 1;
        ev[c].dma_status = driven[EV_DMA_FAIL].status;
      end
      if (driven_valid[EV_PARSE_FAIL] && driven[EV_PARSE_FAIL].ctx == c &&
          driven[EV_PARSE_FAIL].gen == jobs[id].gen) begin
        ev[c].parse_fail   = 1;
        ev[c].parse_status = driven[EV_PARSE_FAIL].status;
      end
      if (driven_valid[EV_LEG_FAIL] && driven[EV_LEG_FAIL].ctx == c &&
          driven[EV_LEG_FAIL].gen == jobs[id].gen) begin
        ev[c].leg_fail   = 1;
        ev[c].leg_status = driven[EV_LEG_FAIL].status;
      end
      if (driven_valid[EV_SCALAR] && driven[EV_SCALAR].ctx == c &&
          driven[EV_SCALAR].gen == jobs[id].gen && driven[EV_SCALAR].fail)
        ev[c].seed_fail = 1;
      if (driven_valid[EV_ABORT] && jobs[id].desc.tag == driven[EV_ABORT].tag) begin
        ev[c].abort = 1;
        if (!jobs[id].committed && jobs[id].admitted &&
            jobs[id].phase < job_phases[id].size() &&
            job_phases[id][jobs[id].phase].scalar && jobs[id].accepted[KindScalar] == 0 &&
            scalar_req_valid && int'(scalar_req.ctx) == c)
          scalar_held_aborts++;
        if (!jobs[id].committed && scalar_outstanding[c]) scalar_pending_aborts++;
      end
    end

    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      int id = ctx_job[c];
      if (id < 0) continue;
      if (ev[c].barrier && !jobs[id].committed && !jobs[id].waiting[KindRoutine])
        error($sformatf("model sent a barrier to job %0d that waits for none", id));
      if (apply_events(id, ev[c])) matched = 1;
    end

    // A valid descriptor taken but not yet admitted is aborted before it gets a context.
    if (driven_valid[EV_ABORT]) begin
      for (int i = pending_valid.size() - 1; i >= 0; i--) begin
        int id = pending_valid[i];
        if (jobs[id].desc.tag == driven[EV_ABORT].tag) begin
          running_jobs++;
          commit(id, ST_ABORTED);
          pending_valid.delete(i);
          matched = 1;
          aborts_waiting++;
        end
      end
    end

    if (driven_valid[EV_ABORT] && !matched) begin
      expect_log.push_back(int'(driven[EV_ABORT].tag));
      aborts_unknown++;
    end
  endtask

  task automatic observe_flush();
    if (flush_valid) begin
      int c = int'(flush_ctx);
      int id = ctx_job[c];
      if (id < 0 || !jobs[id].committed) error($sformatf("flush of context %0d before commit", c));
      else jobs[id].flushes++;
      if (id >= 0 && jobs[id].flushes > 1) error($sformatf("job %0d flushed twice", id));
      for (int k = 0; k < NumEventKinds; k++) begin
        for (int i = queue[k].size() - 1; i >= 0; i--) begin
          if (queue[k][i].unit_owned && queue[k][i].ctx == c) queue[k].delete(i);
        end
      end
      if (scalar_req_valid && int'(scalar_req.ctx) == c)
        error($sformatf("flush of context %0d while its scalar request waits", c));
      if (pages_held[c] && id >= 0 && jobs[id].desc.opcode == OPC_VERIFY_BATCH)
        batch_page_releases++;
      pages_held[c] = 0;
      scalar_outstanding[c] = 0;
      scalar_delivered[c] = 0;
      for (int v = 0; v < IdleVectors; v++) release_after(v, c, $urandom_range(idle_lag_max, 0));
    end
  endtask

  task automatic observe_completion();
    if (cpl_valid && cpl_ready) begin
      int id = -1;
      // The ring index names the job among those not yet completed.
      for (int j = completed > 300 ? completed - 300 : 0; j < accepted_desc + int'(entry_open);
           j++) begin
        if (j % RING_ENTRIES == int'(cpl.ring_index) && jobs[j].completions == 0) begin
          id = j;
          break;
        end
      end
      if (id < 0) begin
        error($sformatf("completion for ring index %0d matches no job", cpl.ring_index));
      end else begin
        jobs[id].completions++;
        completed++;
        if (cpl.tag != jobs[id].desc.tag) error($sformatf("job %0d completion tag", id));
        if (!jobs[id].committed) begin
          error($sformatf(
                "job %0d completed (status %0d) before the model committed it", id, cpl.status));
        end else if (cpl.status != 8'(jobs[id].status)) begin
          error($sformatf("job %0d status %0d, expected %s", id, cpl.status, jobs[id].status.name()
                ));
        end
        if (jobs[id].admitted) begin
          if (jobs[id].commit_cycle < last_commit_cycle)
            error($sformatf("job %0d completed out of commit order", id));
          last_commit_cycle = jobs[id].commit_cycle;
        end
      end
    end
  endtask

  task automatic observe_log();
    if (log_valid) begin
      if (expect_log.size() == 0) begin
        error($sformatf("unexpected log entry %0h tag %0h", log_code, log_info));
      end else begin
        int tag = expect_log.pop_front();
        if (log_code != LOG_ABORT_UNKNOWN_TAG || log_info != 24'(tag))
          error($sformatf("log entry %0h %0h, expected tag %0h", log_code, log_info, tag));
      end
    end else if (expect_log.size() != 0) begin
      error("missing log entry for an unknown abort tag");
      expect_log.delete();
    end
  endtask

  // Random aborts, stale and late reports.
  task automatic inject();
    if (chance(p_abort)) begin
      int c = $urandom_range(int'(Cfg.num_contexts) - 1, 0);
      if (ctx_job[c] >= 0) schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, jobs[ctx_job[c]].desc.tag, 0);
    end
    if (chance(p_unknown_abort)) schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, 8'($urandom), 0);
    if (abort_phase_target >= 0) begin
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        int id = ctx_job[c];
        if (id >= 0 && !abort_pending[id] && !jobs[id].committed &&
            jobs[id].phase == abort_phase_target && $urandom_range(
                7, 0
            ) == 0) begin
          abort_pending[id] = 1;
          schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, jobs[id].desc.tag, $urandom_range(30, 0));
        end
      end
    end
    if (chance(p_stale)) begin
      int c = $urandom_range(int'(Cfg.num_contexts) - 1, 0);
      // A past generation, because a later one becomes current once the context is admitted
      // again while the report waits in its queue.
      int g = (gen_of(c) + 16 - $urandom_range(8, 1)) % 16;
      event_kind_e kind = event_kind_e'($urandom_range(EV_SCALAR, EV_DMA_FAIL));
      schedule(kind, c, g, 1, ST_INFINITY, 0, 0, 0);
      // a stale scalar failure takes no request of the DRBG model
      if (kind == EV_SCALAR) queue[EV_SCALAR][queue[EV_SCALAR].size()-1].unit_owned = 0;
      stale_reports++;
    end
    if (chance(p_after_commit)) begin
      int c = $urandom_range(int'(Cfg.num_contexts) - 1, 0);
      int id = ctx_job[c];
      if (id >= 0 && jobs[id].committed && gen_of(c) == jobs[id].gen) begin
        event_t e;
        e = '{
            due: cycle,
            ctx: c,
            gen: jobs[id].gen,
            fail: 1,
            status: ST_NOT_IN_SUBGROUP,
            err: 0,
            tag: 0,
            unit_owned: 0,
            record: 0,
            job: id,
            needs_scalar: 0
        };
        queue[EV_DMA_FAIL].push_back(e);
        late_reports++;
      end
    end
  endtask

  task automatic update_idle();
    for (int v = 0; v < IdleVectors; v++) begin
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        if (active[v][c] && release_at[v][c] >= 0 && cycle >= release_at[v][c]) active[v][c] = 0;
      end
    end
    idle = ~active;
  endtask

  // ring transfers
  task automatic drive_descriptor();
    if (head_valid) begin
      int id = accepted_desc;
      hbv_status_e head;
      // The checks of the first 16 bytes come first in the reference order.
      head = validate(Cfg, submit_queue[0], 1'b1, '1, '1, 1'b1);
      entry_head_bad = head inside {ST_INVALID, ST_BAD_LENGTH};
      head_cycle = cycle;
      if (entry_head_bad) begin
        jobs[id].check = head;
        running_jobs++;  // commit() counts it down
        commit(id, head);
        head_rejects++;
      end
    end
    if (desc_valid && desc_ready) begin
      int id = accepted_desc;
      jobs[id].check =
          validate(Cfg, submit_queue[0], const_locked, const_complete, dst_valid, drbg_seeded);
      if (jobs[id].check == ST_NO_SEED) batch_seed_refused++;
      if (jobs[id].check == ST_NO_CONSTANTS && submit_queue[0].opcode == OPC_HASH_G1)
        g1_no_constants++;
      accepted_desc++;
      void'(submit_queue.pop_front());
      if (jobs[id].check == ST_OK) pending_valid.push_back(id);
      else commit(id, jobs[id].check);
      if (jobs[id].check != ST_OK) running_jobs++;  // commit() counted it down
      desc_offered = 0;
      entry_open = 0;
    end
    if (desc_drop) begin
      entry_open = 0;
      if (entry_head_bad) begin
        accepted_desc++;
        void'(submit_queue.pop_front());
        if (entry_error) rejected_errors++;
      end else begin
        discards++;
      end
    end
  endtask

  task automatic offer_descriptor();
    head_valid = 0;
    desc_drop  = 0;
    if (!entry_open && !stage_busy && submit_queue.size() != 0 && $urandom_range(3, 0) != 0) begin
      head_valid  = 1;
      entry_open  = 1;
      desc        = submit_queue[0];
      desc_index  = RING_IDX_W'(accepted_desc % RING_ENTRIES);
      rest_at     = cycle + longint'($urandom_range(rest_delay_max, rest_delay_min));
      entry_error = (forced_rest_errors > 0) || chance(p_rest_error);
      if (forced_rest_errors > 0) forced_rest_errors--;
    end else if (entry_open && !desc_offered && cycle >= rest_at) begin
      if (entry_error || head_rejected) desc_drop = 1;
      else desc_offered = 1;
    end
    desc_valid = desc_offered;
  endtask

  // The whole cycle, at the falling edge. Tests wait on the rising edge between cycles.
  bit model_on = 0;

  always @(negedge clk) begin
    if (model_on) begin
      cycle++;
      observe_admissions();
      update_idle();
      drive_events();
      for (int u = 0; u < NumUnits; u++) start_ready[u] = ($urandom_range(99, 0) < p_start_ready);
      xmd_start_ready = ($urandom_range(99, 0) < p_start_ready);
      parse_cmd_ready = ($urandom_range(99, 0) < p_start_ready);
      out_ready = ($urandom_range(99, 0) < p_start_ready);
      page_req_ready = ($urandom_range(99, 0) < p_start_ready);
      scalar_req_ready = !hold_scalar && ($urandom_range(99, 0) < p_scalar_ready);
      drbg_instantiated = drbg_seeded;
      cpl_ready = !hold_completions && ($urandom_range(99, 0) < p_cpl_ready);
      offer_descriptor();
      #1;

      // busy covers an offered descriptor and every job not yet drained
      // A rejected head stops counting once its completion is queued, which the model does not
      // see, so only a passed head keeps the table busy for the whole entry.
      if ((head_valid || desc_valid || (entry_open && !entry_head_bad) || running_jobs > 0) &&
          !jobs_busy)
        error("job table not busy");
      if (entry_open && !head_valid && !stage_busy) error("stage empty while its entry is read");

      // transfers of this cycle
      observe_log();
      observe_commands();
      apply_driven();
      observe_completion();
      drive_descriptor();
      observe_flush();
      inject();
    end
  end

  task automatic step();
    @(posedge clk);
  endtask

  // TEST CONTROL
  task automatic wait_all(int limit);
    longint start_cycle = cycle;
    while ((completed < submitted || jobs_busy || entry_open) && cycle - start_cycle < limit)
      step();
    if (completed < submitted)
      error($sformatf("timeout: %0d of %0d completed", completed, submitted));
    repeat (40) step();
  endtask

  task automatic finish_test(string name);
    bit ok = (test_errors == 0);
    // every descriptor has exactly one completion and every admitted job one flush
    for (int j = 0; j < submitted; j++) begin
      if (jobs[j].completions != 1) begin
        ok = 0;
        if (test_errors < 5) $display("ERROR job %0d has %0d completions", j, jobs[j].completions);
      end
      if (jobs[j].admitted && jobs[j].flushes != 1) begin
        ok = 0;
        if (test_errors < 5) $display("ERROR job %0d has %0d flushes", j, jobs[j].flushes);
      end
    end
    if (dut.descriptors_q != dut.completions_q || int'(dut.completions_q) != completed) begin
      ok = 0;
      $display("ERROR %s: job table counted %0d descriptors and %0d completions", name,
               dut.descriptors_q, dut.completions_q);
    end
    if (ok) passed++;
    else failed++;
    $display("%s %s (%0d jobs, cycle %0d)", ok ? "PASS" : "FAIL", name, submitted, cycle);
    test_errors = 0;
  endtask

  function automatic void defaults();
    p_start_ready = 70;
    p_cpl_ready = 80;
    delay_min = 5;
    delay_max = 60;
    p_routine_fail = 0;
    p_report_fail = 0;
    p_out_err = 0;
    p_leg_fail = 0;
    p_abort = 0;
    p_unknown_abort = 0;
    p_stale = 0;
    p_after_commit = 0;
    abort_phase_target = -1;
    collide = 0;
    p_collide = 0;
    p_scalar_collide = 0;
    hold_completions = 0;
    idle_lag_max = 20;
    p_scalar_ready = 70;
    hold_scalar = 0;
    scalar_delay_min = 5;
    scalar_delay_max = 60;
    drbg_seeded = 1;
    drbg_failing = 0;
    p_seed_fail = 0;
    rest_delay_min = 1;
    rest_delay_max = 6;
    p_rest_error = 0;
    forced_rest_errors = 0;
  endfunction

  function automatic hbv_desc_t good_desc(logic [7:0] opcode);
    hbv_desc_t d = '0;
    d.opcode = opcode;
    d.tag = 8'($urandom);
    d.kfmt = KFMT_COMPRESSED;
    d.count = 16'd4;
    d.msg_len = 16'd32;
    d.dst_slot = 8'd1;
    return d;
  endfunction

  // TESTS
  task automatic test_validation();
    hbv_desc_t d;
    logic [7:0] opcodes[7] = '{
        OPC_HASH_G2,
        OPC_VERIFY_FAST,
        OPC_VERIFY_AGG,
        OPC_CHECK_G1,
        OPC_CHECK_G2,
        OPC_HASH_G1,
        OPC_VERIFY_BATCH
    };
    int counts[8] = '{0, 1, 126, 127, 128, 129, 256, 65535};
    int lengths[6] = '{0, 1, 4095, 4096, 4097, 65535};
    defaults();
    foreach (opcodes[i]) begin
      add_desc(good_desc(opcodes[i]));
      d = good_desc(opcodes[i]);
      d.kfmt = 8'd2;
      add_desc(d);
      d.kfmt = 8'd255;
      add_desc(d);
      d = good_desc(opcodes[i]);
      d.kfmt = KFMT_AFFINE_TRUSTED;
      add_desc(d);
      foreach (counts[k]) begin
        d = good_desc(opcodes[i]);
        d.count = 16'(counts[k]);
        add_desc(d);
      end
      foreach (lengths[k]) begin
        d = good_desc(opcodes[i]);
        d.msg_len = 16'(lengths[k]);
        add_desc(d);
      end
      for (int slot = 0; slot < 10; slot++) begin
        d = good_desc(opcodes[i]);
        d.dst_slot = 8'(slot);
        add_desc(d);
      end
      d = good_desc(opcodes[i]);
      d.dst_slot = 8'd255;
      d.msg_len = 16'd5000;
      add_desc(d);
    end
    for (int opcode = 0; opcode < 256; opcode += 7) begin
      add_desc(good_desc(8'(opcode)));
    end
    add_desc(good_desc(8'hff));
    wait_all(200000);
    finish_test("validation");

    // constants unlocked, then both tables whole again
    const_locked   = 1'b0;
    const_complete = '0;
    repeat (3) step();
    foreach (opcodes[i]) begin
      add_desc(good_desc(opcodes[i]));
      d = good_desc(opcodes[i]);
      d.dst_slot = 8'd3;
      add_desc(d);
    end
    wait_all(100000);
    const_locked   = 1'b1;
    const_complete = '1;
    repeat (3) step();
    finish_test("no constants");
  endtask

  // A table locked with one part written serves the jobs of that part alone. A descriptor that
  // fails an earlier check keeps that status.
  task automatic test_constant_parts();
    logic [CONST_PARTS-1:0] parts[3] = '{2'b01, 2'b10, 2'b00};
    logic [7:0] opcodes[7] = '{
        OPC_HASH_G2,
        OPC_VERIFY_FAST,
        OPC_VERIFY_AGG,
        OPC_CHECK_G1,
        OPC_CHECK_G2,
        OPC_HASH_G1,
        OPC_VERIFY_BATCH
    };
    defaults();
    foreach (parts[k]) begin
      int first = submitted;
      const_complete = parts[k];
      repeat (3) step();
      foreach (opcodes[i]) begin
        hbv_desc_t d = good_desc(opcodes[i]);
        add_desc(d);
        d.dst_slot = 8'd3;
        add_desc(d);
        d = good_desc(opcodes[i]);
        d.msg_len = 16'd4097;
        add_desc(d);
      end
      wait_all(10000);
      for (int j = first; j < submitted; j++) begin
        hbv_desc_t d = jobs[j].desc;
        bit g1_part = (d.opcode == OPC_HASH_G1);
        bit uses = d.opcode inside {
          OPC_HASH_G2, OPC_HASH_G1, OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH
        };
        bit early = d.dst_slot == 8'd3 ||
            (d.msg_len > 16'd4096 && !(d.opcode inside {OPC_VERIFY_AGG, OPC_VERIFY_BATCH}));
        bit missing = uses && !parts[k][g1_part?CONST_PART_G1 : CONST_PART_G2];
        if ((jobs[j].status == ST_NO_CONSTANTS) != (missing && !early))
          error(
              $sformatf(
              "job %0d (opcode %0d) with parts %b: %s", j, d.opcode, parts[k], jobs[j].status.name()
              ));
      end
    end
    const_complete = '1;
    repeat (3) step();
    finish_test("constant table parts");
  endtask

  task automatic test_in_flight();
    defaults();
    delay_min   = 300;
    delay_max   = 600;
    max_running = 0;
    for (int i = 0; i < 40; i++) add_desc(good_desc(OPC_HASH_G2));
    wait_all(200000);
    if (max_running != int'(Cfg.num_contexts)) begin
      error($sformatf("at most %0d jobs in flight, expected %0d", max_running, Cfg.num_contexts));
    end
    finish_test("sixteen in flight");
  endtask

  task automatic test_abort_phases();
    logic [7:0] opcodes[7] = '{
        OPC_HASH_G2,
        OPC_HASH_G1,
        OPC_CHECK_G1,
        OPC_CHECK_G2,
        OPC_VERIFY_FAST,
        OPC_VERIFY_AGG,
        OPC_VERIFY_BATCH
    };
    int late_before = aborts_late;
    int effect_before = aborts_effective;
    for (int phase = 0; phase < 10; phase++) begin
      defaults();
      abort_phase_target = phase;
      foreach (opcodes[i]) begin
        for (int j = 0; j < 6; j++) begin
          hbv_desc_t d = good_desc(opcodes[i]);
          d.kfmt = 8'(j % 2);
          add_desc(d);
        end
      end
      wait_all(200000);
    end
    if (aborts_late == late_before) error("no abort after the point of no return");
    if (aborts_effective == effect_before) error("no abort took effect");
    finish_test("abort in every phase");
  endtask

  // HASH_G1 through its phases: result writes that end in an error response, and aborts in
  // every phase, those of the result write after the point of no return.
  task automatic test_hash_g1();
    int ok_before = g1_ok;
    int errors_before = g1_result_errors;
    int late_before = g1_aborts_late;
    int aborted_before[3] = g1_aborted;
    for (int phase = 0; phase < 3; phase++) begin
      defaults();
      p_out_err = 250;
      abort_phase_target = phase;
      for (int i = 0; i < 40; i++) begin
        hbv_desc_t d = good_desc((i % 4 == 3) ? OPC_HASH_G2 : OPC_HASH_G1);
        d.msg_len = 16'($urandom_range(4096, 0));
        add_desc(d);
      end
      wait_all(10000);
    end
    if (g1_ok == ok_before) error("no HASH_G1 committed OK");
    if (g1_result_errors == errors_before) error("no HASH_G1 result write ended in BUS_ERROR");
    if (g1_aborted[0] == aborted_before[0] || g1_aborted[1] == aborted_before[1])
      error("no HASH_G1 aborted before its point of no return");
    if (g1_aborted[2] != aborted_before[2]) error("a HASH_G1 aborted after its point of no return");
    if (g1_aborts_late == late_before) error("no abort met a HASH_G1 during its result write");
    finish_test("hash to G1");
  endtask

  task automatic test_waiting_abort();
    int waiting_before = aborts_waiting;
    defaults();
    delay_min = 300;
    delay_max = 400;
    for (int i = 0; i < 18; i++) begin
      hbv_desc_t d = good_desc(OPC_HASH_G2);
      d.tag = 8'(8'h40 + i);
      add_desc(d);
    end
    repeat (150) step();
    if (pending_valid.size() != 1) error("no descriptor waits for a context");
    schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, 8'h50, 0);
    repeat (10) step();
    if (aborts_waiting != waiting_before + 1) error("the waiting descriptor was not aborted");
    wait_all(200000);
    finish_test("abort of a descriptor waiting for a context");
  endtask

  task automatic test_collisions();
    int late_before = aborts_late;
    defaults();
    collide = 1;
    p_collide = 250;
    p_routine_fail = 100;
    p_report_fail = 100;
    p_out_err = 200;
    for (int i = 0; i < 300; i++) add_desc(random_desc(0));
    wait_all(400000);
    if (collisions == 0 || aborts_late == late_before) error("no abort met another event");
    finish_test("abort against other events");
  endtask

  task automatic test_unknown_abort();
    int unknown_before = aborts_unknown;
    defaults();
    for (int i = 0; i < 8; i++) begin
      hbv_desc_t d = good_desc(OPC_HASH_G2);
      d.tag = 8'(i);
      add_desc(d);
    end
    for (int i = 0; i < 100; i++) begin
      step();
      if (i % 10 == 0) schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, 8'(8'hf0 + i / 10), 0);
    end
    wait_all(100000);
    if (aborts_unknown - unknown_before < 10) error("unknown tags were not all counted");
    finish_test("abort of an unknown tag");
  endtask

  task automatic test_stale_reports();
    int stale_before = stale_reports;
    int late_before = late_reports;
    defaults();
    p_stale = 100;
    p_after_commit = 300;
    idle_lag_max = 60;
    for (int i = 0; i < 200; i++) add_desc(random_desc(0));
    wait_all(400000);
    if (stale_reports == stale_before || late_reports == late_before)
      error("stale or late reports were not sent");
    finish_test("stale and late reports");
  endtask

  task automatic test_backpressure();
    int admitted_before;
    int admitted_after;
    defaults();
    delay_min = 2;
    delay_max = 10;
    hold_completions = 1;
    for (int i = 0; i < 60; i++) add_desc(good_desc(OPC_CHECK_G2));
    repeat (3000) step();
    admitted_before = 0;
    for (int j = 0; j < submitted; j++) if (jobs[j].admitted) admitted_before++;
    repeat (1000) step();
    admitted_after = 0;
    for (int j = 0; j < submitted; j++) if (jobs[j].admitted) admitted_after++;
    if (admitted_after != admitted_before) error("a context was reused while the ring was full");
    if (!jobs_busy) error("contexts released while their completions wait");
    hold_completions = 0;
    wait_all(200000);
    finish_test("full completion ring");
  endtask


  // FIRST BEAT OF THE ENTRY
  // A head that fails its checks completes while the rest of its entry is held, and its stage
  // stays taken until the entry ends. A passed head is out of reach of an abort until its rest
  // arrives. A later-beat error drops a passed head, which is read again and completes once, and
  // leaves a rejected head its one completion.
  longint case_start = 0;
  longint case_limit = 0;
  string  case_name = "";

  always @(posedge clk) begin
    if (case_limit != 0 && cycle - case_start > case_limit) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: %s ran past %0d cycles", case_name, case_limit);
    end
  end

  task automatic arm_case(string name, longint limit);
    case_name  = name;
    case_start = cycle;
    case_limit = limit;
  endtask

  task automatic wait_completed(int count, int limit, string what);
    int n = 0;
    while (completed < count && n < limit) begin
      step();
      n++;
    end
    if (completed < count) error($sformatf("%s: no completion within %0d cycles", what, limit));
  endtask

  task automatic test_head_checks();
    hbv_desc_t d;
    int base;
    int discards_before = discards;
    int rejects_before = head_rejects;
    int errors_before = rejected_errors;
    int unknown_before = aborts_unknown;
    defaults();
    p_cpl_ready = 100;
    wait_all(1000);

    // failing heads, each with the rest of its entry held for 2,000 cycles
    rest_delay_min = 2000;
    rest_delay_max = 2000;
    for (int i = 0; i < 3; i++) begin
      d = good_desc(i == 0 ? OPC_HASH_G2 : i == 1 ? OPC_HASH_G1 : OPC_VERIFY_FAST);
      d.msg_len = (i == 2) ? 16'hffff : 16'd4097;
      add_desc(d);
      base = completed;
      wait_completed(base + 1, 100, "rejected head");
      if (cycle - head_cycle > 10)
        error($sformatf("rejected head completed %0d cycles after it", cycle - head_cycle));
      if (!entry_open || !stage_busy) error("stage freed before its rejected entry ended");
      wait_all(3000);
    end
    d = good_desc(OPC_VERIFY_AGG);
    d.count = 16'd128;
    add_desc(d);
    wait_completed(completed + 1, 100, "count out of range");
    wait_all(3000);

    // a passed head waits for its rest, and an abort of its tag meanwhile logs an unknown tag
    d = good_desc(OPC_HASH_G2);
    d.tag = 8'h77;
    add_desc(d);
    repeat (100) step();
    if (!entry_open || completed != submitted - 1) error("passed head not waiting for its rest");
    schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, 8'h77, 0);
    repeat (10) step();
    if (aborts_unknown != unknown_before + 1) error("abort reached a descriptor being read");
    wait_all(6000);

    // later-beat errors on a passed head and on a rejected head
    rest_delay_min = 1;
    rest_delay_max = 6;
    forced_rest_errors = 1;
    add_desc(good_desc(OPC_CHECK_G2));
    wait_all(3000);
    d = good_desc(OPC_HASH_G2);
    d.msg_len = 16'd5000;
    forced_rest_errors = 1;
    add_desc(d);
    wait_all(3000);
    if (discards != discards_before + 1) error("passed head not dropped on a later-beat error");
    if (rejected_errors != errors_before + 1) error("no later-beat error after a rejected head");
    if (head_rejects != rejects_before + 5) error("heads not rejected from their first beat");
    finish_test("checks from the first beat");
  endtask

  // VERIFY_BATCH
  function automatic hbv_desc_t batch_desc(int records, int kfmt);
    hbv_desc_t d = good_desc(OPC_VERIFY_BATCH);
    d.count = 16'(records);
    d.kfmt  = 8'(kfmt);
    return d;
  endfunction

  function automatic int count_status(int first, logic [7:0] opcode, hbv_status_e status);
    int total = 0;
    for (int j = first; j < submitted; j++) begin
      if (jobs[j].desc.opcode == opcode && jobs[j].committed && jobs[j].status == status) total++;
    end
    return total;
  endfunction

  // NO_SEED comes after every other descriptor check and touches no other opcode.
  task automatic test_batch_validation();
    int first = submitted;
    int refused_before = batch_seed_refused;
    hbv_desc_t d;
    logic [7:0] others[6] = '{
        OPC_HASH_G2,
        OPC_VERIFY_FAST,
        OPC_VERIFY_AGG,
        OPC_CHECK_G1,
        OPC_CHECK_G2,
        OPC_HASH_G1
    };
    int counts[5] = '{0, 1, 127, 128, 65535};
    defaults();
    drbg_seeded = 0;
    repeat (3) step();
    for (int kfmt = 0; kfmt < 4; kfmt++) add_desc(batch_desc(3, kfmt));
    foreach (counts[k]) add_desc(batch_desc(counts[k], 0));
    for (int slot = 0; slot < 10; slot++) begin
      d = batch_desc(2, 1);
      d.dst_slot = 8'(slot);
      add_desc(d);
    end
    d = batch_desc(2, 0);
    d.msg_len = 16'd5000;  // not a field of VERIFY_BATCH
    add_desc(d);
    foreach (others[i]) add_desc(good_desc(others[i]));
    wait_all(100000);
    // slots 3 and 6 are not committed, and 8 and 9 do not exist
    if (count_status(first, OPC_VERIFY_BATCH, ST_NO_SEED) != 11)
      error($sformatf(
            "%0d VERIFY_BATCH jobs ended NO_SEED, expected 11",
            count_status(
                first, OPC_VERIFY_BATCH, ST_NO_SEED
            )
            ));
    if (count_status(first, OPC_VERIFY_BATCH, ST_INVALID) != 5)
      error("kfmt and count refusals of VERIFY_BATCH");
    if (count_status(first, OPC_VERIFY_BATCH, ST_BAD_DST) != 4)
      error("DST refusals of VERIFY_BATCH");
    if (batch_seed_refused - refused_before != 11)
      error("NO_SEED refusals counted by the reference");

    // the constants check comes first
    const_locked = 1'b0;
    repeat (3) step();
    add_desc(batch_desc(2, 0));
    wait_all(10000);
    const_locked = 1'b1;
    drbg_seeded  = 1;
    repeat (3) step();
    if (jobs[submitted-1].status != ST_NO_CONSTANTS) error("NO_SEED ahead of NO_CONSTANTS");

    // seeded again: the same descriptors run
    first = submitted;
    for (int kfmt = 0; kfmt < 2; kfmt++) add_desc(batch_desc(3, kfmt));
    wait_all(100000);
    if (count_status(first, OPC_VERIFY_BATCH, ST_OK) != 2) error("VERIFY_BATCH after the seed");
    finish_test("VERIFY_BATCH validation and NO_SEED");
  endtask

  // Phase sequence of 1, 2, 9 and 127 records with both key formats, one scalar per record,
  // and the pages of every batch of two records or more released by its flush.
  task automatic test_batch_phases();
    int first = submitted;
    int ok_before = batch_ok;
    int requests_before = scalar_requests;
    int releases_before = batch_page_releases;
    int records[3] = '{1, 2, 9};
    int jobs_with_pages = 0;
    int scalars_expected = 0;
    defaults();
    foreach (records[k]) begin
      for (int kfmt = 0; kfmt < 2; kfmt++) begin
        for (int i = 0; i < 3; i++) begin
          add_desc(batch_desc(records[k], kfmt));
          scalars_expected += records[k];
          if (records[k] > 1) jobs_with_pages++;
        end
      end
    end
    add_desc(batch_desc(127, 1));
    scalars_expected += 127;
    jobs_with_pages++;
    wait_all(200000);
    if (batch_ok - ok_before != 19) error($sformatf("%0d of 19 batches OK", batch_ok - ok_before));
    if (scalar_requests - requests_before != scalars_expected)
      error($sformatf(
            "%0d scalar requests, expected %0d", scalar_requests - requests_before, scalars_expected
            ));
    if (batch_page_releases - releases_before != jobs_with_pages)
      error($sformatf(
            "%0d batches released pages, expected %0d",
            batch_page_releases - releases_before,
            jobs_with_pages
            ));
    for (int j = first; j < submitted; j++) begin
      if (jobs[j].scalars != int'(jobs[j].desc.count))
        error($sformatf(
              "job %0d took %0d scalars for %0d records", j, jobs[j].scalars, jobs[j].desc.count));
    end
    finish_test("VERIFY_BATCH phases");
  endtask

  // While the DRBG is not instantiated every answer is a failure. Each batch ends NO_SEED at its
  // first scalar, is drained and gives back its pages, and a VERIFY_AGG behind it completes.
  task automatic test_batch_seed_fail();
    int first = submitted;
    int failed_before = batch_seed_failed;
    int releases_before = batch_page_releases;
    int records[4] = '{1, 2, 9, 127};
    int batches = 0;
    int jobs_with_pages = 0;
    defaults();
    drbg_failing = 1;
    foreach (records[k]) begin
      for (int kfmt = 0; kfmt < 2; kfmt++) begin
        add_desc(batch_desc(records[k], kfmt));
        batches++;
        if (records[k] > 1) jobs_with_pages++;
      end
    end
    for (int i = 0; i < 4; i++) begin
      hbv_desc_t d = good_desc(OPC_VERIFY_AGG);
      d.count = 16'd17;
      add_desc(d);
    end
    wait_all(100000);
    if (batch_seed_failed - failed_before != batches)
      error($sformatf("%0d of %0d batches ended NO_SEED", batch_seed_failed - failed_before, batches
            ));
    if (count_status(first, OPC_VERIFY_BATCH, ST_NO_SEED) != batches)
      error("completions of NO_SEED batches");
    if (count_status(first, OPC_VERIFY_AGG, ST_OK) != 4) error("VERIFY_AGG behind the batches");
    if (batch_page_releases - releases_before != jobs_with_pages)
      error("pages of a NO_SEED batch not released by its flush");
    for (int j = first; j < submitted; j++) begin
      if (jobs[j].desc.opcode == OPC_VERIFY_BATCH && jobs[j].scalars != 1)
        error($sformatf("job %0d took %0d scalars before NO_SEED", j, jobs[j].scalars));
    end

    // failures now and then among good scalars
    defaults();
    p_seed_fail = 150;
    for (int i = 0; i < 24; i++) add_desc(batch_desc($urandom_range(12, 1), i % 2));
    wait_all(200000);
    finish_test("VERIFY_BATCH scalar failure");
  endtask

  // Abort while the request waits for the DRBG to take it (the job commits at once, and its
  // flush follows the take), while the DRBG holds it, and in the cycle of its answer.
  task automatic test_batch_abort();
    int held_before = scalar_held_aborts;
    int pending_before = scalar_pending_aborts;
    int id;
    longint limit;
    defaults();
    hold_scalar = 1;
    for (int i = 0; i < 4; i++) begin
      hbv_desc_t d = batch_desc(2, i % 2);
      d.tag = 8'(8'h60 + i);
      add_desc(d);
    end
    limit = cycle + 20000;
    while (!scalar_req_valid && cycle < limit) step();
    if (!scalar_req_valid) error("no scalar request waits");
    id = ctx_job[scalar_req.ctx];
    schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, jobs[id].desc.tag, 0);
    repeat (200) step();
    if (scalar_held_aborts != held_before + 1) error("abort did not meet a waiting request");
    if (!jobs[id].committed || jobs[id].status != ST_ABORTED || jobs[id].completions != 1)
      error($sformatf("job %0d not completed ABORTED while its request waits", id));
    if (jobs[id].flushes != 0) error($sformatf("job %0d flushed before its request was taken", id));
    hold_scalar = 0;
    wait_all(100000);

    scalar_delay_min = 800;
    scalar_delay_max = 900;
    for (int i = 0; i < 4; i++) begin
      hbv_desc_t d = batch_desc(3, i % 2);
      d.tag = 8'(8'h70 + i);
      add_desc(d);
    end
    limit = cycle + 20000;
    id = -1;
    while (id < 0 && cycle < limit) begin
      step();
      for (int c = 0; c < MAX_CONTEXTS; c++) if (scalar_outstanding[c]) id = ctx_job[c];
    end
    if (id < 0) error("no scalar request held by the DRBG");
    else schedule(EV_ABORT, 0, 0, 0, ST_OK, 0, jobs[id].desc.tag, 0);
    wait_all(100000);
    if (scalar_pending_aborts == pending_before) error("abort did not meet a held request");
    if (id >= 0 && jobs[id].status != ST_ABORTED) error("held request's job not ABORTED");

    defaults();
    collide = 1;
    p_scalar_collide = 300;
    p_seed_fail = 500;
    for (int i = 0; i < 60; i++) add_desc(batch_desc($urandom_range(4, 1), i % 2));
    wait_all(200000);
    if (scalar_collisions[0] == 0 || scalar_collisions[1] == 0)
      error("no abort in the cycle of a scalar and of a failure");
    finish_test("VERIFY_BATCH abort at the scalar request");
  endtask

  int oldest = 0;

  function automatic int oldest_open();
    while (oldest < submitted && jobs[oldest].completions != 0) oldest++;
    return oldest;
  endfunction

  task automatic test_random(int count);
    defaults();
    p_start_ready = 60;
    p_cpl_ready = 70;
    delay_min = 1;
    delay_max = 40;
    p_routine_fail = 40;
    p_report_fail = 30;
    p_out_err = 80;
    p_leg_fail = 60;
    p_abort = 6;
    p_unknown_abort = 2;
    p_stale = 10;
    p_after_commit = 30;
    p_scalar_ready = 60;
    p_seed_fail = 20;
    p_rest_error = 10;
    for (int i = 0; i < count; i++) begin
      add_desc(random_desc(100));
      if (i % 500 == 250) begin
        // a burst of ring back-pressure
        hold_completions = 1;
        repeat (400) step();
        hold_completions = 0;
      end
      // A long VERIFY_AGG must not see its ring index reused by later descriptors.
      while (submit_queue.size() > 20 || submitted - oldest_open() > 240) step();
    end
    wait_all(1000000);
    finish_test("random");
  endtask

  initial begin
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      ctx_job[c] = -1;
      gen_seen[c] = '0;
      pages_held[c] = 0;
    end
    active = '0;
    idle = '1;
    head_valid = 0;
    desc_valid = 0;
    desc_drop = 0;
    desc = '0;
    desc_index = '0;
    cpl_ready = 0;
    abort_valid = 0;
    abort_tag = 0;
    start_ready = '0;
    barrier_valid = 0;
    barrier = '0;
    dma_fail_valid = 0;
    dma_fail = '0;
    parse_fail_valid = 0;
    parse_fail = '0;
    leg_fail_valid = 0;
    leg_fail = '0;
    xmd_start_ready = 0;
    xmd_done_valid = 0;
    xmd_done = '0;
    parse_cmd_ready = 0;
    parse_done_valid = 0;
    parse_done = '0;
    out_ready = 0;
    out_done_valid = 0;
    out_done = '0;
    page_req_ready = 0;
    record_msg_valid = 0;
    record_msg = '0;
    page_grant_valid = 0;
    page_grant = '0;
    scalar_req_ready = 0;
    scalar_rsp_valid = 0;
    scalar_rsp = '0;
    drbg_instantiated = 1;
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      scalar_outstanding[c] = 0;
      scalar_delivered[c]   = 0;
    end
    const_locked = 1;
    const_complete = '1;
    dst_committed = 8'b1011_0111;
    dst_valid = dst_committed;

    repeat (5) @(negedge clk);
    rst_n = 1;
    for (int c = 0; c < MAX_CONTEXTS; c++) gen_seen[c] = ctx_gen[c*GEN_W+:GEN_W];
    model_on = 1;

    test_validation();
    test_constant_parts();
    test_in_flight();
    test_abort_phases();
    test_hash_g1();
    test_unknown_abort();
    test_collisions();
    test_waiting_abort();
    test_stale_reports();
    test_backpressure();
    arm_case("checks from the first beat", 20_000);
    test_head_checks();
    case_limit = 0;
    test_batch_validation();
    test_batch_phases();
    test_batch_seed_fail();
    test_batch_abort();
    test_random(RandomJobs);

    // reduced builds
    wait (build_done == '1);
    foreach (build_errors[i]) begin
      string name;
      name = (i == 0) ? "build without pairing" : "build without G1";
      if (build_errors[i] == 0) passed++;
      else failed++;
      $display("%s %s", (build_errors[i] == 0) ? "PASS" : "FAIL", name);
    end

    $display("max jobs in flight %0d, aborts taking effect %0d, after the point of no return %0d",
             max_running, aborts_effective, aborts_late);
    $display("unknown tags %0d, stale reports %0d, reports after commit %0d", aborts_unknown,
             stale_reports, late_reports);
    $display("routine failures %0d, reported failures %0d, aborts meeting other events %0d",
             routine_failures, report_failures, collisions);
    $display("aborts of descriptors waiting for a context %0d", aborts_waiting);
    $display("heads rejected %0d, passed heads dropped %0d, %s %0d", head_rejects, discards,
             "later-beat errors after a rejection", rejected_errors);
    $display("HASH_G1: OK %0d, result write errors %0d, aborted %0d/%0d/%0d by phase, %s %0d",
             g1_ok, g1_result_errors, g1_aborted[0], g1_aborted[1], g1_aborted[2],
             "aborts after the point of no return", g1_aborts_late);
    $display("HASH_G1 refused for missing constants %0d", g1_no_constants);
    $display("VERIFY_BATCH: OK %0d, NO_SEED at admission %0d and from a scalar %0d, aborted %0d",
             batch_ok, batch_seed_refused, batch_seed_failed, batch_aborted);
    $display("scalar requests %0d, aborts meeting a scalar %0d and a failure %0d", scalar_requests,
             scalar_collisions[0], scalar_collisions[1]);
    $display("aborts of a waiting request %0d, of a request held by the DRBG %0d",
             scalar_held_aborts, scalar_pending_aborts);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "job table tests failed");
    $finish;
  end

  // REDUCED BUILDS
  logic [1:0] build_done;
  int build_errors[2];

  tb_jobs_build #(
      .Cfg(HBV_CFG_NO_PAIRING)
  ) u_no_pairing (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (build_done[0]),
      .errors_o(build_errors[0])
  );

  // Without G1 the table is locked with the G2 part alone, so a HASH_G1 that passed the opcode
  // check would end NO_CONSTANTS instead of INVALID.
  tb_jobs_build #(
      .Cfg(HBV_CFG_NO_G1),
      .ConstComplete(2'b01)
  ) u_no_g1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (build_done[1]),
      .errors_o(build_errors[1])
  );

  // WATCHDOG
  // The whole run takes about 245,000 cycles, and a hang stops at 500,000.
  initial begin
    repeat (500_000) @(posedge clk);
    $display("ERROR watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule

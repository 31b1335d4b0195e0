// Unit testbench of hbv_drbg against the generate streams of the model.
module tb_drbg;

  import hbv_pkg::*;

  localparam hbv_cfg_t Cfg = HBV_CFG_DEFAULT;
  localparam int Contexts = Cfg.num_contexts;
  localparam logic [31:0] NoLimit = 32'hffff_ffff;
  localparam int CallCycles = 1_000;  // one generate call takes about 800
  localparam int CommandCycles = 3_000;  // INSTANTIATE with its self-test takes about 2,400
  localparam int AnswerCycles = 40;  // failure answers of up to 16 waiting requests
  localparam int RandomCalls = 60;
  localparam logic [SCALAR_W-1:0] ScalarTop = {1'b1, {(SCALAR_W - 1) {1'b0}}};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  logic                         cmd_valid;
  hbv_drbg_cmd_t                cmd;
  logic             [     31:0] interval;
  hbv_drbg_status_t             status;
  logic                         event_valid;
  hbv_drbg_event_e              event_kind;
  logic                         req_valid;
  logic                         req_ready;
  hbv_scalar_req_t              req;
  logic                         flush_valid;
  logic             [CTX_W-1:0] flush_ctx;
  logic                         rsp_valid;
  hbv_scalar_rsp_t              rsp;

  hbv_drbg #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .interval_i   (interval),
      .status_o     (status),
      .event_valid_o(event_valid),
      .event_o      (event_kind),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp)
  );

  // EXPECTED STREAM
  typedef struct {
    byte          kind;
    logic [255:0] value;  // entropy input or Hashgen block
    logic [127:0] nonce;
  } item_t;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
  } request_t;

  string                   vector_dir;
  item_t                   items             [       $];
  int                      check_pos;
  int                      issue_pos;
  logic                    allow_leftover;

  // CHECKER STATE
  longint                  cycle = 0;
  int                      errors;
  int                      answers;
  int                      fails;
  int                      calls;
  int                      stale_calls;
  int                      reseed_events;
  int                      selftest_events;
  request_t                arrival           [       $];
  logic                    owed              [Contexts];
  logic     [   GEN_W-1:0] next_gen          [Contexts];
  longint                  request_cycle     [Contexts];
  logic                    running;
  request_t                running_req;
  logic                    running_flushed;
  logic                    scalar_due;
  logic     [SCALAR_W-1:0] due_scalar;
  logic                    prev_instantiated;
  longint                  latency_min;
  longint                  latency_max;
  longint                  cmd_issue_cycle;
  longint                  cmd_cycles;
  longint                  first_call_cycle;
  longint                  last_call_cycle;

  function automatic void fail_check(string what);
    errors++;
    $display("cycle %0d: %s", cycle, what);
  endfunction

  function automatic item_t take_item(byte kind);
    item_t it;
    it.kind  = 8'd0;
    it.value = '0;
    it.nonce = '0;
    if (check_pos >= items.size()) begin
      fail_check($sformatf("%c beyond the expected stream", kind));
      return it;
    end
    it = items[check_pos];
    check_pos++;
    if (it.kind != kind) fail_check($sformatf("%c where the stream has %c", kind, it.kind));
    return it;
  endfunction

  function automatic void load_vectors(string name);
    int    fd;
    string kind;
    item_t it;
    items.delete();
    check_pos = 0;
    issue_pos = 0;
    fd = $fopen({vector_dir, "/", name, ".vec"}, "r");
    if (fd == 0) begin
      fail_check($sformatf("cannot open %s/%s.vec", vector_dir, name));
      return;
    end
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      it.kind  = kind.getc(0);
      it.value = '0;
      it.nonce = '0;
      if ((kind == "I") || (kind == "F")) void'($fscanf(fd, "%h %h", it.value, it.nonce));
      else if ((kind == "R") || (kind == "B")) void'($fscanf(fd, "%h", it.value));
      items.push_back(it);
    end
    $fclose(fd);
  endfunction

  function automatic void clear_checker();
    arrival.delete();
    for (int k = 0; k < Contexts; k++) owed[k] = 1'b0;
    running = 1'b0;
    running_flushed = 1'b0;
    scalar_due = 1'b0;
    prev_instantiated = 1'b0;
  endfunction

  // CHECKER
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear_checker();
    end else begin
      // Answers
      if (scalar_due && !(rsp_valid && !rsp.fail && (rsp.scalar == due_scalar))) begin
        fail_check("the scalar of a call is missing or wrong");
      end
      if (rsp_valid) begin
        answers++;
        if (rsp.fail) begin
          fails++;
          if (prev_instantiated) fail_check("failure answered while instantiated");
        end else if (!scalar_due) begin
          fail_check("scalar without a generate call");
        end
        if (arrival.size() == 0) begin
          fail_check($sformatf("answer to ctx %0d without a request", rsp.ctx));
        end else begin
          if ((rsp.ctx != arrival[0].ctx) || (rsp.gen != arrival[0].gen)) begin
            fail_check($sformatf(
                       "answer to ctx %0d gen %0d, oldest request ctx %0d gen %0d",
                       rsp.ctx,
                       rsp.gen,
                       arrival[0].ctx,
                       arrival[0].gen
                       ));
          end
          if (rsp.ctx == arrival[0].ctx) begin
            if (latency_min < 0 || cycle - request_cycle[rsp.ctx] < latency_min) begin
              latency_min = cycle - request_cycle[rsp.ctx];
            end
            if (cycle - request_cycle[rsp.ctx] > latency_max) begin
              latency_max = cycle - request_cycle[rsp.ctx];
            end
          end
          owed[arrival[0].ctx] = 1'b0;
          void'(arrival.pop_front());
        end
      end
      scalar_due = 1'b0;

      // Generate calls and flushes
      if (u_dut.call_start) begin
        if (running) fail_check("call started during a call");
        if (arrival.size() == 0) begin
          fail_check("call without a request");
        end else begin
          running = 1'b1;
          running_req = arrival[0];
          running_flushed = 1'b0;
        end
      end

      if (flush_valid) begin
        for (int i = arrival.size() - 1; i >= 0; i--) begin
          if (arrival[i].ctx == flush_ctx) arrival.delete(i);
        end
        if (running && (running_req.ctx == flush_ctx)) running_flushed = 1'b1;
      end

      if (u_dut.call_done) begin
        item_t it;
        it = take_item("B");
        calls++;
        if (first_call_cycle < 0) first_call_cycle = cycle;
        last_call_cycle = cycle;
        if (u_dut.call_block != it.value) begin
          fail_check($sformatf("call %0d block %h, model %h", calls, u_dut.call_block, it.value));
        end
        if (!running) fail_check("call ended without a start");
        if (u_dut.call_stale != running_flushed) begin
          fail_check($sformatf(
                     "call of ctx %0d stale %0d, withdrawn %0d",
                     running_req.ctx,
                     u_dut.call_stale,
                     running_flushed
                     ));
        end
        if (u_dut.call_stale) begin
          stale_calls++;
        end else begin
          scalar_due = 1'b1;
          due_scalar = it.value[255-:SCALAR_W] | ScalarTop;
        end
        running = 1'b0;
      end

      // Commands and events
      if (u_dut.cmd_done) begin
        byte   kind;
        item_t it;
        case (u_dut.cmd_op)
          DRBG_OP_INSTANTIATE: kind = u_dut.cmd_pass ? "I" : "F";
          DRBG_OP_RESEED:      kind = "R";
          default:             kind = "U";
        endcase
        it = take_item(kind);
        cmd_cycles = cycle - cmd_issue_cycle;
      end

      if (event_valid) begin
        if (event_kind == DRBG_EVENT_RESEED_REQUIRED) reseed_events++;
        else selftest_events++;
      end

      // Requests
      if (req_valid && req_ready) begin
        foreach (arrival[i]) begin
          if (arrival[i].ctx == req.ctx)
            fail_check($sformatf("second request of ctx %0d", req.ctx));
        end
        arrival.push_back('{req.ctx, req.gen});
        request_cycle[req.ctx] = cycle;
      end

      prev_instantiated = status.instantiated;
    end
  end

  // DRIVERS
  task automatic idle_inputs();
    cmd_valid   = 1'b0;
    cmd         = '0;
    req_valid   = 1'b0;
    req         = '0;
    flush_valid = 1'b0;
    flush_ctx   = '0;
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Drive a request in the current cycle; the caller is at a falling edge.
  task automatic drive_request(int ctx);
    req_valid = 1'b1;
    req.ctx   = CTX_W'(ctx);
    req.gen   = next_gen[ctx];
    owed[ctx] = 1'b1;
  endtask

  task automatic request(int ctx);
    @(negedge clk);
    drive_request(ctx);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic drive_flush(int ctx);
    flush_valid   = 1'b1;
    flush_ctx     = CTX_W'(ctx);
    owed[ctx]     = 1'b0;
    next_gen[ctx] = next_gen[ctx] + 1'b1;
  endtask

  task automatic flush(int ctx);
    @(negedge clk);
    drive_flush(ctx);
    @(negedge clk);
    flush_valid = 1'b0;
  endtask

  task automatic command(byte kind);
    int pos;
    pos = (issue_pos > check_pos) ? issue_pos : check_pos;
    while ((pos < items.size()) && (items[pos].kind == "B")) pos++;
    if ((pos >= items.size()) || (items[pos].kind != kind)) begin
      fail_check($sformatf("command %c is not next in the stream", kind));
      return;
    end
    issue_pos = pos + 1;
    @(negedge clk);
    while (status.busy) @(negedge clk);
    cmd_valid = 1'b1;
    case (kind)
      "R":     cmd.op = DRBG_OP_RESEED;
      "U":     cmd.op = DRBG_OP_UNINSTANTIATE;
      default: cmd.op = DRBG_OP_INSTANTIATE;
    endcase
    cmd.entropy = items[pos].value;
    cmd.nonce = items[pos].nonce;
    cmd_issue_cycle = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd = '0;
    @(negedge clk);
  endtask

  // Wait until every request is answered, no call runs and no command waits.
  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    @(negedge clk);
    while ((arrival.size() != 0) || running || status.busy || scalar_due) begin
      if (waited == limit) begin
        fail_check($sformatf("not idle within %0d cycles", limit));
        return;
      end
      waited++;
      @(negedge clk);
    end
  endtask

  task automatic wait_until_running(int ctx, int limit);
    int waited;
    waited = 0;
    while (!(running && (running_req.ctx == CTX_W'(ctx)))) begin
      if (waited == limit) begin
        fail_check($sformatf("call of ctx %0d not started within %0d cycles", ctx, limit));
        return;
      end
      waited++;
      @(negedge clk);
    end
  endtask

  // Skip the stream to the reset mark, past a command that the reset cut short.
  function automatic void skip_to_reset_mark();
    while ((check_pos < items.size()) && (items[check_pos].kind != "X")) check_pos++;
    if (check_pos >= items.size()) fail_check("no reset mark in the stream");
    else check_pos++;
    if (issue_pos < check_pos) issue_pos = check_pos;
  endfunction

  // CASES
  task automatic case_stream();
    longint start;
    command("I");
    wait_idle(CommandCycles);
    $display("  INSTANTIATE with its self-test: %0d cycles", cmd_cycles);
    for (int i = 0; i < 8; i++) begin
      request((5 * i) % Contexts);
      wait_idle(CallCycles);
    end
    $display("  scalar latency with nothing else waiting: %0d to %0d cycles", latency_min,
             latency_max);
    start = cycle;
    for (int k = 0; k < 8; k++) request(k);
    wait_idle(8 * CallCycles);
    $display("  eight requests at once: answered in %0d cycles, %0d cycles a scalar",
             cycle - start, (cycle - start) / 8);
    if (answers != 16 || fails != 0)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
  endtask

  task automatic case_reseed();
    command("I");
    wait_idle(CommandCycles);
    for (int i = 0; i < 3; i++) begin
      request(i);
      wait_idle(CallCycles);
    end
    command("R");
    wait_idle(CommandCycles);
    $display("  RESEED: %0d cycles", cmd_cycles);
    if (!status.instantiated || status.reseed_required) fail_check("status after RESEED");

    // A RESEED accepted during the fifth call takes effect after it
    for (int k = 0; k < 7; k++) request(k + 4);
    while (calls < 7) @(negedge clk);
    wait_until_running(8, CallCycles);
    command("R");
    if (!status.busy) fail_check("not busy with a waiting RESEED");
    wait_idle(CommandCycles + 3 * CallCycles);
    if (answers != 10 || fails != 0)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
  endtask

  task automatic case_interval();
    interval = 32'd3;
    command("I");
    wait_idle(CommandCycles);
    for (int i = 0; i < 3; i++) begin
      request(i);
      wait_idle(CallCycles);
    end
    if (status.reseed_required || reseed_events != 0) fail_check("reseed required too early");

    // Past the interval the requests wait and the event is raised once
    request(5);
    repeat (20) @(negedge clk);
    if (!status.reseed_required || reseed_events != 1) fail_check("reseed required not raised");
    request(6);
    request(7);
    repeat (CallCycles * 3) @(negedge clk);
    if (arrival.size() != 3 || calls != 3 || running)
      fail_check("a request was served past the interval");
    if (reseed_events != 1) fail_check($sformatf("%0d reseed events", reseed_events));

    // A waiting job is aborted, then a RESEED lets the others through
    flush(6);
    command("R");
    wait_idle(CommandCycles + 2 * CallCycles);
    if (status.reseed_required) fail_check("reseed required after RESEED");
    if (answers != 5 || fails != 0)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
    if (reseed_events != 1) fail_check($sformatf("%0d reseed events", reseed_events));
  endtask

  task automatic case_uninstantiate();
    command("I");
    wait_idle(CommandCycles);
    for (int i = 0; i < 2; i++) begin
      request(9 + i);
      wait_idle(CallCycles);
    end
    command("U");
    wait_idle(AnswerCycles);
    if (status.instantiated) fail_check("instantiated after UNINSTANTIATE");
    for (int k = 1; k <= 3; k++) request(k);
    wait_idle(AnswerCycles);
    if (answers != 5 || fails != 3)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
  endtask

  task automatic case_selftest();
    command("I");
    wait_idle(CommandCycles);
    request(0);
    wait_idle(CallCycles);

    // The self-test of a second INSTANTIATE fails while requests wait
    fork
      command("F");
      begin
        while (!u_dut.selftest_active) @(negedge clk);
        force u_dut.digest = '0;
        while (!u_dut.cmd_done) @(negedge clk);
        @(negedge clk);
        release u_dut.digest;
      end
    join_none
    while (!u_dut.selftest_active) @(negedge clk);
    for (int k = 2; k <= 4; k++) request(k);
    repeat (100) @(negedge clk);
    if (answers != 1) fail_check("a request was answered during the INSTANTIATE");
    wait fork;
    wait_idle(CommandCycles);
    if (answers != 4 || fails != 3)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
    if (!status.selftest_failed || status.instantiated || selftest_events != 1) begin
      fail_check("status or event after the failed self-test");
    end

    // A later INSTANTIATE passes and clears the failure
    command("I");
    wait_idle(CommandCycles);
    if (status.selftest_failed || !status.instantiated) fail_check("status after INSTANTIATE");
    for (int i = 0; i < 2; i++) begin
      request(6 + i);
      wait_idle(CallCycles);
    end
    if (answers != 6 || fails != 3)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
  endtask

  task automatic case_flush();
    command("I");
    wait_idle(CommandCycles);
    for (int k = 1; k <= 4; k++) request(k);

    // A pending request and a running one are withdrawn, and the running context asks again
    wait_until_running(1, 2 * CallCycles);
    repeat (50) @(negedge clk);
    flush(3);
    flush(1);
    request(1);

    // A flush in the last cycle of a call
    wait_until_running(4, 3 * CallCycles);
    while (!u_dut.call_done) @(negedge clk);
    drive_flush(4);
    @(negedge clk);
    flush_valid = 1'b0;
    wait_idle(2 * CallCycles);

    // A flush in the cycle in which the call starts
    request(5);
    while (!u_dut.call_start) @(negedge clk);
    drive_flush(5);
    @(negedge clk);
    flush_valid = 1'b0;
    wait_idle(CallCycles);
    if (answers != 2 || stale_calls != 3) begin
      fail_check($sformatf("%0d answers, %0d stale calls", answers, stale_calls));
    end
  endtask

  task automatic case_order();
    int ctx;
    command("I");
    wait_idle(CommandCycles);
    allow_leftover = 1'b1;
    while (calls < RandomCalls) begin
      @(negedge clk);
      req_valid   = 1'b0;
      flush_valid = 1'b0;
      if ($urandom_range(0, 199) == 0) begin
        ctx = $urandom_range(0, Contexts - 1);
        if (owed[ctx]) drive_flush(ctx);
      end
      if ($urandom_range(0, 99) == 0) begin
        ctx = $urandom_range(0, Contexts - 1);
        if (!owed[ctx] && !(flush_valid && (flush_ctx == CTX_W'(ctx)))) drive_request(ctx);
      end
    end
    @(negedge clk);
    req_valid   = 1'b0;
    flush_valid = 1'b0;
    wait_idle(Contexts * CallCycles);
    $display("  %0d calls (%0d stale) at %0d cycles a call under load, %0d answers", calls,
             stale_calls, (last_call_cycle - first_call_cycle) / (calls - 1), answers);
  endtask

  task automatic case_reset();
    command("I");
    wait_idle(CommandCycles);

    // Reset during a generate call, a request in the first cycle after it
    request(3);
    repeat (300) @(negedge clk);
    if (!running) fail_check("no call running at the reset");
    reset_dut();
    skip_to_reset_mark();
    drive_request(7);
    @(negedge clk);
    req_valid = 1'b0;
    wait_idle(AnswerCycles);
    if (fails != 1 || status != '0) fail_check("answer or status after the reset");

    // Reset during the self-test
    fork
      command("I");
    join_none
    while (!u_dut.selftest_active) @(negedge clk);
    repeat (100) @(negedge clk);
    disable fork;
    reset_dut();
    skip_to_reset_mark();
    drive_request(8);
    @(negedge clk);
    req_valid = 1'b0;
    wait_idle(AnswerCycles);
    if (fails != 2 || status != '0) fail_check("answer or status after the reset");

    command("I");
    wait_idle(CommandCycles);
    for (int i = 0; i < 2; i++) begin
      request(10 + i);
      wait_idle(CallCycles);
    end
    if (fails != 2 || answers != 4)
      fail_check($sformatf("%0d answers, %0d failures", answers, fails));
  endtask

  // RUN
  int passed = 0;
  int failed = 0;

  task automatic run_case(string name, int limit);
    logic timed_out;
    load_vectors(name);
    errors = 0;
    answers = 0;
    fails = 0;
    calls = 0;
    stale_calls = 0;
    reseed_events = 0;
    selftest_events = 0;
    latency_min = -1;
    latency_max = 0;
    first_call_cycle = -1;
    last_call_cycle = 0;
    allow_leftover = 1'b0;
    interval = NoLimit;
    timed_out = 1'b0;
    for (int k = 0; k < Contexts; k++) next_gen[k] = GEN_W'(k);
    reset_dut();
    $display("case %s", name);
    fork
      begin
        case (name)
          "stream":        case_stream();
          "reseed":        case_reseed();
          "interval":      case_interval();
          "uninstantiate": case_uninstantiate();
          "selftest":      case_selftest();
          "flush":         case_flush();
          "order":         case_order();
          "reset":         case_reset();
          default:         fail_check({"unknown case ", name});
        endcase
      end
      begin
        repeat (limit) @(negedge clk);
        timed_out = 1'b1;
      end
    join_any
    disable fork;
    if (timed_out) fail_check($sformatf("watchdog: case %s ran past %0d cycles", name, limit));
    if (!allow_leftover && check_pos != items.size()) begin
      fail_check($sformatf("%0d of %0d stream entries reached", check_pos, items.size()));
    end
    if (errors == 0) begin
      passed++;
      $display("  passed");
    end else begin
      failed++;
      $display("  FAILED with %0d errors", errors);
    end
  endtask

  initial begin
    idle_inputs();
    interval = NoLimit;
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "no +vectors=DIR");
    run_case("stream", CommandCycles + 17 * CallCycles);
    run_case("reseed", 3 * CommandCycles + 12 * CallCycles);
    run_case("interval", 2 * CommandCycles + 9 * CallCycles);
    run_case("uninstantiate", CommandCycles + 3 * CallCycles);
    run_case("selftest", 3 * CommandCycles + 4 * CallCycles);
    run_case("flush", CommandCycles + 7 * CallCycles);
    run_case("order", CommandCycles + (RandomCalls + Contexts + 2) * CallCycles);
    run_case("reset", 4 * CommandCycles + 4 * CallCycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "drbg test failed");
    $finish;
  end

endmodule

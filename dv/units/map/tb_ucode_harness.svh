// Harness shared by the microcode unit testbenches: clock, reset, ideal field engine and locks.
// The including module defines UcodePorts (macro-operation ports of the engine) and
// WatchdogCycles (limit of the whole run, 0 for none) before it includes this file.

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // FIELD ENGINE
  logic                                       flush_valid;
  logic          [                 CTX_W-1:0] flush_ctx;
  logic          [            UcodePorts-1:0] mop_valid;
  hbv_mop_push_t                              mop             [UcodePorts];
  logic          [          MAX_CONTEXTS-1:0] mop_space;
  logic          [MAX_CONTEXTS*NUM_FLAGS-1:0] flags;
  logic          [          MAX_CONTEXTS-1:0] flag_busy;
  logic          [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;

  tb_field_exec #(
      .Ports(UcodePorts)
  ) u_exec (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .mop_valid_i  (mop_valid),
      .mop_i        (mop),
      .mop_space_o  (mop_space),
      .flags_o      (flags),
      .flag_busy_o  (flag_busy),
      .lb_valid_o   (lb_valid),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx)
  );

  // FIXED CONSTANTS FROM THE DESIGN ROM
  logic [CONST_W-1:0] rom_index;
  fp_t                rom_data;

  hbv_const_rom u_rom (
      .index_i(rom_index),
      .data_o (rom_data)
  );

  // PROGRESS AND WATCHDOG
  // The whole run has one limit, and a context given a deadline must meet it.
  int unsigned     passed;
  int unsigned     failed;
  int unsigned     next_case;
  logic            start_lock;
  longint unsigned cycles;
  longint unsigned deadline   [MAX_CONTEXTS];
  string           activity   [MAX_CONTEXTS];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (WatchdogCycles != 0 && cycles > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      if (deadline[c] != 0 && cycles > deadline[c]) begin
        $display("watchdog: context %0d over its cycle limit in %s", c, activity[c]);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // HANDSHAKES
  // Workers share the start and flush ports, so each handshake holds the lock.
  task automatic take_lock();
    while (start_lock) @(posedge clk);
    start_lock = 1'b1;
    @(negedge clk);
  endtask

  task automatic send_flush(int unsigned ctx);
    take_lock();
    flush_valid = 1'b1;
    flush_ctx   = CTX_W'(ctx);
    @(negedge clk);
    flush_valid = 1'b0;
    start_lock  = 1'b0;
  endtask

  // RESET
  // Constants below CONST_LOADED_BASE come from the design ROM and the rest from loaded_consts.
  fp_t loaded_consts[NUM_CONSTS];

  task automatic reset_engine();
    passed = 0;
    failed = 0;
    cycles = 0;
    next_case = 0;
    start_lock = 1'b0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) deadline[c] = 0;
    rst_n = 1'b0;

    for (int unsigned k = 0; k < NUM_CONSTS; k++) begin
      rom_index = CONST_W'(k);
      #1;
      u_exec.const_table[k] = (k < CONST_LOADED_BASE) ? rom_data : loaded_consts[k];
    end
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) u_exec.clear_context(c);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Errors of the engine count as failures.
  task automatic report_engine();
    if (u_exec.errors != 0) begin
      failed += u_exec.errors;
      $display("FAIL executor reported %0d errors", u_exec.errors);
    end
    $display("%0d cycles, %0d context-cycles with a full queue", cycles, u_exec.full_cycles);
  endtask

  // FP2 ARITHMETIC ON MONTGOMERY VALUES
  function automatic fp_t fp2_mul_half(fp_t a0, fp_t a1, fp_t b0, fp_t b1, logic imaginary);
    if (imaginary) return u_exec.add_mod(u_exec.mont(a0, b1), u_exec.mont(a1, b0));
    return u_exec.sub_mod(u_exec.mont(a0, b0), u_exec.mont(a1, b1));
  endfunction

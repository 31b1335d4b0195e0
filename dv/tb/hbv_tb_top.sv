module hbv_tb_top;
  import hbv_tb_pkg::*;

  localparam logic [63:0] SQ_BASE = 64'h0000_0001_1000_0000;
  localparam logic [63:0] CQ_BASE = 64'h0000_0001_2000_0000;
  localparam int unsigned POLL_CYCLES = 64;

  // Testbench state starts from declared values
  /* verilator lint_off PROCASSINIT */
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         fabric_rst_n = 1'b1;  // memory model reset, separate for a reset of the block alone

  logic [ 11:0] s_axil_awaddr;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 11:0] s_axil_araddr;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic         irq;

  // DESIGN AND MODELS
  /* verilator lint_on PROCASSINIT */

  hbv_top dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq_o         (irq)
  );

  hbv_tb_mem mem (
      .clk_i  (clk),
      .rst_ni (fabric_rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  hbv_tb_host host (
      .clk_i  (clk),
      .awaddr (s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  hbv_tb_checker completion_checker (.clk_i(clk));

  // CLOCK AND CYCLE COUNT
  bit trace = 0;

  always #1.25 clk = ~clk;

  // Output to a file is block-buffered, so it is flushed every 10,000 cycles, and a progress line
  // every million cycles shows that a long run is alive.
  always @(posedge clk) begin
    cycle++;
    if (trace && cycle % 5000 == 0) begin
      $display("[%0d] clock", cycle);
      $fflush();
    end
    if (cycle % 1_000_000 == 0) begin
      $display("[%0d] progress: %0d of %0d completions", cycle, completions_seen,
               completions_expected);
    end
    if (cycle % 10_000 == 0) $fflush();
  end

  // WATCHDOG
  // Every wait for completions has its own limit from the budget of its jobs. This backstop
  // catches a hang outside those waits. Field work of one job runs for a long time without
  // touching memory, so it counts cycles without a memory-port transfer.
  longint watchdog_limit = 600_000;
  /* verilator lint_off PROCASSINIT */
  longint idle_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready)
        || (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready)
        || (m_axi_rvalid && m_axi_rready)) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
    if (idle_cycles > watchdog_limit && idle_cycles > batch_budget()) begin
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "watchdog: no memory-port transfer for %0d cycles", idle_cycles);
    end
  end

  // The whole run has a cycle limit as well, which its make target gives with +cycles at about
  // twice the run's cycles on seed 1. The single-job runs of the four-state and gate-level
  // simulations (+hash_one) take HASH_ONE_CYCLES. A run given neither has only the limits of its
  // waits and the backstop above, and says so at its start.
  localparam longint HASH_ONE_CYCLES = 400_000;
  longint run_cycle_limit = 0;

  always @(posedge clk) begin
    if (run_cycle_limit > 0 && cycle > run_cycle_limit) begin
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "watchdog: run still going after %0d cycles", run_cycle_limit);
    end
  end

  // RESET QUIET RULE
  // The ports stay closed while rst_ni is low and for the two edges of the synchronizer.
  int unsigned edges_since_release = 0;
  bit          reset_seen = 0;
  /* verilator lint_on PROCASSINIT */

  // The first edge under reset is skipped, because flops only leave their random initial
  // state there when the synchronized reset had no falling edge.
  always @(posedge clk) if (!rst_n) reset_seen <= 1;

  always @(posedge clk) begin
    if (reset_seen && (!rst_n || edges_since_release < 2)) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid
          || m_axi_rready || m_axi_bready || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid) begin
        check(0, $sformatf(
              "a port is open during reset (edge %0d after release): slave ready %b%b%b valid %b%b, master ready %b%b valid %b%b%b",
              edges_since_release,
              s_axil_awready,
              s_axil_wready,
              s_axil_arready,
              s_axil_bvalid,
              s_axil_rvalid,
              m_axi_rready,
              m_axi_bready,
              m_axi_awvalid,
              m_axi_wvalid,
              m_axi_arvalid
              ));
      end
    end
    edges_since_release <= rst_n ? edges_since_release + 1 : 0;
  end

  // DRIVER CALLS
  int unsigned sq_tail = 0;
  int unsigned cq_head = 0;
  int unsigned contexts = 16;
  bit          has_pairing = 1;
  bit          has_g1 = 1;
  int unsigned build_contexts = 16;  // contexts that BUILD reports

  task automatic step(string what);
    $display("[%0d] %s", cycle, what);
    $fflush();
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Assert rst_ni between edges, hold it, and release it just after a falling edge. The memory
  // model is reset with the block unless the block is reset alone.
  task automatic reset_dut(int unsigned hold = 8, bit with_fabric = 1);
    @(negedge clk);
    rst_n = 1'b0;
    if (with_fabric) fabric_rst_n = 1'b0;
    wait_cycles(hold);
    @(negedge clk);
    clear_expectations();
    sq_tail = 0;
    cq_head = 0;
    rst_n = 1'b1;
    fabric_rst_n = 1'b1;
  endtask

  // Entries of the file from first to last. The short entry gets eleven words, and the next
  // index write moves on without its twelfth.
  task automatic load_consts(string path, int unsigned first = CONST_FIRST_LOADED,
                             int unsigned last = CONST_LAST_LOADED, int unsigned short_entry = 0);
    int            fd;
    logic  [ 31:0] index;
    logic  [383:0] value;
    string         line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%d %h", index, value) != 2) continue;
      if (index < first || index > last) continue;
      host.write(REG_CONST_INDEX, index);
      for (int w = 0; w < (index == short_entry ? 11 : 12); w++) begin
        host.write(REG_CONST_DATA, value[32*w+:32]);
      end
    end
    $fclose(fd);
  endtask

  task automatic lock_consts();
    host.write(REG_CONST_CTRL, 32'h1);
  endtask

  task automatic stage_dst(int unsigned slot, int unsigned length);
    host.write(REG_DST_STAGE_LEN, length);
    for (int unsigned k = 0; k < length; k += 4) begin
      host.write(
          REG_DST_STAGE_DATA, {
          dst_bytes[slot][k+3], dst_bytes[slot][k+2], dst_bytes[slot][k+1], dst_bytes[slot][k]});
    end
  endtask

  task automatic load_dst(int unsigned slot, int unsigned length);
    stage_dst(slot, length);
    host.write(REG_DST_COMMIT, slot);
  endtask

  task automatic load_case_dsts();
    for (int unsigned slot = 0; slot < 8; slot++) begin
      if (dst_present[slot]) load_dst(slot, dst_length[slot]);
    end
  endtask

  task automatic ring_setup();
    cq_base = CQ_BASE;
    host.write(REG_SQ_BASE_LO, SQ_BASE[31:0]);
    host.write(REG_SQ_BASE_HI, SQ_BASE[63:32]);
    host.write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    host.write(REG_CQ_BASE_HI, CQ_BASE[63:32]);
    host.write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  endtask

  // Constants, every DST slot of the case file and the rings. Tests whose jobs all fail at
  // admission leave the table unloaded.
  task automatic bring_up(bit lock = 1, bit load = 1);
    if (load) load_consts("dv/tests/cases/loaded_consts.hex");
    if (lock) lock_consts();
    load_case_dsts();
    ring_setup();
  endtask

  // Place the descriptor at SQ_TAIL; the doorbell is rung separately
  task automatic post(int unsigned index, int unsigned status = ST_FROM_CASE);
    logic [63:0] slot_addr = SQ_BASE + 64'(sq_tail * DESC_BYTES);
    for (int unsigned k = 0; k < DESC_BYTES; k++) begin
      mem_poke(slot_addr + 64'(k), cases[index].desc[8*k+:8]);
    end
    expect_job(index, sq_tail, status == ST_FROM_CASE ? cases[index].status : status);
    sq_tail = (sq_tail + 1) % RING_ENTRIES;
  endtask

  task automatic doorbell();
    host.write(REG_SQ_TAIL, sq_tail);
  endtask

  task automatic submit(int unsigned index, int unsigned status = ST_FROM_CASE);
    post(index, status);
    doorbell();
  endtask

  task automatic submit_named(string name, int unsigned status = ST_FROM_CASE);
    submit(find_case(name), status);
  endtask

  task automatic abort(int unsigned tag);
    host.write(REG_ABORT, tag);
  endtask

  // Consume what CQ_TAIL shows; the checker has seen every entry by then
  task automatic service_completions();
    int unsigned consumed;
    logic [31:0] tail;
    host.read(REG_CQ_TAIL, tail);
    check(tail[31:8] == 0, $sformatf("CQ_TAIL reads %h", tail));
    consumed = (32'(tail[7:0]) + RING_ENTRIES - cq_head) % RING_ENTRIES;
    if (consumed == 0) return;
    check(completions_seen >= consumed, $sformatf(
          "CQ_TAIL moved to %0d before the completion's write response", tail[7:0]));
    for (int unsigned k = 0; k < consumed; k++) begin
      int unsigned entry = (cq_head + k) % RING_ENTRIES;
      logic [63:0] addr = cq_base + {32'h0, entry * CPL_BYTES};
      check(aw_cycle_of.exists(addr) && ack_cycle_of[addr] >= 0, $sformatf(
            "CQ_TAIL covers entry %0d before it was written", entry));
    end
    cq_head = 32'(tail[7:0]);
    host.write(REG_CQ_HEAD, cq_head);
  endtask

  // Poll until every posted job has completed and been consumed. The limit defaults to the
  // budget of the jobs posted since the last call. Running out of it ends the test, unless the
  // caller recovers with a reset.
  task automatic wait_all(longint limit = 0, bit use_irq = 0, bit recover = 0);
    longint start = cycle;
    longint report = cycle;
    if (limit == 0) limit = batch_budget();
    while (completions_seen < completions_expected || cq_head != cq_next) begin
      if (trace && cycle - report > 200_000) begin
        longint issues;
        logic [31:0] status;
        report = cycle;
        host.read64(REG_PERF_MUL_ISSUES, issues);
        host.read(REG_STATUS, status);
        step($sformatf(
             "waiting: %0d of %0d completions, PERF_MUL_ISSUES %0d, STATUS %h",
             completions_seen,
             completions_expected,
             issues,
             status
             ));
      end
      if (cycle - start > limit) begin
        check(0, $sformatf(
              "watchdog: %0d of %0d completions after %0d cycles",
              completions_seen,
              completions_expected,
              limit
              ));
        foreach (expected[i]) begin
          if (expected[i].pending) begin
            $display("  tag %0d (%s) pending", i, cases[expected[i].case_index].name);
          end
        end
        if (recover) return;
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        $fatal(1, "watchdog: jobs did not complete within their budget");
      end
      if (use_irq) begin
        fork
          wait (irq);
          wait_cycles(4096);
        join_any
        disable fork;
        host.write(REG_IRQ_STATUS, 32'h1 << IRQ_COMPLETION);
      end else begin
        wait_cycles(POLL_CYCLES);
      end
      service_completions();
    end
    foreach (expected[i]) begin
      check(!expected[i].pending, $sformatf("tag %0d never completed", i));
    end
    batch_solo  = 0;
    batch_share = 0;
  endtask

  // Pop one error-log entry and compare code and information. The log may take a few cycles
  // after the register write that caused the event, so ERRLOG_COUNT is polled first.
  task automatic expect_error(int unsigned code, int unsigned info, string what);
    logic   [31:0] entry;
    logic   [31:0] count;
    longint        start = cycle;
    do host.read(REG_ERRLOG_COUNT, count); while (count == 0 && cycle - start < 200);
    host.read(REG_ERRLOG, entry);
    check(entry[31] && entry[30:24] == 7'(code) && entry[23:0] == 24'(info), $sformatf(
          "%s: error log entry %h, expected code %0d information %0d", what, entry, code, info));
  endtask

  task automatic expect_no_error(string what);
    logic [31:0] count;
    host.read(REG_ERRLOG_COUNT, count);
    check(count[4:0] == 0, $sformatf("%s: %0d unexpected error log entries", what, count[4:0]));
    while (count[4:0] > 0) begin
      logic [31:0] entry;
      host.read(REG_ERRLOG, entry);
      $display("  error log entry %h", entry);
      count--;
    end
  endtask

  // Memory-port event to an address range at or after a cycle
  task automatic wait_burst(logic [63:0] lo, logic [63:0] hi, bit is_write, longint after,
                            longint limit, output bit found);
    longint start = cycle;
    found = 0;
    while (!found && cycle - start < limit) begin
      foreach (burst_events[i]) begin
        if (burst_events[i].is_write == is_write && burst_events[i].addr >= lo
            && burst_events[i].addr < hi && burst_events[i].cycle >= after) begin
          found = 1;
        end
      end
      if (!found) @(posedge clk);
    end
  endtask

  `include "hbv_tb_drbg.svh"

`ifdef HBV_TB_SCALAR_CHECKER
  hbv_tb_scalar_checker scalar_checker ();
`endif

  // TESTS
  `include "hbv_tb_tests.svh"
  `include "hbv_tb_tests_transport.svh"
  `include "hbv_tb_tests_hash_g1.svh"
  `include "hbv_tb_tests_drbg.svh"
  `include "hbv_tb_tests_batch_perf.svh"
  `include "hbv_tb_tests_batch.svh"
  `include "hbv_tb_tests_stall.svh"
  `include "hbv_tb_tests_races.svh"
  `include "hbv_tb_tests_admission.svh"
  `include "hbv_tb_tests_drain.svh"
  `include "hbv_tb_tests_curve.svh"
  `include "hbv_tb_tests_stall_write.svh"
  `include "hbv_tb_tests_head.svh"
  `include "hbv_tb_tests_restart.svh"
  `include "hbv_tb_tests_ring_random.svh"

  // SEQUENCE
  string test_name;
  bit    test_go = 1'b0;

  initial begin
    string  test;
    string  mode;
    longint limit;
    int     pairing;
    if (!$value$plusargs("test=%s", test)) test = "regs";
    if ($value$plusargs("ready=%s", mode)) begin
      ready_mode = mode == "always" ? READY_ALWAYS : mode == "bursts" ? READY_BURSTS : READY_RANDOM;
    end
    if ($value$plusargs("watchdog=%d", limit)) watchdog_limit = limit;
    if ($value$plusargs("cycles=%d", limit)) run_cycle_limit = limit;
    else if ($test$plusargs("hash_one")) run_cycle_limit = HASH_ONE_CYCLES;
    else $display("no cycle limit for the whole run (+cycles), only the limits of its waits");
    if ($value$plusargs("pairing=%d", pairing)) has_pairing = pairing != 0;
    if ($value$plusargs("g1=%d", pairing)) has_g1 = pairing != 0;
    if ($value$plusargs("contexts=%d", pairing)) build_contexts = pairing;
    trace = $test$plusargs("trace");
    mem.trace = trace;
    host.trace = trace;

    // A falling edge before the first clock edge resets the flops from their random state. The
    // memory model is reset with them, because the block's outputs are still random at the first
    // edge and a random AW handshake there would reach the model.
    #0.5 rst_n = 1'b0;
    fabric_rst_n = 1'b0;
    reset_dut();
    if (!(test inside {"regs", "rings", "validate", "hash", "split", "abort", "perf", "no_pairing", "check_g2", "check_g1", "reset_drain", "verify", "verify_agg_127", "verify_figure", "mix", "no_g1", "verify_latency", "perf_robust", "verify_busy", "sign", "reuse", "stale_pair", "pool", "rewrite", "abort_verify", "abort_pool", "abort_pairing", "build", "abort_agg_wait", "spec", "abort_transport", "ring_reuse", "hash_g1", "hash_g1_mix", "hash_g1_abort", "hash_g1_consts", "perf_g1", "drbg_regs", "drbg_commands", "drbg_selftest", "drbg_abort", "drbg_reset", "batch_mix", "perf_batch", "batch_reject_figures", "drbg_latency", "batch", "batch_rejections", "batch_seed", "batch_absent", "batch_127", "stall_reject", "no_g1_curve", "drain_idle", "uninst_race", "admission_race", "seed_race", "drain_ports", "curve_reject", "stall_probe", "stall_desc", "stall_busy", "stall_write", "head_refusals", "restart", "ring_random"})) begin
      $fatal(1, "unknown test %s", test);
    end
    test_name = test;
    test_go   = 1'b1;
  end

  task automatic end_test();
    $display("[%0d] end of test %s", cycle, test_name);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  // One process per test, so that the simulator compiles each test as a function of its own
  // rather than one function holding every test.
  initial begin
    wait (test_go);
    if (test_name == "regs") begin
      test_regs();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "rings") begin
      test_rings();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "validate") begin
      test_validate();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hash") begin
      test_hash();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "split") begin
      test_split();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "abort") begin
      test_abort();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf") begin
      test_perf();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "no_pairing") begin
      test_no_pairing();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "check_g2") begin
      test_check("g2");
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "check_g1") begin
      test_check("g1");
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset_drain") begin
      test_reset_drain();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "verify") begin
      test_verify();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "verify_busy") begin
      test_verify_busy();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "verify_agg_127") begin
      test_verify_agg_127();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "verify_figure") begin
      test_verify_figure();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "mix") begin
      test_mix();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "verify_latency") begin
      test_verify_latency();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_robust") begin
      test_perf_robust();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "no_g1") begin
      test_no_g1();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "sign") begin
      test_sign();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reuse") begin
      test_reuse();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stale_pair") begin
      test_stale_pair();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "pool") begin
      test_pool();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "rewrite") begin
      test_rewrite();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "abort_verify") begin
      test_abort_verify();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "abort_pool") begin
      test_abort_pool();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "abort_pairing") begin
      test_abort_pairing();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "abort_transport") begin
      test_abort_transport();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "build") begin
      test_build();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "spec") begin
      test_spec();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ring_reuse") begin
      test_ring_reuse();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hash_g1") begin
      test_hash_g1();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hash_g1_mix") begin
      test_hash_g1_mix();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hash_g1_abort") begin
      test_hash_g1_abort();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hash_g1_consts") begin
      test_hash_g1_consts();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_g1") begin
      test_perf_g1();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drbg_regs") begin
      test_drbg_regs();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drbg_commands") begin
      test_drbg_commands();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drbg_selftest") begin
      test_drbg_selftest();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drbg_abort") begin
      test_drbg_abort();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drbg_reset") begin
      test_drbg_reset();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch_mix") begin
      test_batch_mix();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "perf_batch") begin
      test_perf_batch();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch") begin
      test_batch();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch_rejections") begin
      test_batch_rejections();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drbg_latency") begin
      test_drbg_latency();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch_seed") begin
      test_batch_seed();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch_absent") begin
      test_batch_absent();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch_127") begin
      test_batch_127();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "batch_reject_figures") begin
      test_batch_reject_figures();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stall_reject") begin
      test_stall_reject();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drain_idle") begin
      test_drain_idle();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "no_g1_curve") begin
      test_no_g1_curve();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "uninst_race") begin
      test_uninst_race();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "admission_race") begin
      test_admission_race();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stall_probe") begin
      test_stall_probe();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "seed_race") begin
      test_seed_race();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stall_desc") begin
      test_stall_descriptor();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "head_refusals") begin
      test_head_refusals();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "drain_ports") begin
      test_drain_ports();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "curve_reject") begin
      test_curve_reject();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stall_busy") begin
      test_stall_busy();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "stall_write") begin
      test_stall_write();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "restart") begin
      test_restart();
      end_test();
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "ring_random") begin
      test_ring_random();
      end_test();
    end
  end

endmodule

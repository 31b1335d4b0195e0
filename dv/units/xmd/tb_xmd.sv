// Unit testbench of hbv_xmd with a memory model, a DST table and a load-buffer model.
module tb_xmd;

  import hbv_pkg::*;

  localparam int MaxJobs = 256;
  localparam int MemBytes = 1 << 17;
  localparam int MaxReqs = 8;
  localparam int Watchdog = 600_000;  // the run takes about 280,000 cycles
  localparam int ResetJobs = 12;
  localparam int ModeNormal = 0;
  localparam int ModeFlush = 1;
  localparam int ModeError = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // VECTORS
  logic   [  7:0] mem       [     MemBytes];
  logic   [  7:0] dst_bytes [DST_SLOTS*256];
  logic   [  7:0] dst_lens  [    DST_SLOTS];
  int             num_jobs;
  longint         job_addr  [      MaxJobs];
  int             job_len   [      MaxJobs];
  int             job_slot  [      MaxJobs];
  int             job_mode  [      MaxJobs];
  int             job_param [      MaxJobs];
  int             job_g1    [      MaxJobs];
  int             job_words [      MaxJobs];
  logic   [255:0] job_expect[      MaxJobs] [8];

  initial begin
    string dir;
    int    fd;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    $readmemh({dir, "/mem.hex"}, mem);
    $readmemh({dir, "/dst.hex"}, dst_bytes);
    $readmemh({dir, "/dst_len.hex"}, dst_lens);
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", dir);
    void'($fscanf(fd, "%d", num_jobs));
    run_jobs = num_jobs;
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%h %d %d %d %d %d",
          job_addr[j],
          job_len[j],
          job_slot[j],
          job_mode[j],
          job_param[j],
          job_g1[j]
      ));
      job_words[j] = (job_g1[j] != 0) ? HASH_G1_LB_WORDS : 8;
      for (int i = 0; i < job_words[j]; i++) void'($fscanf(fd, "%h", job_expect[j][i]));
    end
    $fclose(fd);
  end

  // DUT
  logic                                       start_valid;
  logic                                       start_ready;
  hbv_xmd_start_t                             start;
  logic                                       done_valid;
  hbv_done_t                                  done;
  logic                                       flush_valid;
  logic           [                CTX_W-1:0] flush_ctx;
  logic           [         MAX_CONTEXTS-1:0] idle;
  logic                                       rd_req_valid;
  logic                                       rd_req_ready;
  hbv_rd_req_t                                rd_req;
  logic                                       rd_beat_valid;
  hbv_rd_beat_t                               rd_beat;
  logic                                       rd_credit;
  logic           [          DST_SLOTS*8-1:0] dst_len;
  logic                                       dst_rd_en;
  logic           [           DST_SLOT_W-1:0] dst_rd_slot;
  logic           [                      5:0] dst_rd_word;
  logic           [                     31:0] dst_rd_data;
  logic           [MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;
  logic                                       lb_wr_valid;
  logic                                       lb_wr_ready;
  hbv_lb_wr_t                                 lb_wr;

  hbv_xmd u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .xmd_start_valid_i(start_valid),
      .xmd_start_ready_o(start_ready),
      .xmd_start_i      (start),
      .xmd_done_valid_o (done_valid),
      .xmd_done_o       (done),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .idle_o           (idle),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_i        (rd_beat),
      .rd_credit_o      (rd_credit),
      .dst_len_i        (dst_len),
      .dst_rd_en_o      (dst_rd_en),
      .dst_rd_slot_o    (dst_rd_slot),
      .dst_rd_word_o    (dst_rd_word),
      .dst_rd_data_i    (dst_rd_data),
      .lb_valid_i       (lb_valid),
      .lb_wr_valid_o    (lb_wr_valid),
      .lb_wr_ready_i    (lb_wr_ready),
      .lb_wr_o          (lb_wr)
  );

  // DST TABLE
  always_comb begin
    for (int s = 0; s < DST_SLOTS; s++) dst_len[8*s+:8] = dst_lens[s];
  end

  always_ff @(posedge clk) begin
    if (dst_rd_en) begin
      for (int b = 0; b < 4; b++) dst_rd_data[8*b+:8] <= dst_bytes[256*dst_rd_slot+4*dst_rd_word+b];
    end
  end

  // BOOKKEEPING
  int cycle;
  int passed;
  int failed;
  int finished;
  int next_job;
  int credits;
  int max_streams;
  bit flush_busy;  // one flush per cycle
  bit race_hold;  // load-buffer write held for a flush
  int flush_races = 0;
  int memory_hold;
  int phase;  // 0 main run, 1 traffic before the reset, 2 after it
  int run_jobs;
  int reset_at;
  int reset_end;
  bit reset_now;

  // A G1 job may start with slots 4 to 7 held for its whole run, and a G2 job with the same
  // slots held for a while, which it must wait for.
  localparam logic [LB_SLOTS-1:0] UpperSlots = LB_SLOTS'(8'hf0);
  int ctx_hold_until[MAX_CONTEXTS];  // -1 when nothing is held
  int g1_tight;  // G1 jobs finished with slots 4 to 7 held
  int g2_waited;  // G2 jobs granted after a hold of slots 4 to 7
  int mixed_cycles;  // cycles with four busy streams of both kinds
  int flushed_kind[2];
  logic [3:0] stream_g1;

  int ctx_job[MAX_CONTEXTS];
  logic [GEN_W-1:0] ctx_gen[MAX_CONTEXTS];
  int gen_job[MAX_CONTEXTS][1<<GEN_W];
  int ctx_clear_at[MAX_CONTEXTS];
  int ctx_idle_wait[MAX_CONTEXTS];

  int job_ctx[MaxJobs];
  int job_written[MaxJobs];
  int job_requested[MaxJobs];
  int job_beats[MaxJobs];
  int job_flush_at[MaxJobs];
  bit job_flushed[MaxJobs];
  bit job_held[MaxJobs];

  longint req_addr[$];
  int req_left[$];
  int req_job[$];
  logic [CTX_W-1:0] req_ctx[$];
  logic [GEN_W-1:0] req_gen[$];

  task automatic fail(string what);
    failed++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic finish_job(int j, string how);
    int c;
    c = job_ctx[j];
    finished++;
    if (job_flushed[j] && (job_mode[j] == ModeFlush)) flushed_kind[job_g1[j]]++;
    if ((job_g1[j] != 0) && (ctx_hold_until[c] >= 0) && (how == "")) g1_tight++;
    ctx_hold_until[c] = -1;
    ctx_job[c] = -1;
    ctx_idle_wait[c] = 50;
    if (how != "")
      $display(
          "job %0d (ctx %0d, len %0d, slot %0d, %0d words) %s at cycle %0d",
          j,
          c,
          job_len[j],
          job_slot[j],
          job_words[j],
          how,
          cycle
      );
  endtask

  initial begin
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      ctx_job[c] = -1;
      ctx_gen[c] = GEN_W'($urandom);
      ctx_clear_at[c] = -1;
      ctx_idle_wait[c] = 0;
      ctx_hold_until[c] = -1;
      for (int g = 0; g < (1 << GEN_W); g++) gen_job[c][g] = -1;
    end
    g1_tight = 0;
    g2_waited = 0;
    mixed_cycles = 0;
    flushed_kind = '{0, 0};
    passed = 0;
    failed = 0;
    finished = 0;
    next_job = 0;
    cycle = 0;
    credits = RD_CREDITS;
    max_streams = 0;
    phase = 0;
    memory_hold = 0;
    reset_at = -1;
    reset_end = -1;
  end

  // STIMULUS AND CHECKS
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // reset in mid-traffic: nothing is offered or accepted during reset, all is idle after it
    if (!rst_n && (phase != 0)) begin
      if (start_ready || rd_req_valid || lb_wr_valid || done_valid)
        fail("port active during reset");
      if (cycle == reset_end) begin
        rst_n <= 1'b1;
        phase = 2;
      end
    end
    if (rst_n && (phase == 2) && (cycle == reset_end + 1) && (idle != '1))
      fail("not idle after reset");
    reset_now = rst_n && (phase == 1) && (cycle == reset_at);
    if (reset_now) begin
      rst_n <= 1'b0;
      reset_end = cycle + 4;
      start_valid <= 1'b0;
      flush_valid <= 1'b0;
      rd_beat_valid <= 1'b0;
      lb_valid <= '0;
      req_addr.delete();
      req_left.delete();
      req_job.delete();
      req_ctx.delete();
      req_gen.delete();
      credits  = RD_CREDITS;
      next_job = 0;
      finished = 0;
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        ctx_job[c] = -1;
        ctx_clear_at[c] = -1;
        ctx_idle_wait[c] = 0;
        ctx_hold_until[c] = -1;
      end
      $display("reset at cycle %0d in mid-traffic", cycle);
    end

    if (rst_n && !reset_now) begin
      // start handshake
      if (start_valid && start_ready) begin
        start_valid <= 1'b0;
      end
      if ((!start_valid || start_ready) && (next_job < run_jobs) && ($urandom_range(
              0, 3
          ) != 0)) begin
        int c;
        c = $urandom_range(0, MAX_CONTEXTS - 1);
        if ((ctx_job[c] < 0) && idle[c] && (ctx_idle_wait[c] == 0)) begin
          int j;
          j = next_job;
          next_job++;
          ctx_gen[c] = ctx_gen[c] + 1'b1;
          ctx_job[c] = j;
          gen_job[c][ctx_gen[c]] = j;
          job_ctx[j] = c;
          job_written[j] = 0;
          job_requested[j] = 0;
          job_beats[j] = 0;
          job_flushed[j] = 1'b0;
          job_flush_at[j] = ((job_mode[j] == ModeFlush) && (job_param[j] != 0)) ?
              cycle + job_param[j] : -1;
          start_valid <= 1'b1;
          start.ctx <= CTX_W'(c);
          start.gen <= ctx_gen[c];
          start.msg_addr <= AXI_ADDR_W'(job_addr[j]);
          start.msg_len <= MSG_LEN_W'(job_len[j]);
          start.dst_slot <= DST_SLOT_W'(job_slot[j]);
          start.g1 <= (job_g1[j] != 0);
          job_held[j] = 1'b0;
          if ((job_mode[j] == ModeNormal) && ($urandom_range(0, 2) == 0)) begin
            job_held[j] = 1'b1;
            ctx_hold_until[c] = (job_g1[j] != 0) ? 32'h7fff_ffff : cycle + $urandom_range(20, 400);
            lb_valid[c*LB_SLOTS+:LB_SLOTS] <= lb_valid[c*LB_SLOTS+:LB_SLOTS] | UpperSlots;
          end
        end
      end

      // flushes
      flush_valid <= 1'b0;
      flush_busy = 1'b0;

      // A flush job without a time is flushed while one of its load-buffer writes waits. Its
      // writes are held off so that the write still waits when the flush arrives.
      race_hold  = 1'b0;
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        int j;
        j = ctx_job[c];
        if ((j >= 0) && (job_mode[j] == ModeFlush) && (job_param[j] == 0) && !job_flushed[j]
            && lb_wr_valid && (int'(lb_wr.ctx) == c)) begin
          race_hold = 1'b1;
          if (!lb_wr_ready && !flush_busy) begin
            flush_busy = 1'b1;
            flush_valid <= 1'b1;
            flush_ctx   <= CTX_W'(c);
            job_flushed[j]   = 1'b1;
            ctx_idle_wait[c] = 2;
            flush_races++;
          end
        end
      end

      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        int j;
        j = ctx_job[c];
        if ((j >= 0) && !job_flushed[j] && (job_flush_at[j] >= 0) && (cycle >= job_flush_at[j])
            && !flush_busy) begin
          flush_busy = 1'b1;
          flush_valid <= 1'b1;
          flush_ctx   <= CTX_W'(c);
          job_flushed[j]   = 1'b1;
          ctx_idle_wait[c] = 2;
        end
      end
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        int j;
        j = ctx_job[c];
        if ((j >= 0) && job_flushed[j] && idle[c] && (ctx_idle_wait[c] == 0)) begin
          passed++;
          lb_valid[c*LB_SLOTS+:LB_SLOTS] <= '0;
          finish_job(j, (job_mode[j] == ModeError) ? "failed by a bus error" : "flushed");
        end
      end

      // idle after completion
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        if (ctx_idle_wait[c] > 0) begin
          ctx_idle_wait[c]--;
          if ((ctx_job[c] < 0) && idle[c]) ctx_idle_wait[c] = 0;
          else if ((ctx_job[c] < 0) && (ctx_idle_wait[c] == 0))
            fail($sformatf("ctx %0d not idle", c));
        end
        if ((ctx_hold_until[c] >= 0) && (cycle >= ctx_hold_until[c])) begin
          ctx_hold_until[c] = -1;
          lb_valid[c*LB_SLOTS+:LB_SLOTS] <= lb_valid[c*LB_SLOTS+:LB_SLOTS] & ~UpperSlots;
        end
        if (ctx_clear_at[c] == cycle)
          lb_valid[c*LB_SLOTS+:LB_SLOTS] <= (ctx_hold_until[c] >= 0) ? UpperSlots : '0;
      end

      // Credit at each grant: four free slots for a G1 job, eight for a G2 job
      if (u_dut.grant_valid) begin
        int c;
        int j;
        c = int'(u_dut.grant_ctx);
        j = ctx_job[c];
        if ((j < 0) || (u_dut.grant_job.g1 != (job_g1[j] != 0))) begin
          fail($sformatf("grant of ctx %0d does not match its job", c));
        end else begin
          if ((lb_valid[c*LB_SLOTS+:LB_SLOTS] & LB_SLOTS'((1 << job_words[j]) - 1)) != '0)
            fail($sformatf("job %0d granted without credit for %0d words", j, job_words[j]));
          if ((job_g1[j] == 0) && job_held[j]) g2_waited++;
        end
      end

      // read requests
      rd_req_ready <= (req_addr.size() < MaxReqs) && ($urandom_range(0, 9) < 6);
      if (rd_req_valid && rd_req_ready) begin
        int j;
        j = gen_job[rd_req.ctx][rd_req.gen];
        if ((j < 0) || (rd_req.client != CLIENT_XMD)) begin
          fail("read request of an unknown job");
        end else begin
          int expect_len;
          expect_len = job_len[j] - job_requested[j];
          if (expect_len > 64) expect_len = 64;
          if ((rd_req.addr != AXI_ADDR_W'(job_addr[j] + job_requested[j]))
              || (int'(rd_req.len) != expect_len))
            fail($sformatf("job %0d request addr %0h len %0d", j, rd_req.addr, rd_req.len));
          job_requested[j] += int'(rd_req.len);
          req_addr.push_back(longint'(rd_req.addr));
          req_left.push_back(int'(rd_req.len));
          req_job.push_back(j);
          req_ctx.push_back(rd_req.ctx);
          req_gen.push_back(rd_req.gen);
        end
      end

      // beats, interleaved over the oldest four requests
      if (rd_credit) credits++;
      if (credits > RD_CREDITS) fail("credit overflow");
      rd_beat_valid <= 1'b0;
      // the memory stalls now and then for a few hundred cycles
      if (memory_hold > 0) memory_hold--;
      else if ($urandom_range(0, 999) == 0) memory_hold = $urandom_range(100, 700);
      if ((memory_hold == 0) && (req_addr.size() > 0) && (credits > 0) && ($urandom_range(
              0, 1
          ) == 0)) begin
        int q;
        int n;
        int j;
        q = $urandom_range(0, (req_addr.size() > 4) ? 3 : req_addr.size() - 1);
        j = req_job[q];
        n = ($urandom_range(0, 1) == 0) ? 16 : $urandom_range(1, 16);
        if (n > req_left[q]) n = req_left[q];
        rd_beat.ctx <= req_ctx[q];
        rd_beat.gen <= req_gen[q];
        rd_beat.client <= CLIENT_XMD;
        for (int b = 0; b < 16; b++) begin
          rd_beat.data[8*b+:8] <= (b < n) ? mem[int'(req_addr[q])+b] : 8'($urandom);
        end
        rd_beat.bytes <= 5'(n);
        rd_beat.last  <= (n == req_left[q]);
        rd_beat.err   <= (job_mode[j] == ModeError) && (job_beats[j] >= job_param[j]);
        if ((job_mode[j] == ModeError) && (job_beats[j] == job_param[j]) && (job_flush_at[j] < 0))
          job_flush_at[j] = cycle + $urandom_range(5, 60);
        job_beats[j]++;
        rd_beat_valid <= 1'b1;
        credits--;
        req_addr[q] += n;
        req_left[q] -= n;
        if (req_left[q] == 0) begin
          req_addr.delete(q);
          req_left.delete(q);
          req_job.delete(q);
          req_ctx.delete(q);
          req_gen.delete(q);
        end
      end

      // load-buffer writes
      lb_wr_ready <= !race_hold && ($urandom_range(0, 3) != 0);
      if (lb_wr_valid && lb_wr_ready) begin
        int j;
        j = gen_job[lb_wr.ctx][lb_wr.gen];
        if (lb_valid[{lb_wr.ctx, lb_wr.slot}]) fail("write to a valid load-buffer slot");
        lb_valid[{lb_wr.ctx, lb_wr.slot}] <= 1'b1;
        if (j < 0) begin
          fail("load-buffer write of an unknown job");
        end else if ((int'(lb_wr.slot) >= job_words[j]) || lb_wr.side_sign || lb_wr.side_inf
                     || (lb_wr.data != {128'd0, job_expect[j][lb_wr.slot[2:0]]})) begin
          fail($sformatf(
               "job %0d slot %0d got %h expected %h",
               j,
               lb_wr.slot,
               lb_wr.data,
               job_expect[j][lb_wr.slot[2:0]]
               ));
        end else begin
          job_written[j] |= 1 << lb_wr.slot;
        end
      end

      // completions
      if (done_valid) begin
        int j;
        j = gen_job[done.ctx][done.gen];
        if ((j < 0) || (ctx_job[done.ctx] != j)) begin
          fail("completion of a job not in flight");
        end else if (job_flushed[j] || (job_mode[j] == ModeError)) begin
          fail($sformatf("job %0d completed after a flush or bus error", j));
        end else if (job_written[j] != (1 << job_words[j]) - 1) begin
          fail($sformatf("job %0d completed with slots %02h written", j, job_written[j]));
        end else begin
          passed++;
          ctx_clear_at[done.ctx] = cycle + $urandom_range(1, 400);
          finish_job(j, "");
        end
      end

      if ($countones(u_dut.stream_busy) > max_streams) max_streams = $countones(u_dut.stream_busy);
      stream_g1 = {
        u_dut.g_stream[3].u_stream.g1_q,
        u_dut.g_stream[2].u_stream.g1_q,
        u_dut.g_stream[1].u_stream.g1_q,
        u_dut.g_stream[0].u_stream.g1_q
      };
      if ((u_dut.stream_busy == 4'hf) && (stream_g1 != 4'h0) && (stream_g1 != 4'hf)) mixed_cycles++;

      if ((phase == 0) && (finished == num_jobs)) begin
        $display("%0d jobs in %0d cycles, at most %0d streams busy", num_jobs, cycle, max_streams);
        $display(
            "%0d cycles with both kinds in the four streams, %0d G1 jobs with four free slots,",
            mixed_cycles, g1_tight);
        $display("%0d G2 jobs waited for slots 4 to 7, %0d G2 and %0d G1 jobs flushed", g2_waited,
                 flushed_kind[0], flushed_kind[1]);
        if (mixed_cycles == 0) fail("the two kinds never shared the four streams");
        if (g1_tight == 0) fail("no G1 job finished with only four free slots");
        if (g2_waited == 0) fail("no G2 job waited for its upper slots");
        if ((flushed_kind[0] == 0) || (flushed_kind[1] == 0)) fail("a kind was never flushed");
        phase = 1;
        run_jobs = ResetJobs;
        next_job = 0;
        finished = 0;
        reset_at = cycle + $urandom_range(300, 1500);
      end else if ((phase == 2) && (finished == run_jobs)) begin
        if (max_streams != 4) fail("the four streams never ran together");
        if (flush_races == 0) fail("no flush met a waiting load-buffer write");
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "xmd test failed");
        $finish;
      end
      if (cycle > Watchdog) begin
        $display("watchdog: %0d of %0d jobs finished", finished, run_jobs);
        $display("%0d passed, %0d failed", passed, failed + run_jobs - finished);
        $fatal(1, "xmd test timed out");
      end
    end
  end

  // RESET
  initial begin
    start_valid = 1'b0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    rd_req_ready = 1'b0;
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    lb_valid = '0;
    lb_wr_ready = 1'b0;
    start = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule

// Unit testbench of hbv_parse with a memory model, a load-buffer model and result stores.
module tb_parse;

  import hbv_pkg::*;

  localparam int MaxCmds = 512;
  localparam int MaxWrites = 16384;
  localparam int MaxRecords = 8192;
  localparam int MaxReads = 16384;
  localparam int MaxOuts = 64;
  localparam int MemBytes = 1 << 21;
  localparam int MaxReqs = 8;
  localparam int Watchdog = 300_000;
  localparam int ResetCmds = 16;
  localparam int RejectLimit = 1000;  // cycles from the offending byte to the failure
  localparam int ModeFlush = 1;
  localparam int ModeError = 2;
  localparam int ModeStall = 3;  // the read is held back after the deciding byte's beat
  localparam int StallCycles = 2000;
  localparam string StallKinds[3] = '{"BAD_FLAGS", "X_OUT_OF_RANGE", "BAD_LENGTH"};
  localparam int ParseContexts = 14;  // the last two contexts run the result encoder
  localparam int CmdCycles = 3000;  // cycles of a command, memory stalls included
  localparam int ReadCycles = 250;  // cycles added by each read of a command

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // VECTORS
  logic   [   7:0] mem        [ MemBytes];
  int              num_cmds;
  int              cmd_enc    [  MaxCmds];
  int              cmd_pass2  [  MaxCmds];
  int              cmd_count  [  MaxCmds];
  int              cmd_slot   [  MaxCmds];
  longint          cmd_addr   [  MaxCmds];
  int              cmd_mode   [  MaxCmds];
  int              cmd_param  [  MaxCmds];
  int              cmd_status [  MaxCmds];
  int              cmd_fail_at[  MaxCmds];
  int              cmd_nwrites[  MaxCmds];
  int              cmd_wbase  [  MaxCmds];
  int              cmd_affine [  MaxCmds];
  int              cmd_nrecs  [  MaxCmds];
  int              cmd_rbase  [  MaxCmds];
  int              cmd_nreads [  MaxCmds];
  int              cmd_sbase  [  MaxCmds];
  int              wr_slot_exp[MaxWrites];
  int              wr_sign_exp[MaxWrites];
  int              wr_inf_exp [MaxWrites];
  int              wr_required[MaxWrites];
  fp_t             wr_data_exp[MaxWrites];
  int              wr_owner   [MaxWrites];  // encoding or record of the command
  bit              wr_seen    [MaxWrites];
  longint          rec_addr_exp[MaxRecords];
  int              rec_len_exp [MaxRecords];
  int              rec_required[MaxRecords];
  longint          read_addr_exp[MaxReads];
  int              read_len_exp [MaxReads];
  int              num_outs;
  longint          out_addr_v [  MaxOuts];
  int              out_err_v  [  MaxOuts];
  int              out_g1_v   [  MaxOuts];
  fp_t             out_word_v [  MaxOuts] [4];
  logic   [1535:0] out_bytes_v[  MaxOuts];

  initial begin
    string dir;
    int    fd;
    int    w;
    int    r;
    int    s;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    $readmemh({dir, "/mem.hex"}, mem);
    fd = $fopen({dir, "/commands.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/commands.txt", dir);
    void'($fscanf(fd, "%d", num_cmds));
    run_cmds = num_cmds;
    w = 0;
    r = 0;
    s = 0;
    for (int j = 0; j < num_cmds; j++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %h %d %d %d %d %d %d %d %d",
          cmd_enc[j],
          cmd_pass2[j],
          cmd_count[j],
          cmd_slot[j],
          cmd_addr[j],
          cmd_mode[j],
          cmd_param[j],
          cmd_status[j],
          cmd_fail_at[j],
          cmd_affine[j],
          cmd_nwrites[j],
          cmd_nrecs[j],
          cmd_nreads[j]
      ));
      cmd_wbase[j] = w;
      cmd_rbase[j] = r;
      cmd_sbase[j] = s;
      for (int i = 0; i < cmd_nwrites[j]; i++) begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %h",
            wr_slot_exp[w],
            wr_sign_exp[w],
            wr_inf_exp[w],
            wr_required[w],
            wr_owner[w],
            wr_data_exp[w]
        ));
        wr_seen[w] = 1'b0;
        w++;
      end
      for (int i = 0; i < cmd_nrecs[j]; i++) begin
        void'($fscanf(fd, "%h %d %d", rec_addr_exp[r], rec_len_exp[r], rec_required[r]));
        r++;
      end
      for (int i = 0; i < cmd_nreads[j]; i++) begin
        void'($fscanf(fd, "%h %d", read_addr_exp[s], read_len_exp[s]));
        s++;
      end
      if ((w > MaxWrites) || (r > MaxRecords) || (s > MaxReads)) $fatal(1, "vectors too large");
    end
    $fclose(fd);
    fd = $fopen({dir, "/outs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/outs.txt", dir);
    void'($fscanf(fd, "%d", num_outs));
    for (int t = 0; t < num_outs; t++) begin
      void'($fscanf(
          fd,
          "%h %d %d %h %h %h %h %h",
          out_addr_v[t],
          out_err_v[t],
          out_g1_v[t],
          out_word_v[t][0],
          out_word_v[t][1],
          out_word_v[t][2],
          out_word_v[t][3],
          out_bytes_v[t]
      ));
    end
    $fclose(fd);
  end

  // DUT
  logic                                       cmd_valid;
  logic                                       cmd_ready;
  hbv_parse_cmd_t                             cmd;
  logic                                       done_valid;
  hbv_done_t                                  done;
  logic                                       fail_valid;
  hbv_fail_t                                  fail_report;
  logic                                       rec_valid;
  hbv_record_t                                rec;
  logic                                       out_valid;
  logic                                       out_ready;
  hbv_out_req_t                               out_req;
  logic                                       out_done_valid;
  hbv_out_done_t                              out_done;
  logic                                       flush_valid;
  logic           [                CTX_W-1:0] flush_ctx;
  logic           [         MAX_CONTEXTS-1:0] idle;
  logic                                       rd_req_valid;
  logic                                       rd_req_ready;
  hbv_rd_req_t                                rd_req;
  logic                                       rd_beat_valid;
  hbv_rd_beat_t                               rd_beat;
  logic                                       rd_credit;
  logic                                       wr_req_valid;
  logic                                       wr_req_ready;
  hbv_wr_req_t                                wr_req;
  logic                                       wr_beat_valid;
  logic                                       wr_beat_ready;
  hbv_wr_beat_t                               wr_beat;
  logic                                       wr_rsp_valid;
  hbv_wr_rsp_t                                wr_rsp;
  logic           [MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid;
  logic                                       lb_wr_valid;
  logic                                       lb_wr_ready;
  hbv_lb_wr_t                                 lb_wr;
  logic                                       store_valid;
  hbv_store_t                                 store;

  hbv_parse u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .parse_cmd_valid_i (cmd_valid),
      .parse_cmd_ready_o (cmd_ready),
      .parse_cmd_i       (cmd),
      .parse_done_valid_o(done_valid),
      .parse_done_o      (done),
      .parse_fail_valid_o(fail_valid),
      .parse_fail_o      (fail_report),
      .rec_valid_o       (rec_valid),
      .rec_o             (rec),
      .out_valid_i       (out_valid),
      .out_ready_o       (out_ready),
      .out_i             (out_req),
      .out_done_valid_o  (out_done_valid),
      .out_done_o        (out_done),
      .flush_valid_i     (flush_valid),
      .flush_ctx_i       (flush_ctx),
      .idle_o            (idle),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_beat_valid_i   (rd_beat_valid),
      .rd_beat_i         (rd_beat),
      .rd_credit_o       (rd_credit),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_beat_valid_o   (wr_beat_valid),
      .wr_beat_ready_i   (wr_beat_ready),
      .wr_beat_o         (wr_beat),
      .wr_rsp_valid_i    (wr_rsp_valid),
      .wr_rsp_i          (wr_rsp),
      .lb_valid_i        (lb_valid),
      .lb_wr_valid_o     (lb_wr_valid),
      .lb_wr_ready_i     (lb_wr_ready),
      .lb_wr_o           (lb_wr),
      .store_valid_i     (store_valid),
      .store_i           (store)
  );

  // BOOKKEEPING
  int cycle;
  int passed;
  int failed;
  int finished;
  int next_cmd;
  int max_latency;  // from the offending byte's beat to the failure report
  int max_word_latency;  // from the beat that completes the byte's 16-byte word
  int worst_cmd;
  int credits;
  int outs_done;
  bit flush_busy;  // one flush per cycle
  int memory_hold;
  int ready_reqs[$];
  int phase;  // 0 main run, 1 traffic before the reset, 2 after it
  int run_cmds;
  int reset_at;
  int reset_end;
  bit reset_now;

  int ctx_cmd[MAX_CONTEXTS];
  logic [GEN_W-1:0] ctx_gen[MAX_CONTEXTS];
  int ctx_wait[MAX_CONTEXTS];
  int gen_cmd[MAX_CONTEXTS][1<<GEN_W];
  int consume_at[MAX_CONTEXTS*LB_SLOTS];

  int cmd_ctx[MaxCmds];
  int cmd_requested[MaxCmds];
  int cmd_byte_at[MaxCmds];
  int cmd_word_at[MaxCmds];
  int cmd_flush_at[MaxCmds];
  int cmd_flush_cyc[MaxCmds];
  int cmd_done_at[MaxCmds];
  int cmd_beats[MaxCmds];
  bit cmd_flushed[MaxCmds];
  bit cmd_failed[MaxCmds];
  bit cmd_err_sent[MaxCmds];
  bit cmd_raced[MaxCmds];
  int cmd_start[MaxCmds];  // first read request
  bit cmd_stalled[MaxCmds];  // the deciding byte's beat was sent
  bit cmd_held[MaxCmds];  // and the rest of its read held back
  int cmd_nreq[MaxCmds];  // read requests taken
  int cmd_recs[MaxCmds];  // records reported

  longint req_addr[$];
  int req_left[$];
  int req_cmd[$];
  int req_stream[$];  // offset of the request's next byte among the command's reads
  bit req_err[$];
  int req_hold[$];  // cycle from which the request's beats may go again
  logic [CTX_W-1:0] req_ctx[$];
  logic [GEN_W-1:0] req_gen[$];

  function automatic bit is_record(int enc);
    return enc inside {int'(ENC_PAIR_RECORD), int'(ENC_BATCH_KEY), int'(ENC_BATCH_SIG),
                       int'(ENC_BATCH_RECORD)};
  endfunction

  function automatic bit is_batch(int enc);
    return enc inside {int'(ENC_BATCH_KEY), int'(ENC_BATCH_SIG), int'(ENC_BATCH_RECORD)};
  endfunction

  // The flush is decided in the same clock block that checks the reports, so a report seen
  // in that cycle or the next was sent before the unit could see the flush.
  function automatic bit flush_unseen(int j);
    return cmd_flushed[j] && (cycle <= cmd_flush_cyc[j] + 1);
  endfunction

  task automatic fail(string what);
    failed++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  function automatic int writes_missing(int j);
    int missing;
    missing = 0;
    for (int w = cmd_wbase[j]; w < cmd_wbase[j] + cmd_nwrites[j]; w++) begin
      if (wr_required[w] && !wr_seen[w]) missing++;
    end
    return missing;
  endfunction

  function automatic int records_missing(int j);
    int required;
    required = 0;
    for (int r = cmd_rbase[j]; r < cmd_rbase[j] + cmd_nrecs[j]; r++) required += rec_required[r];
    return (cmd_recs[j] < required) ? required - cmd_recs[j] : 0;
  endfunction

  // Reads, records and writes that a command must show before its done or failure report.
  task automatic check_complete(int j, string what);
    if (records_missing(j) != 0)
      fail($sformatf("command %0d %s with %0d records missing", j, what, records_missing(j)));
    if (is_record(cmd_enc[j]) && (cmd_nreq[j] != cmd_nreads[j]))
      fail($sformatf("command %0d %s after %0d of %0d reads", j, what, cmd_nreq[j],
                     cmd_nreads[j]));
  endtask

  // The memory model gives one beat a cycle to all engines together, two cycles in three, with
  // random byte counts, so a busy engine gets about one byte a cycle.
  function automatic int cmd_limit(int j);
    int bytes;
    int reads;
    case (cmd_enc[j])
      int'(ENC_G1_COMPRESSED): bytes = 48 * cmd_count[j];
      int'(ENC_PAIR_RECORD), int'(ENC_BATCH_KEY):
      bytes = (cmd_affine[j] != 0) ? 128 * cmd_count[j] : 80 * cmd_count[j];
      int'(ENC_BATCH_SIG):     bytes = 128 * cmd_count[j];
      int'(ENC_BATCH_RECORD):  bytes = 32 * cmd_count[j];
      default:                 bytes = 96 * cmd_count[j];
    endcase
    // A read from inside a 16-byte line is asked for in two parts.
    if (is_record(cmd_enc[j])) reads = cmd_nreads[j];
    else reads = (cmd_pass2[j] != 0) ? cmd_count[j] : 1 + bytes / 4096;
    if (!is_record(cmd_enc[j]) && (cmd_addr[j] % 16 != 0)) reads *= 2;
    return CmdCycles + ReadCycles * reads + 2 * bytes
        + ((cmd_mode[j] == ModeStall) ? StallCycles : 0);
  endfunction

  int record_cycles[2];
  int record_count[2];
  int limit_use;  // largest share of its cycle limit that a command took, in percent
  int batch_done[3][2];  // batch commands done, by encoding and pass
  int batch_latency;  // worst rejection of a batch command from its byte
  int batch_worst_cmd;
  int stall_latency[3];  // flags, range and length faults whose read stalls after the byte
  int stall_count[3];
  int stall_held[3];

  task automatic finish_cmd(int j);
    finished++;
    if (cmd_start[j] >= 0) begin
      if ((100 * (cycle - cmd_start[j])) / cmd_limit(j) > limit_use) begin
        limit_use = (100 * (cycle - cmd_start[j])) / cmd_limit(j);
      end
      if ((phase == 0) && (cmd_enc[j] == int'(ENC_PAIR_RECORD)) && (cmd_done_at[j] >= 0)
          && !cmd_flushed[j]) begin
        record_cycles[cmd_pass2[j]] += cycle - cmd_start[j];
        record_count[cmd_pass2[j]] += cmd_count[j];
      end
      if ((phase == 0) && is_batch(cmd_enc[j]) && (cmd_done_at[j] >= 0) && !cmd_flushed[j]) begin
        batch_done[cmd_enc[j]-int'(ENC_BATCH_KEY)][cmd_pass2[j]]++;
      end
    end
    ctx_cmd[cmd_ctx[j]]  = -1;
    ctx_wait[cmd_ctx[j]] = 40;
  endtask

  initial begin
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      ctx_cmd[c]  = -1;
      ctx_gen[c]  = GEN_W'($urandom);
      ctx_wait[c] = 0;
      for (int g = 0; g < (1 << GEN_W); g++) gen_cmd[c][g] = -1;
    end
    for (int s = 0; s < MAX_CONTEXTS * LB_SLOTS; s++) consume_at[s] = -1;
    passed = 0;
    failed = 0;
    finished = 0;
    next_cmd = 0;
    cycle = 0;
    credits = RD_CREDITS;
    max_latency = 0;
    max_word_latency = 0;
    worst_cmd = -1;
    batch_latency = 0;
    batch_worst_cmd = -1;
    batch_done = '{default: 0};
    stall_latency = '{default: 0};
    stall_count = '{default: 0};
    stall_held = '{default: 0};
    phase = 0;
    memory_hold = 0;
    reset_at = -1;
    reset_end = -1;
  end

  // PARSE COMMANDS
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // reset in mid-traffic: nothing is offered or accepted during reset, all is idle after it
    if (!rst_n && (phase != 0)) begin
      if (cmd_ready || out_ready || rd_req_valid || lb_wr_valid || done_valid || fail_valid
          || wr_req_valid || wr_beat_valid || out_done_valid)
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
      cmd_valid <= 1'b0;
      flush_valid <= 1'b0;
      rd_beat_valid <= 1'b0;
      lb_valid <= '0;
      req_addr.delete();
      req_left.delete();
      req_cmd.delete();
      req_ctx.delete();
      req_gen.delete();
      req_stream.delete();
      req_err.delete();
      req_hold.delete();
      credits  = RD_CREDITS;
      next_cmd = 0;
      finished = 0;
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        ctx_cmd[c]  = -1;
        ctx_wait[c] = 0;
      end
      for (int i = 0; i < MAX_CONTEXTS * LB_SLOTS; i++) consume_at[i] = -1;
      $display("reset at cycle %0d in mid-traffic", cycle);
    end

    if (rst_n && !reset_now) begin
      // command handshake and issue
      if (cmd_valid && cmd_ready) cmd_valid <= 1'b0;
      if ((!cmd_valid || cmd_ready) && (next_cmd < run_cmds) && ($urandom_range(0, 3) != 0)) begin
        int c;
        c = $urandom_range(0, ParseContexts - 1);
        if ((ctx_cmd[c] < 0) && idle[c] && (ctx_wait[c] == 0)) begin
          int j;
          j = next_cmd;
          next_cmd++;
          ctx_gen[c] = ctx_gen[c] + 1'b1;
          ctx_cmd[c] = j;
          cmd_ctx[j] = c;
          gen_cmd[c][ctx_gen[c]] = j;
          cmd_requested[j] = 0;
          cmd_byte_at[j] = -1;
          cmd_word_at[j] = -1;
          cmd_done_at[j] = -1;
          cmd_flushed[j] = 1'b0;
          cmd_failed[j] = 1'b0;
          cmd_beats[j] = 0;
          cmd_err_sent[j] = 1'b0;
          cmd_raced[j] = 1'b0;
          cmd_start[j] = -1;
          cmd_nreq[j] = 0;
          cmd_recs[j] = 0;
          cmd_stalled[j] = 1'b0;
          cmd_held[j] = 1'b0;
          for (int w = cmd_wbase[j]; w < cmd_wbase[j] + cmd_nwrites[j]; w++) wr_seen[w] = 1'b0;
          cmd_flush_at[j] = (cmd_mode[j] == ModeFlush) ? cycle + cmd_param[j] : -1;
          cmd_valid <= 1'b1;
          cmd.ctx   <= CTX_W'(c);
          cmd.gen   <= ctx_gen[c];
          cmd.enc   <= hbv_enc_e'(cmd_enc[j]);
          cmd.pass2 <= cmd_pass2[j][0];
          cmd.addr  <= AXI_ADDR_W'(cmd_addr[j]);
          cmd.count <= COUNT_W'(cmd_count[j]);
          cmd.slot  <= LB_SLOT_W'(cmd_slot[j]);
          cmd.key_affine <= cmd_affine[j][0];
        end
      end

      // flushes, one per cycle
      flush_valid <= 1'b0;
      flush_busy = 1'b0;
      for (int c = 0; c < ParseContexts; c++) begin
        int j;
        j = ctx_cmd[c];
        if ((j >= 0) && !cmd_flushed[j] && (cmd_flush_at[j] >= 0) && (cycle >= cmd_flush_at[j])
            && !flush_busy) begin
          flush_busy = 1'b1;
          flush_valid <= 1'b1;
          flush_ctx   <= CTX_W'(c);
          cmd_flushed[j] = 1'b1;
          cmd_flush_cyc[j] = cycle;
          ctx_wait[c] = 2;
        end
      end

      // command end: flushed and idle, or done with every write seen
      for (int c = 0; c < ParseContexts; c++) begin
        int j;
        j = ctx_cmd[c];
        if (ctx_wait[c] > 0) ctx_wait[c]--;
        if ((j >= 0) && cmd_flushed[j] && idle[c] && (ctx_wait[c] == 0)) begin
          if (cmd_failed[j] || cmd_raced[j] || (cmd_mode[j] != 0)) passed++;
          lb_valid[c*LB_SLOTS+:LB_SLOTS] <= '0;
          for (int s = 0; s < LB_SLOTS; s++) consume_at[c*LB_SLOTS+s] = -1;
          finish_cmd(j);
        end else if ((j >= 0) && (cmd_done_at[j] >= 0)) begin
          if (writes_missing(j) == 0) begin
            passed++;
            finish_cmd(j);
          end else if (cycle > cmd_done_at[j] + 20) begin
            fail($sformatf("command %0d done with %0d writes missing", j, writes_missing(j)));
            finish_cmd(j);
          end
        end
        if ((ctx_cmd[c] < 0) && (ctx_wait[c] == 1) && !idle[c])
          fail($sformatf("ctx %0d not idle", c));
        if ((ctx_cmd[c] >= 0) && (cmd_start[ctx_cmd[c]] >= 0)
            && (cycle - cmd_start[ctx_cmd[c]] > cmd_limit(ctx_cmd[c]))) begin
          $display("%0d passed, %0d failed", passed, failed + 1);
          $fatal(1, "command %0d on ctx %0d still running after %0d cycles", ctx_cmd[c], c,
                 cmd_limit(ctx_cmd[c]));
        end
      end

      // read requests
      rd_req_ready <= (req_addr.size() < MaxReqs) && ($urandom_range(0, 9) < 6);
      if (rd_req_valid && rd_req_ready) begin
        int j;
        j = gen_cmd[rd_req.ctx][rd_req.gen];
        if ((j < 0) || (rd_req.client != CLIENT_PARSE)) begin
          fail("read request of an unknown command");
        end else begin
          if (is_record(cmd_enc[j])) begin
            // a record, then its key or signature, then the next record, each in one request
            int s;
            s = cmd_sbase[j] + cmd_nreq[j];
            if ((cmd_nreq[j] >= cmd_nreads[j]) || (rd_req.addr != AXI_ADDR_W'(read_addr_exp[s]))
                || (int'(rd_req.len) != read_len_exp[s]))
              fail($sformatf("command %0d read %0d addr %0h len %0d", j, cmd_nreq[j],
                             rd_req.addr, rd_req.len));
          end else if ((rd_req.addr != AXI_ADDR_W'(cmd_addr[j] + cmd_requested[j]))
                       || (rd_req.len == 0) || (rd_req.len > 4096)) begin
            fail($sformatf("command %0d request addr %0h len %0d", j, rd_req.addr, rd_req.len));
          end
          // The memory master would hold back the tail of a line that a request starts inside.
          if ((rd_req.addr[3:0] != 4'd0) && (int'(rd_req.addr[3:0]) + int'(rd_req.len) > 16))
            fail($sformatf("command %0d read at %h of %0d bytes runs on from inside a line", j,
                           rd_req.addr, rd_req.len));
          req_addr.push_back(longint'(rd_req.addr));
          req_left.push_back(int'(rd_req.len));
          req_cmd.push_back(j);
          req_ctx.push_back(rd_req.ctx);
          req_gen.push_back(rd_req.gen);
          req_stream.push_back(cmd_requested[j]);
          req_err.push_back(1'b0);
          req_hold.push_back(0);
          cmd_requested[j] += int'(rd_req.len);
          cmd_nreq[j]++;
          if (cmd_start[j] < 0) cmd_start[j] = cycle;
        end
      end

      // beats of the oldest four requests, split at random byte counts
      if (rd_credit) credits++;
      if (credits > RD_CREDITS) fail("credit overflow");
      rd_beat_valid <= 1'b0;
      // the memory stalls now and then for a few hundred cycles
      if (memory_hold > 0) memory_hold--;
      else if ($urandom_range(0, 999) == 0) memory_hold = $urandom_range(100, 700);
      // the oldest four requests that are not held back
      ready_reqs.delete();
      foreach (req_addr[i]) begin
        if ((req_hold[i] <= cycle) && (ready_reqs.size() < 4)) ready_reqs.push_back(i);
      end
      if ((memory_hold == 0) && (ready_reqs.size() > 0) && (credits > 0) && ($urandom_range(
              0, 2
          ) != 0)) begin
        int q;
        int n;
        int j;
        int offset;
        q = ready_reqs[$urandom_range(0, ready_reqs.size() - 1)];
        j = req_cmd[q];
        n = ($urandom_range(0, 1) == 0) ? 16 : $urandom_range(1, 16);
        offset = req_stream[q];
        // A stall case ends the deciding byte's beat param bytes after that byte, and the beats
        // before it stop short of the byte.
        if ((cmd_mode[j] == ModeStall) && !cmd_stalled[j] && (offset <= cmd_fail_at[j])) begin
          if (cmd_fail_at[j] + cmd_param[j] + 1 - offset <= 16)
            n = cmd_fail_at[j] + cmd_param[j] + 1 - offset;
          else if (n > cmd_fail_at[j] - offset) n = cmd_fail_at[j] - offset;
        end
        if (n > req_left[q]) n = req_left[q];
        if ((cmd_fail_at[j] >= offset) && (cmd_fail_at[j] < offset + n)) begin
          cmd_byte_at[j] = cycle;
          if ((cmd_mode[j] == ModeStall) && !cmd_stalled[j]) begin
            cmd_stalled[j] = 1'b1;
            if (n < req_left[q]) begin
              cmd_held[j] = 1'b1;
              req_hold[q] = cycle + StallCycles;
            end
          end
        end
        // Every encoding and record is a whole number of 16-byte words, so the word that holds
        // the offending byte ends at the next stream offset of 15 modulo 16.
        if ((cmd_fail_at[j] >= 0) && ((cmd_fail_at[j] | 15) >= offset)
            && ((cmd_fail_at[j] | 15) < offset + n))
          cmd_word_at[j] = cycle;
        // A bus error marks the beat that reaches the chosen byte and the rest of its burst.
        if ((cmd_mode[j] == ModeError) && (cmd_param[j] < offset + n)) req_err[q] = 1'b1;
        if (req_err[q] && !cmd_err_sent[j]) begin
          cmd_err_sent[j] = 1'b1;
          cmd_flush_at[j] = cycle + $urandom_range(5, 60);
        end
        rd_beat.ctx <= req_ctx[q];
        rd_beat.gen <= req_gen[q];
        rd_beat.client <= CLIENT_PARSE;
        for (int b = 0; b < 16; b++) begin
          rd_beat.data[8*b+:8] <= ((b < n) && !req_err[q]) ? mem[int'(req_addr[q])+b]
              : 8'($urandom);
        end
        rd_beat.bytes <= 5'(n);
        rd_beat.last  <= (n == req_left[q]);
        rd_beat.err   <= req_err[q];
        rd_beat_valid <= 1'b1;
        credits--;
        req_addr[q] += n;
        req_left[q] -= n;
        req_stream[q] += n;
        if (req_left[q] == 0) begin
          req_addr.delete(q);
          req_left.delete(q);
          req_cmd.delete(q);
          req_ctx.delete(q);
          req_gen.delete(q);
          req_stream.delete(q);
          req_err.delete(q);
          req_hold.delete(q);
        end
      end

      // load buffer: accept writes, consume slots after a random delay
      lb_wr_ready <= ($urandom_range(0, 3) != 0);
      if (lb_wr_valid && lb_wr_ready) begin
        int j;
        int match;
        j = gen_cmd[lb_wr.ctx][lb_wr.gen];
        match = -1;
        if (lb_valid[{lb_wr.ctx, lb_wr.slot}]) fail("write to a valid load-buffer slot");
        lb_valid[{lb_wr.ctx, lb_wr.slot}] <= 1'b1;
        // one slot in eight is held for a few hundred cycles, so the write queue backs up
        consume_at[{lb_wr.ctx, lb_wr.slot}] = cycle + (($urandom_range(0, 7) == 0) ?
            $urandom_range(200, 600) : $urandom_range(1, 80));
        if (j >= 0) begin
          for (int w = cmd_wbase[j]; w < cmd_wbase[j] + cmd_nwrites[j]; w++) begin
            if ((match < 0) && !wr_seen[w] && (wr_slot_exp[w] == int'(lb_wr.slot))) match = w;
          end
        end
        if (match < 0) begin
          fail(
              $sformatf(
              "unexpected load-buffer write ctx %0d slot %0d, command %0d", lb_wr.ctx, lb_wr.slot, j
              ));
        end else if ((lb_wr.data != wr_data_exp[match])
                     || (lb_wr.side_sign != wr_sign_exp[match][0])
                     || (lb_wr.side_inf != wr_inf_exp[match][0])) begin
          fail($sformatf(
               "command %0d slot %0d got %h s%0d i%0d expected %h s%0d i%0d",
               j,
               lb_wr.slot,
               lb_wr.data,
               lb_wr.side_sign,
               lb_wr.side_inf,
               wr_data_exp[match],
               wr_sign_exp[match],
               wr_inf_exp[match]
               ));
        end else begin
          wr_seen[match] = 1'b1;
          if (is_record(cmd_enc[j]) && (cmd_recs[j] <= wr_owner[match]))
            fail($sformatf("command %0d wrote point %0d before its record", j, wr_owner[match]));
        end
      end
      for (int s = 0; s < MAX_CONTEXTS * LB_SLOTS; s++) begin
        if (consume_at[s] == cycle) begin
          lb_valid[s] <= 1'b0;
          consume_at[s] = -1;
        end
      end

      // reports
      if (done_valid) begin
        int j;
        j = gen_cmd[done.ctx][done.gen];
        if ((j >= 0) && flush_unseen(j)) begin
          // report sent before the flush reached the unit
        end else if ((j < 0) || (ctx_cmd[done.ctx] != j) || cmd_flushed[j]
                     || (cmd_done_at[j] >= 0)) begin
          fail($sformatf(
               "done of command %0d not in flight (ctx %0d gen %0d)", j, done.ctx, done.gen));
        end else if (cmd_err_sent[j]) begin
          fail($sformatf("command %0d done after a bus error", j));
          cmd_done_at[j] = cycle;
        end else if (cmd_status[j] != int'(ST_OK)) begin
          fail($sformatf("command %0d done, expected status %0d", j, cmd_status[j]));
          cmd_done_at[j] = cycle;
        end else begin
          cmd_done_at[j] = cycle;
          check_complete(j, "done");
        end
      end
      if (fail_valid) begin
        int j;
        j = gen_cmd[fail_report.ctx][fail_report.gen];
        if ((j >= 0) && flush_unseen(j)) begin
          // report sent before the flush reached the unit
        end else if ((j < 0) || (ctx_cmd[fail_report.ctx] != j) || cmd_flushed[j]
                     || cmd_failed[j]) begin
          fail("failure of a command not in flight");
        end else begin
          int latency;
          latency = cycle - cmd_byte_at[j];
          if (cmd_mode[j] == ModeError) begin
            fail($sformatf("command %0d failed by the parser after a bus error", j));
          end else if (int'(fail_report.status) != cmd_status[j]) begin
            fail($sformatf(
                 "command %0d status %0d expected %0d", j, fail_report.status, cmd_status[j]));
          end else if ((cmd_byte_at[j] < 0) || (latency > RejectLimit)) begin
            fail($sformatf("command %0d rejected %0d cycles after its byte", j, latency));
          end
          if (latency > max_latency) begin
            max_latency = latency;
            worst_cmd   = j;
          end
          if (is_batch(cmd_enc[j]) && (cmd_mode[j] == 0) && (latency > batch_latency)) begin
            batch_latency   = latency;
            batch_worst_cmd = j;
          end
          if ((cmd_word_at[j] >= 0) && (cycle - cmd_word_at[j] > max_word_latency))
            max_word_latency = cycle - cmd_word_at[j];
          if (cmd_mode[j] == ModeStall) begin
            int kind;
            case (fail_report.status)
              ST_BAD_FLAGS:      kind = 0;
              ST_X_OUT_OF_RANGE: kind = 1;
              default:           kind = 2;
            endcase
            stall_count[kind]++;
            if (cmd_held[j]) stall_held[kind]++;
            if (latency > stall_latency[kind]) stall_latency[kind] = latency;
          end
          if (cmd_mode[j] inside {0, ModeStall}) check_complete(j, "failed");
          cmd_failed[j]   = 1'b1;
          cmd_flush_at[j] = cycle + $urandom_range(1, 30);
        end
      end

      // records: in order, with their fields, and in pass 2 after the previous key's writes
      if (rec_valid) begin
        int j;
        j = gen_cmd[rec.ctx][rec.gen];
        if ((j >= 0) && flush_unseen(j)) begin
          // report sent before the flush reached the unit
        end else if ((j < 0) || (ctx_cmd[rec.ctx] != j) || cmd_flushed[j] || cmd_failed[j]
                     || (cmd_done_at[j] >= 0)) begin
          fail($sformatf("record of a command not in flight (ctx %0d gen %0d)", rec.ctx, rec.gen));
        end else if (!is_record(cmd_enc[j]) || (cmd_recs[j] >= cmd_nrecs[j])) begin
          fail($sformatf("command %0d unexpected record %0d", j, cmd_recs[j]));
        end else begin
          int r;
          int waiting;
          r = cmd_rbase[j] + cmd_recs[j];
          if ((rec.msg_addr != AXI_ADDR_W'(rec_addr_exp[r])) || (int'(rec.msg_len) != rec_len_exp[r]))
            fail($sformatf(
                 "command %0d record %0d got %h len %0d expected %h len %0d",
                 j,
                 cmd_recs[j],
                 rec.msg_addr,
                 rec.msg_len,
                 rec_addr_exp[r],
                 rec_len_exp[r]
                 ));
          waiting = 0;
          for (int w = cmd_wbase[j]; w < cmd_wbase[j] + cmd_nwrites[j]; w++) begin
            if ((wr_owner[w] < cmd_recs[j]) && !wr_seen[w] && wr_required[w]) begin
              if (!lb_wr_valid || (lb_wr.ctx != rec.ctx) || (int'(lb_wr.slot) != wr_slot_exp[w]))
                waiting++;
            end
          end
          if (waiting != 0)
            fail($sformatf("command %0d record %0d before %0d writes of the previous key", j,
                           cmd_recs[j], waiting));
          cmd_recs[j]++;
        end
      end

      if ((phase == 0) && (finished == num_cmds) && (outs_done == num_outs)) begin
        $display("%0d commands and %0d results in %0d cycles", num_cmds, num_outs, cycle);
        $display("rejection at most %0d cycles after the byte (command %0d), %0d after its word",
                 max_latency, worst_cmd, max_word_latency);
        $display("records: %0d cycles each in pass 1, %0d in pass 2, longest command %0d%% of its limit",
                 record_cycles[0] / ((record_count[0] > 0) ? record_count[0] : 1),
                 record_cycles[1] / ((record_count[1] > 0) ? record_count[1] : 1), limit_use);
        $display("batch rejection at most %0d cycles after the byte (command %0d)", batch_latency,
                 batch_worst_cmd);
        $display("stalled read (%0d cycles) after the deciding byte, rejection at most:",
                 StallCycles);
        foreach (stall_count[k]) begin
          $display("  %-14s %4d cycles after the byte, %0d cases, %0d held", StallKinds[k],
                   stall_latency[k], stall_count[k], stall_held[k]);
          if (stall_held[k] == 0) fail($sformatf("no stalled %s case", StallKinds[k]));
        end
        if ((record_count[0] == 0) || (record_count[1] == 0)) fail("no record command finished");
        for (int e = 0; e < 3; e++) begin
          $display("%s done in pass 1 and 2: %0d %0d", hbv_enc_e'(int'(ENC_BATCH_KEY) + e),
                   batch_done[e][0], batch_done[e][1]);
          if ((batch_done[e][0] == 0) || (batch_done[e][1] == 0))
            fail($sformatf("no %s command finished in each pass",
                           hbv_enc_e'(int'(ENC_BATCH_KEY) + e)));
        end
        if (flush_race && (races == 0)) fail("no flush met a report");
        phase = 1;
        run_cmds = ResetCmds;
        next_cmd = 0;
        finished = 0;
        reset_at = cycle + $urandom_range(100, 800);
      end else if ((phase == 2) && (finished == run_cmds)) begin
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "parse test failed");
        $finish;
      end
      if (cycle > Watchdog) begin
        for (int c = 0; c < MAX_CONTEXTS; c++) begin
          if (ctx_cmd[c] >= 0) $display("ctx %0d stuck in command %0d", c, ctx_cmd[c]);
        end
        $display("%0d passed, %0d failed", passed, failed + run_cmds - finished);
        $fatal(1, "parse test timed out");
      end
    end
  end

  // FLUSH AGAINST A REPORT
  // With +flush_race, a context is flushed in the very cycle its engine finds a bad byte or
  // finishes, as an abort or another unit's failure of the job may do. The flush must drop the
  // report, and the context must run its next command. Every third command is spared, because a
  // record command reports once per record and would otherwise almost never finish.
  bit         flush_race;
  int         races;
  logic [3:0] engine_reports;

  for (genvar e = 0; e < 4; e++) begin : g_report
    assign engine_reports[e] = u_dut.g_engine[e].u_engine.check_fail
        || u_dut.g_engine[e].u_engine.finished || u_dut.g_engine[e].u_engine.record_end;
  end

  initial begin
    flush_race = $test$plusargs("flush_race");
    races = 0;
  end

  always @(negedge clk) begin
    if (flush_race && rst_n && (phase == 0)) begin
      for (int e = 0; e < 4; e++) begin
        int c;
        int j;
        c = int'(u_dut.engine_ctx[e]);
        j = ctx_cmd[c];
        if (engine_reports[e] && u_dut.engine_busy[e] && !flush_valid && (j >= 0)
            && !cmd_flushed[j] && (j % 3 != 2) && ($urandom % 2 == 0)) begin
          flush_valid = 1'b1;
          flush_ctx = CTX_W'(c);
          cmd_flushed[j] = 1'b1;
          cmd_flush_cyc[j] = cycle;
          cmd_raced[j] = 1'b1;
          ctx_wait[c] = 2;
          races++;
        end
      end
    end
  end

  // RESULT ENCODER
  // Each result goes through junk stores that are overwritten, a PAIR store that must be
  // ignored, and a write port with random ready. Inputs change on the falling edge.
  task automatic put_store(int ctx, logic [GEN_W-1:0] gen, hbv_space_e space, int index,
                           fp_t value);
    @(negedge clk);
    store_valid = 1'b1;
    store.ctx = CTX_W'(ctx);
    store.gen = gen;
    store.dst.space = space;
    store.dst.index = OPND_INDEX_W'(index);
    store.data = value;
    @(negedge clk);
    store_valid = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  initial begin
    outs_done = 0;
    store_valid = 1'b0;
    store = '0;
    out_valid = 1'b0;
    out_req = '0;
    wr_req_ready = 1'b0;
    wr_beat_ready = 1'b0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    wait (rst_n);
    repeat (3) @(posedge clk);
    for (int t = 0; t < num_outs; t++) begin
      int               c;
      logic [GEN_W-1:0] g;
      int               order[$];
      int               words;
      int               beats;
      c = ParseContexts + (t % 2);
      g = GEN_W'(t);
      words = (out_g1_v[t] != 0) ? 2 : 4;
      beats = words * FP_BYTES / 16;
      // A G1 result leaves words 2 and 3 as an earlier job stored them.
      if (out_g1_v[t] != 0) begin
        put_store(c, g + 1'b1, SPACE_OUT, 2, out_word_v[t][2]);
        put_store(c, g + 1'b1, SPACE_OUT, 3, out_word_v[t][3]);
      end
      order.delete();
      for (int i = 0; i < words; i++) begin
        put_store(c, g, SPACE_OUT, i, fp_t'({$urandom, $urandom}));
        order.push_back(i);
      end
      order.shuffle();
      foreach (order[i]) begin
        put_store(c, g, SPACE_OUT, order[i], out_word_v[t][order[i]]);
        put_store(c, g, SPACE_PAIR, order[i], fp_t'({$urandom, $urandom}));
      end

      @(negedge clk);
      out_valid = 1'b1;
      out_req.ctx = CTX_W'(c);
      out_req.gen = g;
      out_req.out_addr = AXI_ADDR_W'(out_addr_v[t]);
      out_req.g1 = (out_g1_v[t] != 0);
      @(posedge clk);
      while (!out_ready) @(posedge clk);
      @(negedge clk);
      out_valid = 1'b0;

      forever begin
        wr_req_ready = ($urandom_range(0, 1) == 0);
        @(posedge clk);
        if (wr_req_valid && wr_req_ready) break;
        @(negedge clk);
      end
      if ((wr_req.ctx != CTX_W'(c)) || (wr_req.gen != g) || (wr_req.client != CLIENT_PARSE)
          || (wr_req.addr != AXI_ADDR_W'(out_addr_v[t]))
          || (int'(wr_req.len) != words * FP_BYTES))
        fail($sformatf("result %0d write request %p", t, wr_req));
      @(negedge clk);
      wr_req_ready = 1'b0;

      for (int k = 0; k < beats; k++) begin
        forever begin
          wr_beat_ready = ($urandom_range(0, 2) != 0);
          @(posedge clk);
          if (wr_beat_valid && wr_beat_ready) break;
          @(negedge clk);
        end
        for (int b = 0; b < 16; b++) begin
          if (wr_beat.data[8*b+:8] != out_bytes_v[t][1535-8*(16*k+b)-:8]) begin
            fail($sformatf(
                 "result %0d byte %0d got %h expected %h",
                 t,
                 16 * k + b,
                 wr_beat.data[8*b+:8],
                 out_bytes_v[t][1535-8*(16*k+b)-:8]
                 ));
          end
        end
        if (wr_beat.last != (k == beats - 1))
          fail($sformatf("result %0d last flag on beat %0d", t, k));
        @(negedge clk);
        wr_beat_ready = 1'b0;
      end

      repeat ($urandom_range(0, 20)) @(negedge clk);
      wr_rsp_valid = 1'b1;
      wr_rsp.ctx = CTX_W'(c);
      wr_rsp.gen = g;
      wr_rsp.client = CLIENT_PARSE;
      wr_rsp.err = out_err_v[t][0];
      @(negedge clk);
      wr_rsp_valid = 1'b0;
      while (!out_done_valid) @(negedge clk);
      if ((out_done.ctx != CTX_W'(c)) || (out_done.gen != g) || (out_done.err != out_err_v[t][0]))
        fail($sformatf("result %0d completion %p", t, out_done));
      else passed++;
      outs_done++;
    end
  end

  // RESET
  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    rd_req_ready = 1'b0;
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    lb_valid = '0;
    lb_wr_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule


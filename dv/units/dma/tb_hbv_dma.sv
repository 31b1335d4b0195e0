// Unit testbench of hbv_dma against the AXI4 memory model.
module tb_hbv_dma;
  import hbv_pkg::*;

  localparam int unsigned NC = NUM_CLIENTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic                            drain;
  logic         [          NC-1:0] rd_req_valid;
  logic         [          NC-1:0] rd_req_ready;
  hbv_rd_req_t                     rd_req        [NC];
  logic         [          NC-1:0] rd_beat_valid;
  hbv_rd_beat_t                    rd_beat       [NC];
  logic         [          NC-1:0] rd_credit;
  logic         [          NC-1:0] wr_req_valid;
  logic         [          NC-1:0] wr_req_ready;
  hbv_wr_req_t                     wr_req        [NC];
  logic         [          NC-1:0] wr_beat_valid;
  logic         [          NC-1:0] wr_beat_ready;
  hbv_wr_beat_t                    wr_beat       [NC];
  logic         [          NC-1:0] wr_rsp_valid;
  hbv_wr_rsp_t                     wr_rsp;
  logic                            fail_valid;
  hbv_fail_t                       fail;
  logic                            budget_valid;
  logic         [       CTX_W-1:0] budget_ctx;
  logic         [            31:0] budget_bytes;
  logic                            flush_valid;
  logic         [       CTX_W-1:0] flush_ctx;
  logic         [MAX_CONTEXTS-1:0] idle;
  logic                            bus_idle;

  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  hbv_dma u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .drain_i        (drain),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat),
      .rd_credit_i    (rd_credit),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_ready_o(wr_beat_ready),
      .wr_beat_i      (wr_beat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .fail_valid_o   (fail_valid),
      .fail_o         (fail),
      .budget_valid_i (budget_valid),
      .budget_ctx_i   (budget_ctx),
      .budget_bytes_i (budget_bytes),
      .flush_valid_i  (flush_valid),
      .flush_ctx_i    (flush_ctx),
      .idle_o         (idle),
      .bus_idle_o     (bus_idle),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready)
  );

  axi_mem_model u_mem (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // SCOREBOARD
  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic [63:0]      addr;
    int unsigned      len;
    logic             over_budget;  // expected to fail with BAD_LENGTH
    logic [7:0]       data[];
    logic             err[];        // expected error flag per client beat
    int unsigned      seen;
  } rd_t;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic [63:0]      addr;
    int unsigned      len;
    logic [7:0]       data[];
    logic [7:0]       guard[32];  // 16 bytes either side
    logic             err;
    int unsigned      sent;
  } wr_t;

  int unsigned                    errors = 0;
  rd_t                            rd_queue            [NC] [$];
  rd_t                            rd_flight           [NC] [$];
  wr_t                            wr_queue            [NC] [$];
  wr_t                            wr_beats            [NC] [$];
  wr_t                            wr_flight           [NC] [$];
  hbv_fail_t                      fails               [ $];
  int unsigned                    held                [NC];
  int unsigned                    consume_pct = 60;
  int unsigned                    beat_valid_pct = 80;
  logic        [MAX_CONTEXTS-1:0] flushed_ctx = '0;

  function automatic void error(string what);
    errors++;
    $display("%0t ERROR %s", $time, what);
  endfunction

  function automatic logic window_hit(logic [63:0] beat_addr);
    return u_mem.resp_of(beat_addr) != 2'b00;
  endfunction

  function automatic rd_t make_read(logic [CTX_W-1:0] ctx, logic [GEN_W-1:0] gen, logic [63:0] addr,
                                    int unsigned len);
    rd_t r;
    int unsigned beats;
    int unsigned offset;
    logic sticky;
    r.ctx         = ctx;
    r.gen         = gen;
    r.addr        = addr;
    r.len         = len;
    r.over_budget = 1'b0;
    r.seen        = 0;
    r.data        = new[len];
    for (int unsigned i = 0; i < len; i++) r.data[i] = u_mem.peek(addr + 64'(i));
    beats  = (len + 15) / 16;
    offset = 32'(addr[3:0]);
    r.err  = new[beats];
    sticky = 1'b0;
    for (int unsigned k = 0; k < beats; k++) begin
      int unsigned last_byte;
      last_byte = (16 * k + 15 < len) ? 16 * k + 15 : len - 1;
      for (int unsigned j = 0; j <= (offset + last_byte) / 16; j++) begin
        if (window_hit((addr & ~64'hf) + 64'(16 * j))) sticky = 1'b1;
      end
      r.err[k] = sticky;
    end
    return r;
  endfunction

  function automatic wr_t make_write(logic [CTX_W-1:0] ctx, logic [GEN_W-1:0] gen,
                                     logic [63:0] addr, int unsigned len);
    wr_t w;
    w.ctx  = ctx;
    w.gen  = gen;
    w.addr = addr;
    w.len  = len;
    w.sent = 0;
    w.err  = 1'b0;
    w.data = new[len];
    for (int unsigned i = 0; i < len; i++) w.data[i] = 8'($urandom);
    for (int unsigned i = 0; i < 16; i++) begin
      w.guard[i]    = u_mem.peek(addr - 64'(16 - i));
      w.guard[16+i] = u_mem.peek(addr + 64'(len + i));
    end
    for (logic [63:0] a = addr & ~64'hf; a < addr + 64'(len); a += 16) begin
      if (window_hit(a)) w.err = 1'b1;
    end
    return w;
  endfunction

  // READ CLIENTS
  always @(posedge clk) begin
    if (rst_n)
      for (int unsigned c = 0; c < NC; c++) begin
        // A request of a context flushed in this cycle was already taken off the queue.
        if (rd_req_valid[c] && rd_req_ready[c] && !(c != 0 && flushed_ctx[rd_req[c].ctx])) begin
          rd_t r;
          r = rd_queue[c].pop_front();
          if (!r.over_budget) rd_flight[c].push_back(r);
        end
        rd_req_valid[c] <= 1'b0;
        if (rd_queue[c].size() != 0) begin
          rd_req_valid[c]  <= 1'b1;
          rd_req[c].ctx    <= rd_queue[c][0].ctx;
          rd_req[c].gen    <= rd_queue[c][0].gen;
          rd_req[c].client <= hbv_client_e'(c);
          rd_req[c].addr   <= rd_queue[c][0].addr;
          rd_req[c].len    <= MSG_LEN_W'(rd_queue[c][0].len);
        end

        rd_credit[c] <= 1'b0;
        if (held[c] != 0 && $urandom_range(99) < consume_pct) begin
          held[c]--;
          rd_credit[c] <= 1'b1;
        end

        if (rd_beat_valid[c]) begin
          held[c]++;
          if (held[c] > RD_CREDITS) error($sformatf("client %0d holds more beats than credits", c));
          if (rd_beat[c].client != hbv_client_e'(c)) error("beat client");
          if (rd_flight[c].size() == 0) begin
            error($sformatf("client %0d: unexpected beat ctx %0d", c, rd_beat[c].ctx));
          end else begin
            int unsigned k;
            int unsigned n;
            k = rd_flight[c][0].seen;
            n = (rd_flight[c][0].len - 16 * k < 16) ? rd_flight[c][0].len - 16 * k : 16;
            if (rd_beat[c].ctx != rd_flight[c][0].ctx || rd_beat[c].gen != rd_flight[c][0].gen) begin
              error($sformatf(
                    "client %0d: beat of ctx %0d gen %0d, expected %0d %0d",
                    c,
                    rd_beat[c].ctx,
                    rd_beat[c].gen,
                    rd_flight[c][0].ctx,
                    rd_flight[c][0].gen
                    ));
            end
            if (32'(rd_beat[c].bytes) != n)
              error($sformatf("client %0d: bytes %0d, expected %0d", c, rd_beat[c].bytes, n));
            if (rd_beat[c].err != rd_flight[c][0].err[k]) begin
              error($sformatf("client %0d: beat %0d err %0b", c, k, rd_beat[c].err));
            end
            if (!rd_flight[c][0].err[k]) begin
              for (int unsigned i = 0; i < n; i++) begin
                if (rd_beat[c].data[8*i+:8] != rd_flight[c][0].data[16*k+i]) begin
                  error($sformatf(
                        "client %0d: addr %h len %0d beat %0d byte %0d: %h, expected %h",
                        c,
                        rd_flight[c][0].addr,
                        rd_flight[c][0].len,
                        k,
                        i,
                        rd_beat[c].data[8*i+:8],
                        rd_flight[c][0].data[16*k+i]
                        ));
                  break;
                end
              end
            end
            rd_flight[c][0].seen++;
            if (rd_beat[c].last != (16 * (k + 1) >= rd_flight[c][0].len)) error("beat last");
            if (16 * (k + 1) >= rd_flight[c][0].len) void'(rd_flight[c].pop_front());
          end
        end
      end
  end

  // WRITE CLIENTS
  always @(posedge clk) begin
    if (rst_n)
      for (int unsigned c = 0; c < NC; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          wr_t w;
          w = wr_queue[c].pop_front();
          wr_beats[c].push_back(w);
          wr_flight[c].push_back(w);
        end
        wr_req_valid[c] <= 1'b0;
        if (wr_queue[c].size() != 0) begin
          wr_req_valid[c]  <= 1'b1;
          wr_req[c].ctx    <= wr_queue[c][0].ctx;
          wr_req[c].gen    <= wr_queue[c][0].gen;
          wr_req[c].client <= hbv_client_e'(c);
          wr_req[c].addr   <= wr_queue[c][0].addr;
          wr_req[c].len    <= MSG_LEN_W'(wr_queue[c][0].len);
        end

        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          wr_beats[c][0].sent++;
          if (16 * wr_beats[c][0].sent >= wr_beats[c][0].len) void'(wr_beats[c].pop_front());
        end
        // An offered beat stays until it is taken.
        if (!wr_beat_valid[c] || wr_beat_ready[c]) begin
          wr_beat_valid[c] <= 1'b0;
          if (wr_beats[c].size() != 0 && $urandom_range(99) < beat_valid_pct) begin
            logic [AXI_DATA_W-1:0] d;
            int unsigned k;
            k = wr_beats[c][0].sent;
            d = '0;
            for (int unsigned i = 0; i < 16; i++) begin
              if (16 * k + i < wr_beats[c][0].len) d[8*i+:8] = wr_beats[c][0].data[16*k+i];
            end
            wr_beat_valid[c] <= 1'b1;
            wr_beat[c].data  <= d;
            wr_beat[c].last  <= 16 * (k + 1) >= wr_beats[c][0].len;
          end
        end

        if (wr_rsp_valid[c]) begin
          if (wr_flight[c].size() == 0) begin
            error("unexpected write response");
          end else begin
            wr_t w;
            w = wr_flight[c].pop_front();
            if (wr_rsp.client != hbv_client_e'(c) || wr_rsp.ctx != w.ctx || wr_rsp.gen != w.gen) begin
              error("write response fields");
            end
            if (wr_rsp.err != w.err) error($sformatf("write response err %0b", wr_rsp.err));
            if (!w.err) begin
              for (int unsigned i = 0; i < w.len; i++) begin
                if (u_mem.peek(w.addr + 64'(i)) != w.data[i]) begin
                  error($sformatf("write %h len %0d byte %0d wrong", w.addr, w.len, i));
                  break;
                end
              end
            end
            for (int unsigned i = 0; i < 16; i++) begin
              if (u_mem.peek(
                      w.addr - 64'(16 - i)
                  ) != w.guard[i] || u_mem.peek(
                      w.addr + 64'(w.len + i)
                  ) != w.guard[16+i]) begin
                error($sformatf("write %h len %0d touched a byte outside", w.addr, w.len));
                break;
              end
            end
          end
        end
      end
  end

  // JOB FAILURES AND FLUSH CHECKS
  logic [MAX_CONTEXTS-1:0] flushed_q = '0;
  int unsigned held_flushes = 0;

  always @(posedge clk) begin
    if (u_dut.g_rd[1].u_rd.hold_valid_q && u_dut.g_rd[1].u_rd.hold_flushed) held_flushes++;
    if (u_dut.g_rd[2].u_rd.hold_valid_q && u_dut.g_rd[2].u_rd.hold_flushed) held_flushes++;
  end

  always @(posedge clk) begin
    if (rst_n && fail_valid) fails.push_back(fail);
    flushed_q <= flushed_ctx;
    for (int unsigned c = 1; c < NC; c++) begin
      if (rst_n && rd_beat_valid[c] && flushed_q[rd_beat[c].ctx]) begin
        error($sformatf("beat of flushed context %0d", rd_beat[c].ctx));
      end
    end
  end

  // TEST STEPS
  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic quiet();
    for (int unsigned c = 0; c < NC; c++) begin
      if (rd_queue[c].size() != 0 || rd_flight[c].size() != 0 || held[c] != 0) return 1'b0;
      if (wr_queue[c].size() != 0 || wr_flight[c].size() != 0) return 1'b0;
    end
    return u_mem.reads_out == 0 && u_mem.writes_out == 0 && bus_idle && (&idle);
  endfunction

  task automatic settle(string name);
    int unsigned n = 0;
    while (!quiet()) begin
      @(posedge clk);
      n++;
      if (n == 200000) begin
        error($sformatf("%s: no progress", name));
        for (int unsigned c = 0; c < NC; c++) begin
          $display("client %0d: queued %0d, in flight %0d, held %0d, writes %0d/%0d", c,
                   rd_queue[c].size(), rd_flight[c].size(), held[c], wr_queue[c].size(),
                   wr_flight[c].size());
        end
        return;
      end
    end
    cycles(4);
  endtask

  task automatic set_budget(logic [CTX_W-1:0] ctx, logic [31:0] bytes);
    @(posedge clk);
    budget_valid <= 1'b1;
    budget_ctx   <= ctx;
    budget_bytes <= bytes;
    @(posedge clk);
    budget_valid <= 1'b0;
  endtask

  task automatic budgets_open();
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) set_budget(CTX_W'(c), 32'hffff_ffff);
  endtask

  task automatic read(int unsigned client, logic [CTX_W-1:0] ctx, logic [GEN_W-1:0] gen,
                      logic [63:0] addr, int unsigned len);
    rd_queue[client].push_back(make_read(ctx, gen, addr, len));
  endtask

  task automatic write(int unsigned client, logic [CTX_W-1:0] ctx, logic [GEN_W-1:0] gen,
                       logic [63:0] addr, int unsigned len);
    wr_queue[client].push_back(make_write(ctx, gen, addr, len));
  endtask

  function automatic int unsigned random_len();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(1, 16);
      1: return $urandom_range(1, 96);
      2: return $urandom_range(1, 700);
      default: return $urandom_range(1, 4096);
    endcase
  endfunction

  function automatic int unsigned fail_count(logic [CTX_W-1:0] ctx, logic [GEN_W-1:0] gen,
                                             hbv_status_e status);
    int unsigned n = 0;
    foreach (fails[i])
    if (fails[i].ctx == ctx && fails[i].gen == gen && fails[i].status == status) n++;
    return n;
  endfunction

  // TESTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic report(string name, int unsigned errors_before);
    if (errors == errors_before && u_mem.errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic test_aligned_reads();
    int unsigned e = errors;
    for (int unsigned i = 0; i < 60; i++) begin
      read($urandom_range(NC - 1), CTX_W'($urandom), GEN_W'($urandom),
           64'h1_0000 + 64'(16 * $urandom_range(4000)), 16 * $urandom_range(1, 32));
    end
    settle("aligned reads");
    report("aligned reads", e);
  endtask

  task automatic test_unaligned_reads();
    int unsigned e = errors;
    consume_pct = 30;
    for (int unsigned i = 0; i < 300; i++) begin
      read($urandom_range(NC - 1), CTX_W'($urandom), GEN_W'($urandom),
           64'h2_0000 + 64'($urandom_range(40000)), random_len());
    end
    settle("unaligned reads");
    consume_pct = 60;
    report("unaligned reads and credits", e);
  endtask

  task automatic test_page_split();
    int unsigned e = errors;
    for (int unsigned o = 0; o < 32; o++) begin
      read(o % NC, CTX_W'(o), 4'd1, 64'h3_0fe0 + 64'(o), 64 + o);
      read(o % NC, CTX_W'(o), 4'd2, 64'h3_4000 - 64'(o) - 1, 1 + 2 * o);
      write(o % 2, CTX_W'(o), 4'd3, 64'h40_0fe0 + 64'(o * 8192 + o), 48 + o);
    end
    read(1, 4'd7, 4'd1, 64'h3_c008, 4096);
    settle("page split");
    report("4 KiB split", e);
  endtask

  // A 96-byte result write across a 4 KiB boundary goes out as two bursts, and its one response
  // must wait for the B response of each. An error on either part fails the job once.
  bit          split_watch = 1'b0;
  int unsigned split_b = 0;
  int unsigned split_rsp = 0;

  always @(posedge clk) begin
    if (split_watch && bvalid && bready && (bid == AXI_ID_W'(CLIENT_PARSE))) split_b++;
    if (split_watch && wr_rsp_valid[CLIENT_PARSE]) begin
      split_rsp++;
      if (split_b != 2) error($sformatf("result response after %0d of 2 B responses", split_b));
    end
  end

  task automatic test_result_split();
    int unsigned e = errors;
    int unsigned offsets[7] = '{1, 8, 16, 40, 48, 80, 95};
    fails.delete();
    u_mem.b_valid_pct = 10;
    u_mem.store.windows.push_back('{lo: 64'h61_0ff0, hi: 64'h61_1000, resp: AXI_RESP_SLVERR});
    u_mem.store.windows.push_back('{lo: 64'h63_1000, hi: 64'h63_1010, resp: AXI_RESP_DECERR});
    for (int unsigned i = 0; i < 9; i++) begin
      int unsigned aw_before;
      logic [63:0] addr;
      case (i)
        7: addr = 64'h61_1000 - 64'd40;  // error on the last beat of the first part
        8: addr = 64'h63_1000 - 64'd40;  // error on the first beat of the second part
        default: addr = 64'h60_1000 + 64'(i * 8192) - 64'(offsets[i]);
      endcase
      aw_before = u_mem.aw_count;
      split_b = 0;
      split_rsp = 0;
      split_watch = 1'b1;
      write(CLIENT_PARSE, 4'd11, GEN_W'(i), addr, 96);
      settle("result split");
      split_watch = 1'b0;
      if (u_mem.aw_count - aw_before != 2)
        error($sformatf("write at %h in %0d bursts", addr, u_mem.aw_count - aw_before));
      if (split_rsp != 1) error($sformatf("write at %h gave %0d responses", addr, split_rsp));
    end
    if (fail_count(4'd11, 4'd7, ST_BUS_ERROR) != 1) error("error on the first part not charged once");
    if (fail_count(4'd11, 4'd8, ST_BUS_ERROR) != 1) error("error on the second part not charged once");
    if (fails.size() != 2) error($sformatf("%0d failures, expected 2", fails.size()));
    u_mem.store.windows.delete();
    u_mem.b_valid_pct = 70;
    report("96-byte result write across 4 KiB", e);
  endtask

  task automatic test_writes();
    int unsigned e = errors;
    beat_valid_pct = 50;
    for (int unsigned i = 0; i < 120; i++) begin
      write($urandom_range(NC - 1), CTX_W'($urandom), GEN_W'($urandom),
            64'h50_0000 + 64'(i * 16384) + 64'($urandom_range(4200)), random_len());
    end
    settle("writes");
    beat_valid_pct = 80;
    report("unaligned writes", e);
  endtask

  task automatic test_outstanding();
    int unsigned e = errors;
    u_mem.max_reads_out  = 0;
    u_mem.max_writes_out = 0;
    u_mem.r_valid_pct    = 3;
    u_mem.b_valid_pct    = 3;
    u_mem.ar_ready_pct   = 100;
    u_mem.aw_ready_pct   = 100;
    u_mem.w_ready_pct    = 100;
    consume_pct          = 100;
    for (int unsigned i = 0; i < 40; i++) begin
      read(i % NC, CTX_W'(i), 4'd0, 64'h7_0000 + 64'(64 * i), 16);
      write(i % NC, CTX_W'(i), 4'd0, 64'h7_8000 + 64'(64 * i), 16);
    end
    settle("outstanding");
    if (u_mem.max_reads_out != AXI_MAX_READS)
      error($sformatf("at most %0d reads outstanding", u_mem.max_reads_out));
    if (u_mem.max_writes_out != AXI_MAX_WRITES)
      error($sformatf("at most %0d writes outstanding", u_mem.max_writes_out));
    u_mem.r_valid_pct  = 70;
    u_mem.b_valid_pct  = 70;
    u_mem.ar_ready_pct = 70;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct  = 70;
    consume_pct        = 60;
    report("8 reads and 4 writes outstanding", e);
  endtask

  // With every ready high and a beat on offer each cycle, the W channel must carry one beat per
  // cycle. A burst boundary may cost a cycle, so 256 beats get 256 + 16 cycles.
  task automatic test_write_rate();
    int unsigned e = errors;
    int unsigned beats = 0;
    int unsigned first = 0;
    int unsigned span = 0;
    int unsigned n = 0;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.b_valid_pct  = 100;
    beat_valid_pct     = 100;
    write(CLIENT_PARSE, 4'd2, 4'd4, 64'h8_0000, 4096);
    while (beats < 256 && n < 5000) begin
      @(posedge clk);
      n++;
      if (wvalid && wready) begin
        if (beats == 0) first = n;
        beats++;
        span = n - first + 1;
      end
    end
    $display("write rate: %0d beats in %0d cycles", beats, span);
    settle("write rate");
    if (beats != 256 || span > 272)
      error($sformatf("%0d write beats in %0d cycles, expected 256 in at most 272", beats, span));
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct  = 70;
    u_mem.b_valid_pct  = 70;
    beat_valid_pct     = 80;
    report("write data at one beat per cycle", e);
  endtask

  task automatic test_errors();
    int unsigned e = errors;
    fails.delete();
    u_mem.store.windows.push_back('{lo: 64'h9_0100, hi: 64'h9_0110, resp: AXI_RESP_SLVERR});
    u_mem.store.windows.push_back('{lo: 64'h9_1200, hi: 64'h9_1210, resp: AXI_RESP_DECERR});
    u_mem.store.windows.push_back('{lo: 64'h9_5000, hi: 64'h9_5010, resp: AXI_RESP_DECERR});
    u_mem.store.windows.push_back('{lo: 64'h9_6030, hi: 64'h9_6040, resp: AXI_RESP_DECERR});
    u_mem.store.windows.push_back('{lo: 64'h9_6070, hi: 64'h9_6080, resp: AXI_RESP_DECERR});
    u_mem.store.windows.push_back('{lo: 64'h9_70f0, hi: 64'h9_7100, resp: AXI_RESP_SLVERR});
    read(CLIENT_PARSE, 4'd1, 4'd5, 64'h9_0003, 600);  // error at beat 16
    read(CLIENT_XMD, 4'd2, 4'd6, 64'h9_1100, 512);  // error in the second burst
    read(CLIENT_PARSE, 4'd3, 4'd7, 64'h9_2000, 256);  // clean
    read(CLIENT_RING, 4'd4, 4'd8, 64'h9_00c0, 64);  // ring: error beats, no charge
    read(CLIENT_RING, 4'd4, 4'd8, 64'h9_0100, 64);
    read(CLIENT_PARSE, 4'd8, 4'd12, 64'h9_6000, 128);  // one burst, errors on beats 3 and 7
    read(CLIENT_XMD, 4'd10, 4'd13, 64'h9_7080, 128);  // one burst, error on its last beat
    write(CLIENT_PARSE, 4'd5, 4'd9, 64'h9_4ff8, 40);
    write(CLIENT_RING, 4'd6, 4'd10, 64'h9_0100, 16);
    write(CLIENT_PARSE, 4'd7, 4'd11, 64'h9_3000, 64);
    settle("errors");
    if (fail_count(4'd1, 4'd5, ST_BUS_ERROR) != 1) error("read SLVERR not charged once");
    if (fail_count(4'd2, 4'd6, ST_BUS_ERROR) != 1) error("read DECERR not charged once");
    if (fail_count(4'd5, 4'd9, ST_BUS_ERROR) != 1) error("write DECERR not charged once");
    if (fail_count(4'd8, 4'd12, ST_BUS_ERROR) != 1) error("read DECERR in mid-burst not charged once");
    if (fail_count(4'd10, 4'd13, ST_BUS_ERROR) != 1) error("read SLVERR on a last beat not charged once");
    if (fails.size() != 5) error($sformatf("%0d failures, expected 5", fails.size()));
    u_mem.store.windows.delete();
    report("error charging", e);
  endtask

  task automatic test_budget();
    int unsigned e = errors;
    int unsigned ar_before;
    fails.delete();
    set_budget(4'd9, 32'd1000);
    read(CLIENT_PARSE, 4'd9, 4'd3, 64'ha_0000, 600);
    settle("budget");
    read(CLIENT_XMD, 4'd9, 4'd3, 64'ha_1000, 300);
    settle("budget");
    ar_before = u_mem.ar_count;
    rd_queue[CLIENT_XMD].push_back(make_read(4'd9, 4'd3, 64'ha_2000, 101));
    rd_queue[CLIENT_XMD][0].over_budget = 1'b1;
    settle("budget");
    if (u_mem.ar_count != ar_before) error("read beyond the budget was issued");
    read(CLIENT_PARSE, 4'd9, 4'd3, 64'ha_3000, 100);
    rd_queue[CLIENT_RING].push_back(make_read(4'd9, 4'd3, 64'ha_4000, 64));
    settle("budget");
    if (fail_count(4'd9, 4'd3, ST_BAD_LENGTH) != 1) error("budget overrun not charged once");
    if (fails.size() != 1) error($sformatf("%0d failures, expected 1", fails.size()));
    budgets_open();
    report("byte budgets", e);
  endtask

  // The largest batch job: 127 records read five times, their keys and signatures three times
  // and their 4 KiB messages once, 613,664 bytes in all. The budget must carry every byte of it
  // and refuse the next one.
  task automatic test_batch_budget();
    int unsigned e = errors;
    int unsigned ar_before;
    int unsigned total = 0;
    logic [63:0] records = 64'h100_0000;
    fails.delete();
    set_budget(4'd11, 32'd613_664);
    for (int unsigned i = 0; i < 127; i++) begin
      for (int unsigned k = 0; k < 5; k++) read(CLIENT_PARSE, 4'd11, 4'd5, records + 64'(32 * i), 32);
      for (int unsigned k = 0; k < 3; k++) begin
        read(CLIENT_PARSE, 4'd11, 4'd5, records + 64'h1_0000 + 64'(96 * i), 96);
        read(CLIENT_PARSE, 4'd11, 4'd5, records + 64'h2_0000 + 64'(96 * i), 96);
      end
      read(CLIENT_XMD, 4'd11, 4'd5, records + 64'h10_0000 + 64'(4104 * i), 4096);
      total += 5 * 32 + 6 * 96 + 4096;
    end
    if (total != 613_664) error($sformatf("batch reads add up to %0d bytes", total));
    settle("batch budget");
    if (fails.size() != 0) error($sformatf("%0d failures within the batch budget", fails.size()));
    ar_before = u_mem.ar_count;
    rd_queue[CLIENT_PARSE].push_back(make_read(4'd11, 4'd5, records, 1));
    rd_queue[CLIENT_PARSE][0].over_budget = 1'b1;
    settle("batch budget");
    if (u_mem.ar_count != ar_before) error("read beyond the batch budget was issued");
    if (fail_count(4'd11, 4'd5, ST_BAD_LENGTH) != 1) error("batch budget overrun not charged once");
    budgets_open();
    report("batch budget", e);
  endtask

  // Takes the context's requests off the client queues, as the clients do on a flush.
  task automatic flush(logic [CTX_W-1:0] ctx);
    @(negedge clk);
    flush_valid = 1'b1;
    flush_ctx   = ctx;
    for (int unsigned c = 1; c < NC; c++) begin
      rd_t keep[$];
      foreach (rd_queue[c][i]) if (rd_queue[c][i].ctx != ctx) keep.push_back(rd_queue[c][i]);
      rd_queue[c] = keep;
      keep.delete();
      foreach (rd_flight[c][i]) if (rd_flight[c][i].ctx != ctx) keep.push_back(rd_flight[c][i]);
      rd_flight[c] = keep;
    end
    flushed_ctx[ctx] = 1'b1;
    @(negedge clk);
    flush_valid = 1'b0;
  endtask

  task automatic test_flush_stress();
    int unsigned e = errors;
    for (int unsigned round = 0; round < 150; round++) begin
      for (int unsigned i = 0; i < 16; i++) begin
        int unsigned offset;
        offset = $urandom_range(1, 15);
        // Short last beats after an inner start give the double beats that use the holding
        // register.
        read($urandom_range(NC - 1), CTX_W'($urandom_range(3)), GEN_W'(round),
             64'h20_0000 + 64'(16 * $urandom_range(4000) + offset), 16 * $urandom_range(0, 6
             ) + $urandom_range(1, 16 - offset));
      end
      for (int unsigned i = 0; i < 12; i++) begin
        cycles($urandom_range(2, 25));
        flush(CTX_W'($urandom_range(1, 3)));
      end
      settle("repeated flushes");
      flushed_ctx = '0;
    end
    consume_pct = 20;
    for (int unsigned c = 0; c < NC; c++) read(c, 4'd1, 4'd9, 64'h30_0001 + 64'(c * 8192), 4096);
    settle("credits after flushes");
    if (held_flushes == 0) error("no flush met a held beat");
    consume_pct = 60;
    report("repeated flushes keep every credit", e);
  endtask

  task automatic test_flush();
    int unsigned e = errors;
    int unsigned n = 0;
    u_mem.r_valid_pct = 8;
    for (int unsigned i = 0; i < 4; i++) begin
      read(CLIENT_PARSE, 4'd3, 4'd1, 64'hb_0000 + 64'(i * 4096 + 5), 2000);
      read(CLIENT_XMD, 4'd3, 4'd1, 64'hc_0000 + 64'(i * 4096 + 9), 1500);
      read(CLIENT_PARSE, 4'd4, 4'd1, 64'hd_0000 + 64'(i * 4096 + 3), 700);
      read(CLIENT_XMD, 4'd4, 4'd1, 64'he_0000 + 64'(i * 4096), 900);
    end
    while (rd_flight[CLIENT_PARSE].size() == 0 || rd_flight[CLIENT_PARSE][0].seen < 5) begin
      @(posedge clk);
    end
    if (u_mem.reads_out == 0) error("no burst outstanding at the flush");
    flush(4'd3);
    @(posedge clk);
    if (idle[3]) error("context idle with bursts outstanding");
    while (!idle[3]) begin
      @(posedge clk);
      n++;
      if (n == 100000) begin
        error("flushed context never idle");
        break;
      end
    end
    settle("flush");
    flushed_ctx[3]    = 1'b0;
    u_mem.r_valid_pct = 70;
    consume_pct       = 20;
    for (int unsigned c = 0; c < NC; c++) read(c, 4'd3, 4'd2, 64'hf_0000 + 64'(c * 8192 + 1), 4096);
    settle("after flush");
    consume_pct = 60;
    report("flush with bursts outstanding", e);
  endtask

  task automatic test_drain();
    int unsigned e = errors;
    int unsigned ar_before;
    drain <= 1'b1;
    @(posedge clk);
    ar_before = u_mem.ar_count;
    read(CLIENT_PARSE, 4'd1, 4'd1, 64'h11_0000, 64);
    cycles(200);
    if (u_mem.ar_count != ar_before) error("burst issued while draining");
    if (!bus_idle) error("bus not idle while draining");
    drain <= 1'b0;
    settle("drain");
    report("drain", e);
  endtask

  // BUS_IDLE is compared with the port every cycle of the watch. A burst counts from the cycle
  // its address is presented until its last R beat or its B response.
  bit          bus_watch = 1'b0;
  bit          bus_mismatch = 1'b0;  // only the first mismatch of a watch is reported
  int unsigned bursts_open = 0;
  logic        port_idle_q = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bus_watch && !bus_mismatch && (bus_idle != port_idle_q)) begin
        bus_mismatch = 1'b1;
        error($sformatf("BUS_IDLE %0b, expected %0b from the port", bus_idle, port_idle_q));
      end
      port_idle_q <= (bursts_open == 0) && !arvalid && !awvalid;
      bursts_open <= bursts_open + 32'(arvalid && arready) + 32'(awvalid && awready) -
          32'(rvalid && rready && rlast) - 32'(bvalid && bready);
    end
  end

  // A write and a read taken under DRAIN wait inside the master, off the bus, so the bus stays
  // idle. Once DRAIN clears, each burst holds BUS_IDLE low until its response.
  task automatic test_drain_taken();
    int unsigned e = errors;
    int unsigned ar_before;
    int unsigned aw_before;
    int unsigned busy = 0;
    int unsigned n = 0;
    bus_watch    = 1'b1;
    bus_mismatch = 1'b0;
    drain <= 1'b1;
    @(posedge clk);
    ar_before = u_mem.ar_count;
    aw_before = u_mem.aw_count;
    write(CLIENT_RING, 4'd2, 4'd3, 64'h12_0040, 64);
    read(CLIENT_PARSE, 4'd5, 4'd3, 64'h12_1008, 100);
    while (wr_queue[CLIENT_RING].size() != 0 || rd_queue[CLIENT_PARSE].size() != 0) begin
      @(posedge clk);
      n++;
      if (n == 50) begin
        error("requests not taken under DRAIN within 50 cycles");
        break;
      end
    end
    for (int unsigned i = 0; i < 300; i++) begin
      @(posedge clk);
      if (arvalid || awvalid || wvalid) begin
        error("burst on the bus while draining");
        break;
      end
      if (!bus_idle) begin
        error("BUS_IDLE clear under DRAIN with a write and a read taken and not issued");
        break;
      end
    end
    if (u_mem.ar_count != ar_before || u_mem.aw_count != aw_before)
      error("burst issued while draining");
    drain <= 1'b0;
    n = 0;
    while (!quiet()) begin
      @(posedge clk);
      n++;
      if (!bus_idle) busy++;
      if (n == 2000) begin
        error("bursts not done within 2,000 cycles of DRAIN clearing");
        break;
      end
    end
    if (u_mem.ar_count == ar_before || u_mem.aw_count == aw_before) error("no burst after DRAIN");
    if (busy == 0) error("BUS_IDLE never cleared for the bursts after DRAIN");
    settle("drain with requests taken");
    bus_watch = 1'b0;
    report("requests taken under DRAIN leave the bus idle", e);
  endtask

  initial begin
    drain         = 1'b0;
    rd_req_valid  = '0;
    rd_credit     = '0;
    wr_req_valid  = '0;
    wr_beat_valid = '0;
    budget_valid  = 1'b0;
    budget_ctx    = '0;
    budget_bytes  = '0;
    flush_valid   = 1'b0;
    flush_ctx     = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      held[c]    = 0;
      rd_req[c]  = '0;
      wr_req[c]  = '0;
      wr_beat[c] = '0;
    end
    cycles(3);
    if (rready || bready || awvalid || arvalid || wvalid) error("handshake active in reset");
    rst_n = 1'b1;
    cycles(2);
    budgets_open();

    test_aligned_reads();
    test_unaligned_reads();
    test_page_split();
    test_result_split();
    test_writes();
    test_outstanding();
    test_write_rate();
    test_errors();
    test_budget();
    test_batch_budget();
    test_flush();
    test_flush_stress();
    test_drain();
    test_drain_taken();

    if (u_mem.errors != 0) $display("memory model reported %0d errors", u_mem.errors);
    if ((errors != 0 || u_mem.errors != 0) && failed == 0) failed = 1;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dma unit tests failed");
    $finish;
  end

  // WATCHDOG
  // The whole run ends at about 310,000 time units, so a hang stops at three times that.
  initial begin
    #1_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule

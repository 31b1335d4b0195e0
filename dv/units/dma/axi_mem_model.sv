// AXI4 memory model with random ready, reordering across IDs and injected error responses.
package axi_mem_pkg;

  typedef struct {
    logic [63:0] lo;
    logic [63:0] hi;
    logic [1:0]  resp;
  } window_t;

  // Byte store with a hashed background pattern. A class keeps the accessors out of line,
  // which keeps the simulator build small.
  class axi_mem_store;
    logic [7:0] mem[logic [63:0]];
    window_t    windows[$];

    function logic [7:0] peek(logic [63:0] addr);
      logic [63:0] h;
      if (mem.exists(addr)) return mem[addr];
      h = addr * 64'h9e3779b97f4a7c15;
      return h[63:56] ^ h[31:24];
    endfunction

    function void poke(logic [63:0] addr, logic [7:0] value);
      mem[addr] = value;
    endfunction

    function logic [127:0] peek_beat(logic [63:0] addr);
      logic [127:0] d;
      for (int unsigned i = 0; i < 16; i++) d[8*i+:8] = peek(addr + 64'(i));
      return d;
    endfunction

    function void poke_beat(logic [63:0] addr, logic [127:0] data, logic [15:0] strb);
      for (int unsigned i = 0; i < 16; i++) if (strb[i]) poke(addr + 64'(i), data[8*i+:8]);
    endfunction

    function logic [1:0] resp_of(logic [63:0] beat_addr, int unsigned beat_bytes);
      foreach (windows[i]) begin
        if (beat_addr + 64'(beat_bytes) > windows[i].lo && beat_addr < windows[i].hi) begin
          return windows[i].resp;
        end
      end
      return 2'b00;
    endfunction
  endclass

endpackage

module axi_mem_model #(
    parameter int unsigned IdW   = 4,
    parameter int unsigned AddrW = 64,
    parameter int unsigned DataW = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  IdW-1:0] awid,
    input  logic [AddrW-1:0] awaddr,
    input  logic [      7:0] awlen,
    input  logic [      2:0] awsize,
    input  logic [      1:0] awburst,
    input  logic             awvalid,
    output logic             awready,

    input  logic [  DataW-1:0] wdata,
    input  logic [DataW/8-1:0] wstrb,
    input  logic               wlast,
    input  logic               wvalid,
    output logic               wready,

    output logic [IdW-1:0] bid,
    output logic [    1:0] bresp,
    output logic           bvalid,
    input  logic           bready,

    input  logic [  IdW-1:0] arid,
    input  logic [AddrW-1:0] araddr,
    input  logic [      7:0] arlen,
    input  logic [      2:0] arsize,
    input  logic [      1:0] arburst,
    input  logic             arvalid,
    output logic             arready,

    output logic [  IdW-1:0] rid,
    output logic [DataW-1:0] rdata,
    output logic [      1:0] rresp,
    output logic             rlast,
    output logic             rvalid,
    input  logic             rready
);

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned NumIds = 1 << IdW;

  typedef struct {
    logic [AddrW-1:0] addr;
    int unsigned      beats;
    int unsigned      sent;
    logic [IdW-1:0]   id;
  } burst_t;

  // SETTINGS
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_valid_pct = 70;
  int unsigned b_valid_pct = 70;

  // STATISTICS
  int unsigned errors = 0;
  int unsigned reads_out = 0;
  int unsigned writes_out = 0;
  int unsigned max_reads_out = 0;
  int unsigned max_writes_out = 0;
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  logic [AddrW-1:0] ar_log[$];

  // STORAGE
  axi_mem_pkg::axi_mem_store store = new();

  function automatic logic [7:0] peek(logic [AddrW-1:0] addr);
    return store.peek(64'(addr));
  endfunction

  function automatic void poke(logic [AddrW-1:0] addr, logic [7:0] value);
    store.poke(64'(addr), value);
  endfunction

  function automatic logic [1:0] resp_of(logic [AddrW-1:0] beat_addr);
    return store.resp_of(64'(beat_addr), BeatBytes);
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("%0t memory model: %s", $time, what);
  endfunction

  // CHANNEL STATE
  burst_t                       rq                    [NumIds] [$];
  burst_t                       awq                   [     $];
  int unsigned                  w_beat = 0;
  logic        [           1:0] w_resp = 2'b00;
  logic        [       IdW-1:0] bq                    [NumIds] [$];
  logic        [           1:0] bq_resp               [NumIds] [$];
  logic        [IdW+AddrW+10:0] ar_hold;
  logic        [IdW+AddrW+10:0] aw_hold;
  logic                         ar_was_stalled = 1'b0;
  logic                         aw_was_stalled = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Address channels
      if (ar_was_stalled && (!arvalid || ({arid, araddr, arlen, arsize} != ar_hold))) begin
        fail("AR changed while stalled");
      end
      ar_was_stalled = arvalid && !arready;
      ar_hold        = {arid, araddr, arlen, arsize};
      if (aw_was_stalled && (!awvalid || ({awid, awaddr, awlen, awsize} != aw_hold))) begin
        fail("AW changed while stalled");
      end
      aw_was_stalled = awvalid && !awready;
      aw_hold        = {awid, awaddr, awlen, awsize};

      if (arvalid && arready) begin
        burst_t b;
        b.addr  = araddr;
        b.beats = int'(arlen) + 1;
        b.sent  = 0;
        b.id    = arid;
        if (arsize != 3'd4 || arburst != 2'b01 || araddr[3:0] != 0) fail("bad AR form");
        if ((araddr & 64'hfff) + 64'(b.beats * BeatBytes) > 64'h1000) fail("AR crosses 4 KiB");
        rq[arid].push_back(b);
        ar_log.push_back(araddr);
        ar_count++;
        reads_out++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
        if (reads_out > 8) fail("more than 8 reads outstanding");
      end
      if (awvalid && awready) begin
        burst_t b;
        b.addr  = awaddr;
        b.beats = int'(awlen) + 1;
        b.sent  = 0;
        b.id    = awid;
        if (awsize != 3'd4 || awburst != 2'b01 || awaddr[3:0] != 0) fail("bad AW form");
        if ((awaddr & 64'hfff) + 64'(b.beats * BeatBytes) > 64'h1000) fail("AW crosses 4 KiB");
        awq.push_back(b);
        aw_count++;
        writes_out++;
        if (writes_out > max_writes_out) max_writes_out = writes_out;
        if (writes_out > 4) fail("more than 4 writes outstanding");
      end

      // Write data, applied in address order once its burst is known
      if (wvalid && wready) begin
        if (awq.size() == 0) begin
          fail("W beat ahead of its AW is not modeled");
        end else begin
          logic [AddrW-1:0] a;
          logic [1:0] r;
          a = awq[0].addr + AddrW'(w_beat * BeatBytes);
          r = resp_of(a);
          if (r != 2'b00) begin
            if (w_resp == 2'b00) w_resp = r;
          end else begin
            store.poke_beat(64'(a), 128'(wdata), 16'(wstrb));
          end
          w_beat++;
          if (wlast != (w_beat == awq[0].beats)) fail("WLAST misplaced");
          if (w_beat == awq[0].beats) begin
            bq[awq[0].id].push_back(awq[0].id);
            bq_resp[awq[0].id].push_back(w_resp);
            void'(awq.pop_front());
            w_beat = 0;
            w_resp = 2'b00;
          end
        end
      end

      // Read data, interleaved across IDs in random order
      if (rvalid && !rready) fail("RREADY low while RVALID");
      if (!rvalid || rready) begin
        int unsigned ready_ids[$];
        ready_ids.delete();
        rvalid <= 1'b0;
        for (int unsigned i = 0; i < NumIds; i++) if (rq[i].size() != 0) ready_ids.push_back(i);
        if (ready_ids.size() != 0 && chance(r_valid_pct)) begin
          int unsigned pick;
          logic [AddrW-1:0] a;
          logic [DataW-1:0] d;
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
          a = rq[pick][0].addr + AddrW'(rq[pick][0].sent * BeatBytes);
          d = DataW'(store.peek_beat(64'(a)));
          rvalid <= 1'b1;
          rid    <= IdW'(pick);
          rdata  <= d;
          rresp  <= resp_of(a);
          rq[pick][0].sent++;
          rlast <= rq[pick][0].sent == rq[pick][0].beats;
          if (rq[pick][0].sent == rq[pick][0].beats) begin
            void'(rq[pick].pop_front());
            reads_out--;
          end
        end
      end

      // Write responses, reordered across IDs
      if (bvalid && !bready) fail("BREADY low while BVALID");
      if (!bvalid || bready) begin
        int unsigned ready_ids[$];
        ready_ids.delete();
        bvalid <= 1'b0;
        for (int unsigned i = 0; i < NumIds; i++) if (bq[i].size() != 0) ready_ids.push_back(i);
        if (ready_ids.size() != 0 && chance(b_valid_pct)) begin
          int unsigned pick;
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
          bvalid <= 1'b1;
          bid    <= bq[pick].pop_front();
          bresp  <= bq_resp[pick].pop_front();
          writes_out--;
        end
      end

      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct) && (awq.size() != 0 || (awvalid && awready));
    end
  end

endmodule

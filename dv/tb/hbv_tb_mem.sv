module hbv_tb_mem
  import hbv_tb_pkg::*;
#(
    parameter int unsigned MaxReads  = 8,
    parameter int unsigned MaxWrites = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int unsigned beats;
    int unsigned done;
    logic [1:0]  resp;
    longint      aw_cycle;
  } burst_t;

  burst_t write_bursts[$];  // address taken, data pending
  burst_t write_responses[$];  // data taken, response pending
  burst_t read_bursts[$];
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned stall_left;
  int r_current;  // burst whose beats are being returned
  int b_current;
  bit trace = 0;

  // READY PATTERN
  // One draw per cycle drives every channel, so a burst of stalls blocks the whole port.
  function automatic bit take_cycle();
    case (ready_mode)
      READY_ALWAYS: return 1;
      READY_RANDOM: return $urandom_range(1, 0) == 1;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          return 0;
        end
        if ($urandom_range(31, 0) == 0) stall_left = $urandom_range(40, 4);
        return 1;
      end
    endcase
  endfunction

  // Oldest burst of a randomly chosen ID, so responses never pass each other within one ID. A
  // held burst, or a stalled read burst, also holds the later bursts of its ID.
  function automatic int pick(ref burst_t queue[$], input bit reads);
    int candidates[$];
    bit seen[16];
    foreach (queue[i]) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1;
        if (reads && beat_stalled(beat_address(queue[i].addr, queue[i].done))) stall_held = 1;
        else if (reads ? !read_held(queue[i].addr, queue[i].beats)
                 : !write_held(queue[i].addr, queue[i].beats)) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) return -1;
    if (ready_mode == READY_ALWAYS) return candidates[0];
    return candidates[$urandom_range(unsigned'(candidates.size()-1), 0)];
  endfunction

  function automatic logic [63:0] beat_address(logic [63:0] start, int unsigned beat);
    return (start & ~64'hF) + 64'(beat) * 64'(BEAT_BYTES);
  endfunction

  function automatic logic [127:0] read_beat(logic [63:0] addr);
    logic [127:0] data;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) data[8*i+:8] = mem_peek(addr + 64'(i));
    return data;
  endfunction

  function automatic bit crosses_4k(logic [63:0] addr, logic [7:0] len);
    return ((addr & 64'hFF0) + (64'(len) + 64'd1) * 64'(BEAT_BYTES)) > 64'd4096;
  endfunction

  // CHANNELS
  // The queues are updated in order within one edge, so blocking assignments are intended here
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      write_bursts.delete();
      write_responses.delete();
      read_bursts.delete();
      reads_outstanding = 0;
      writes_outstanding = 0;
      stall_left = 0;
      r_current = -1;
      b_current = -1;
      read_hold = 0;
      write_hold = 0;
      stall_armed = 0;
      stall_until = -1;
    end else begin
      bit go;
      go = take_cycle();

      // write address
      if (awvalid && awready) begin
        burst_t b;
        b.id = awid;
        b.addr = awaddr;
        b.beats = 32'(awlen) + 1;
        b.done = 0;
        b.resp = RESP_OKAY;
        b.aw_cycle = cycle;
        for (int unsigned i = 0; i < b.beats * BEAT_BYTES; i++) begin
          aw_cycle_of[beat_address(awaddr, 0)+64'(i)]  = b.aw_cycle;
          ack_cycle_of[beat_address(awaddr, 0)+64'(i)] = -1;
        end
        write_bursts.push_back(b);
        writes_outstanding++;
        burst_events.push_back('{addr: awaddr, cycle: cycle, is_write: 1});
        if (trace) $display("[%0d] AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
        if (writes_outstanding > MaxWrites) begin
          $error("more than %0d write bursts outstanding", MaxWrites);
        end
        if (crosses_4k(awaddr, awlen)) $error("write burst at %h crosses 4 KiB", awaddr);
      end

      // write data
      if (wvalid && wready) begin
        if (write_bursts.size() == 0) begin
          $error("write data without an address");
        end else begin
          logic [63:0] addr;
          logic [ 1:0] resp;
          addr = beat_address(write_bursts[0].addr, write_bursts[0].done);
          resp = beat_resp(addr, 1);
          if (resp != RESP_OKAY) write_bursts[0].resp = resp;
          else begin
            for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
              if (wstrb[i]) mem_poke(addr + 64'(i), wdata[8*i+:8]);
            end
            if (watch_lo.size() > 0 && write_watched(addr)) begin
              watched_beats.push_back('{addr: addr, data: wdata, strobes: wstrb, cycle: cycle});
            end
          end
          write_bursts[0].done++;
          if (wlast != (write_bursts[0].done == write_bursts[0].beats)) begin
            $error("wlast %0b on beat %0d of %0d at %h", wlast, write_bursts[0].done,
                   write_bursts[0].beats, write_bursts[0].addr);
          end
          if (write_bursts[0].done == write_bursts[0].beats) begin
            write_responses.push_back(write_bursts.pop_front());
          end
        end
      end

      // write response
      if (bvalid && bready) begin
        burst_t b;
        b = write_responses[b_current];
        write_responses.delete(b_current);
        for (int unsigned i = 0; i < b.beats * BEAT_BYTES; i++) begin
          ack_cycle_of[beat_address(b.addr, 0)+64'(i)] = cycle;
        end
        write_log.push_back('{addr: b.addr, bytes: b.beats * BEAT_BYTES, resp: b.resp,
                            aw_cycle: b.aw_cycle, b_cycle: cycle});
        writes_outstanding--;
        if (trace) $display("[%0d] B id %0d addr %h resp %0d", cycle, b.id, b.addr, b.resp);
        bvalid <= 1'b0;
        b_current = -1;
      end
      if (b_current < 0 && go) begin
        b_current = pick(write_responses, 0);
        if (b_current >= 0) begin
          bvalid <= 1'b1;
          bid <= write_responses[b_current].id;
          bresp <= write_responses[b_current].resp;
        end
      end

      // read address
      if (arvalid && arready) begin
        burst_t b;
        b.id = arid;
        b.addr = araddr;
        b.beats = 32'(arlen) + 1;
        b.done = 0;
        b.resp = RESP_OKAY;
        b.aw_cycle = cycle;
        read_bursts.push_back(b);
        reads_outstanding++;
        if (read_held(araddr, b.beats) && read_hold_ar < 0) read_hold_ar = cycle;
        for (int unsigned k = 0; k < b.beats; k++) begin
          if (stall_beat != 0 && beat_address(araddr, k) == stall_beat + 64'(BEAT_BYTES)) begin
            stall_asked = 1;
          end
        end
        burst_events.push_back('{addr: araddr, cycle: cycle, is_write: 0});
        if (trace) $display("[%0d] AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
        if (reads_outstanding > MaxReads) $error("more than %0d read bursts outstanding", MaxReads);
        if (crosses_4k(araddr, arlen)) $error("read burst at %h crosses 4 KiB", araddr);
      end

      // read data, one burst at a time
      if (rvalid && rready) begin
        logic [63:0] beat;
        beat = beat_address(read_bursts[r_current].addr, read_bursts[r_current].done);
        if (!read_cycle_of.exists(beat)) read_cycle_of[beat] = cycle;
        stall_taken(beat);
        rvalid <= 1'b0;
        read_bursts[r_current].done++;
        if (read_bursts[r_current].done == read_bursts[r_current].beats) begin
          read_bursts.delete(r_current);
          reads_outstanding--;
          r_current = -1;
        end
      end
      if ((!rvalid || rready) && go) begin
        if (r_current < 0) r_current = pick(read_bursts, 1);
        if (r_current >= 0) begin
          logic [63:0] addr;
          addr = beat_address(read_bursts[r_current].addr, read_bursts[r_current].done);
          if (beat_stalled(addr)) begin
            stall_held = 1;
          end else begin
            rvalid <= 1'b1;
            rid <= read_bursts[r_current].id;
            rdata <= read_beat(addr);
            rresp <= beat_resp(addr, 0);
            rlast <= read_bursts[r_current].done + 1 == read_bursts[r_current].beats;
          end
        end
      end

      // ready for the next cycle
      awready <= go;
      arready <= go;
      wready  <= go && write_bursts.size() > 0;
    end
  end

  /* verilator lint_on BLKSEQ */

  // MASTER PORT RULES
  property stable_while_waiting(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_while_waiting(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}))
  else $error("AW changed while waiting");
  assert property (stable_while_waiting(arvalid, arready, {arid, araddr, arlen, arsize, arburst}))
  else $error("AR changed while waiting");
  assert property (stable_while_waiting(wvalid, wready, {wdata, wstrb, wlast}))
  else $error("W changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> awsize == 3'd4 && awburst == 2'b01)
  else $error("write burst is not INCR of 16-byte beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> arsize == 3'd4 && arburst == 2'b01)
  else $error("read burst is not INCR of 16-byte beats");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_outstanding > 0 |-> rready)
  else $error("rready low with a read outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_outstanding > 0 |-> bready)
  else $error("bready low with a write outstanding");

endmodule

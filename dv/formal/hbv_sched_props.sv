// Operand and progress checks of the scheduler hbv_sched at its ports.
module hbv_sched_props
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx       = 16,
    parameter int unsigned NumRegs      = NUM_REGS,  // registers the stimulus uses
    parameter bit          WriteThrough = 1'b1,
    parameter int unsigned AgeLimit     = 8,
    parameter int unsigned HoldLimit    = 16,
    parameter int unsigned MulLat       = MUL_LAT,
    parameter int unsigned LinLat       = LIN_LAT,
    // A context that requests without a break is granted within this many cycles: the linear
    // lane's bound under multiply write-backs (architecture document, Scheduler), plus the cycle
    // in which readiness is computed ahead.
    parameter int unsigned IssueBound   = HoldLimit + 5 + MulLat - LinLat + 1 + AgeLimit +
        NumCtx * 4 + 2
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              mul_issue_valid_o,
    input hbv_mul_issue_t                    mul_issue_o,
    input logic                              lin_issue_valid_o,
    input hbv_lin_issue_t                    lin_issue_o,
    input logic                              leg_issue_valid_o,
    input logic                              leg_ready_i,
    input hbv_leg_issue_t                    leg_issue_o,
    input logic                              mul_wb_valid_i,
    input hbv_wb_t                           mul_wb_i,
    input logic                              lin_wb_valid_i,
    input hbv_wb_t                           lin_wb_i,
    input logic                              leg_rsp_valid_i,
    input hbv_leg_rsp_t                      leg_rsp_i,
    input logic [MAX_CONTEXTS*LB_SLOTS-1:0]  lb_valid_i,
    input logic [MAX_CONTEXTS-1:0]           flag_busy_o,
    input logic                              barrier_valid_o,
    input logic                              barrier_ready_i,
    input hbv_barrier_t                      barrier_o,
    input logic                              flush_valid_i,
    input logic [CTX_W-1:0]                  flush_ctx_i,
    input logic [MAX_CONTEXTS-1:0]           idle_o
);

  localparam int unsigned RegW = (NumRegs > 1) ? $clog2(NumRegs) : 1;
  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned WaitW = $clog2(IssueBound + 2);
  localparam int unsigned TimeW = 8;

  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic [REG_W-1:0] index;
    logic [1:0]       owed;  // older writes to it not yet landed
    logic [TimeW-1:0] since;  // start of its macro-operation
  } read_t;

  typedef struct packed {
    logic [TimeW-1:0] issued;
    logic             lin;
  } write_t;

  // READ TIMING
  // A read reaches the macros XPORT_RD_ADDR cycles after its issue, source b of a slot whose
  // sources share a read port one cycle later, and with write-through it meets a write of its
  // own cycle. A lane request then takes from the lane outputs the writes that land in the ORF_FWD
  // cycles after its read. The Legendre operand has no forward. Without write-through there is
  // no forward either, and a write must land before the read cycle.
  localparam int unsigned Forward = WriteThrough ? ORF_FWD : 0;
  localparam int unsigned LaneDue = XPORT_RD_ADDR + Forward;  // issue to the last landing
  localparam int unsigned LateDue = LaneDue + 1;
  localparam int unsigned LegDue = XPORT_RD_ADDR;
  // mul a, mul b, lin a, lin b, Legendre a, and b of a split mul and lin read
  localparam int unsigned Reads = 7;

  if (XPORT_RD_ADDR < 1) begin : g_read_check
    $error("the operand checks take a read at least one cycle after its issue");
  end

  function automatic int unsigned due(int unsigned k);
    case (k)
      4: return LegDue;
      5, 6: return LateDue;
      default: return LaneDue;
    endcase
  endfunction

  // IN-FLIGHT WRITES
  // Per context and register, the writes issued and not yet written back, with the issue cycle
  // and lane of each. At issue, each register source records the writes issued before its macro-operation
  // started that are still in flight, and these must have landed by its due cycle, the write-back
  // of that cycle itself counting only with write-through. The write-back ports carry a write in
  // the cycle it reaches the bank.
  //
  // Writes issued after the macro-operation started do not count here: its later slots may read a
  // register that its earlier slots write, because every source is read before any result lands,
  // and the next macro-operation of the context may issue on the other lane meanwhile. The ports
  // do not mark where a macro-operation starts, so a slot counts as a continuation when it is
  // MUL_FP2_HI or MUL_FP2_CROSS, or when it follows a slot of its own context on its own lane
  // within two cycles and writes the next word after that slot's destination. A separate
  // macro-operation of that shape which reads the result of the one before is not checked.
  logic [NumCtx-1:0][NumRegs-1:0][1:0]       pending_q;
  write_t [NumCtx-1:0][NumRegs-1:0][2:0]     writes_q;  // in flight, oldest first
  logic [NumCtx-1:0][NumRegs-1:0][TimeW-1:0] pending_time_q;
  logic [NumCtx-1:0][1:0][TimeW-1:0]         start_q;  // per lane, start of the current op
  logic [TimeW-1:0]                          now_q;
  logic [1:0]                                mul_prev_q;  // slot in the last two cycles
  hbv_mul_issue_t                            mul_prev_data_q;
  logic [1:0]                                lin_prev_q;
  hbv_lin_issue_t                            lin_prev_data_q;
  logic [NumCtx-1:0][7:0]                    legendre_q;
  read_t [Reads-1:0]                         read_now;
  read_t [LateDue:1][Reads-1:0]              read_q;  // entry d holds the reads issued d cycles ago

  function automatic logic [1:0] landing(logic [CTX_W-1:0] ctx, logic [REG_W-1:0] index,
                                         logic mul_valid, hbv_wb_t mul, logic lin_valid,
                                         hbv_wb_t lin);
    return 2'(mul_valid && mul.wr && mul.ctx == ctx && mul.dst == index) +
        2'(lin_valid && lin.wr && lin.ctx == ctx && lin.dst == index);
  endfunction

  function automatic read_t read_of(logic valid, logic [CTX_W-1:0] ctx, hbv_opnd_t opnd,
                                    logic [TimeW-1:0] since, logic [TimeW-1:0] now,
                                    logic [NumCtx-1:0][NumRegs-1:0][1:0] pending,
                                    logic [NumCtx-1:0][NumRegs-1:0][TimeW-1:0] pending_time,
                                    logic [1:0] landed);
    read_t result;
    result.valid = valid && opnd.space == SPACE_REG && 32'(ctx) < NumCtx &&
        32'(opnd.index[REG_W-1:0]) < NumRegs;
    result.ctx   = ctx;
    result.index = opnd.index[REG_W-1:0];
    result.owed  = '0;
    result.since = since;
    // the last write to it came before the macro-operation started
    if (result.valid && TimeW'(now - pending_time[ctx][result.index]) > TimeW'(now - since)) begin
      result.owed = pending[ctx][result.index] - landed;
    end
    return result;
  endfunction

  logic             mul_uses;
  logic             mul_conflict;
  logic             mul_continues;
  logic             lin_uses_a;
  logic             lin_uses_b;
  logic             lin_conflict;
  logic             lin_writes;
  logic [TimeW-1:0] mul_since;
  logic [TimeW-1:0] lin_since;
  read_t            mul_b;
  read_t            lin_b;

  always_comb begin
    mul_uses = hbv_mul_uses_ab(mul_issue_o.op);
    mul_conflict = mul_uses && hbv_src_conflict(mul_issue_o.src_a, mul_issue_o.src_b);
    mul_continues = mul_issue_o.op inside {MUL_FP2_HI, MUL_FP2_CROSS} ||
        (mul_prev_q != '0 && mul_prev_data_q.ctx == mul_issue_o.ctx && mul_prev_data_q.wr &&
         mul_issue_o.dst == mul_prev_data_q.dst + 1'b1);
    mul_since = mul_continues ? start_q[mul_issue_o.ctx[CtxW-1:0]][0] : now_q;
    lin_uses_a = lin_issue_o.op != LIN_FLAG;
    lin_uses_b = hbv_lin_uses_b(lin_issue_o.op);
    lin_conflict = lin_uses_a && lin_uses_b &&
        hbv_src_conflict(lin_issue_o.src_a, lin_issue_o.src_b);
    lin_writes = lin_issue_o.dst.space == SPACE_REG && lin_issue_o.op != LIN_STORE &&
        lin_issue_o.op != LIN_FLAG;
    lin_since = (lin_prev_q != '0 && lin_prev_data_q.ctx == lin_issue_o.ctx &&
                 lin_issue_o.dst.space == lin_prev_data_q.dst.space &&
                 lin_issue_o.dst.index == lin_prev_data_q.dst.index + 1'b1) ?
        start_q[lin_issue_o.ctx[CtxW-1:0]][1] : now_q;

    read_now[0] = read_of(mul_issue_valid_o && mul_uses, mul_issue_o.ctx, mul_issue_o.src_a,
                          mul_since, now_q, pending_q, pending_time_q,
                          landing(mul_issue_o.ctx, mul_issue_o.src_a.index[REG_W-1:0],
                                  mul_wb_valid_i, mul_wb_i, lin_wb_valid_i, lin_wb_i));
    mul_b       = read_of(mul_issue_valid_o && mul_uses, mul_issue_o.ctx, mul_issue_o.src_b,
                          mul_since, now_q, pending_q, pending_time_q,
                          landing(mul_issue_o.ctx, mul_issue_o.src_b.index[REG_W-1:0],
                                  mul_wb_valid_i, mul_wb_i, lin_wb_valid_i, lin_wb_i));
    read_now[2] = read_of(lin_issue_valid_o && lin_uses_a, lin_issue_o.ctx, lin_issue_o.src_a,
                          lin_since, now_q, pending_q, pending_time_q,
                          landing(lin_issue_o.ctx, lin_issue_o.src_a.index[REG_W-1:0],
                                  mul_wb_valid_i, mul_wb_i, lin_wb_valid_i, lin_wb_i));
    lin_b       = read_of(lin_issue_valid_o && lin_uses_b, lin_issue_o.ctx, lin_issue_o.src_b,
                          lin_since, now_q, pending_q, pending_time_q,
                          landing(lin_issue_o.ctx, lin_issue_o.src_b.index[REG_W-1:0],
                                  mul_wb_valid_i, mul_wb_i, lin_wb_valid_i, lin_wb_i));
    read_now[4] = read_of(leg_issue_valid_o && leg_ready_i, leg_issue_o.ctx, leg_issue_o.src_a,
                          now_q, now_q, pending_q, pending_time_q,
                          landing(leg_issue_o.ctx, leg_issue_o.src_a.index[REG_W-1:0],
                                  mul_wb_valid_i, mul_wb_i, lin_wb_valid_i, lin_wb_i));

    // b of a slot whose sources share a read port
    read_now[1] = mul_conflict ? '0 : mul_b;
    read_now[3] = lin_conflict ? '0 : lin_b;
    read_now[5] = mul_conflict ? mul_b : '0;
    read_now[6] = lin_conflict ? lin_b : '0;
  end

  // CHECK AT THE DUE CYCLE
  logic [Reads-1:0] stale;

  function automatic logic [1:0] remaining(read_t read, logic write_through, logic mul_valid,
                                           hbv_wb_t mul, logic lin_valid, hbv_wb_t lin);
    if (!read.valid || read.owed == '0) return '0;
    if (!write_through) return read.owed;
    return read.owed - landing(read.ctx, read.index, mul_valid, mul, lin_valid, lin);
  endfunction

  function automatic read_t advanced(read_t read, logic mul_valid, hbv_wb_t mul, logic lin_valid,
                                     hbv_wb_t lin);
    read_t result;
    result = read;
    if (read.valid && read.owed != '0)
      result.owed = read.owed - landing(read.ctx, read.index, mul_valid, mul, lin_valid, lin);
    return result;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < Reads; k++) begin
      stale[k] = remaining(read_q[due(k)][k], WriteThrough, mul_wb_valid_i, mul_wb_i,
                           lin_wb_valid_i, lin_wb_i) != '0;
    end
  end

  // CHECK FOR A YOUNGER WORD
  // Every write that lands from the issue of a read to its due cycle reaches the read, on the
  // macros or through the forward. It must not come from a younger macro-operation: a write
  // issued after the reading slot, or on the other lane since the reading operation started.
  // Writes of one register land in issue order, so the oldest one in flight is the one landing.
  logic [Reads-1:0] too_new;

  function automatic logic younger(read_t read, int unsigned k, int unsigned age,
                                   logic [TimeW-1:0] now, write_t write);
    logic             same_lane;
    logic [TimeW-1:0] write_age;
    same_lane = (k inside {0, 1, 5} && !write.lin) || (k inside {2, 3, 6} && write.lin);
    write_age = TimeW'(now - write.issued);
    return 32'(write_age) < age || (!same_lane && write_age <= TimeW'(now - read.since));
  endfunction

  function automatic logic takes_younger(read_t read, int unsigned k, int unsigned age,
                                         logic [TimeW-1:0] now, logic mul_valid, hbv_wb_t mul,
                                         write_t mul_write, logic lin_valid, hbv_wb_t lin,
                                         write_t lin_write);
    if (!read.valid || age > due(k) || (age == due(k) && !WriteThrough)) return 1'b0;
    return (mul_valid && mul.wr && mul.ctx == read.ctx && mul.dst == read.index &&
            younger(read, k, age, now, mul_write)) ||
        (lin_valid && lin.wr && lin.ctx == read.ctx && lin.dst == read.index &&
         younger(read, k, age, now, lin_write));
  endfunction

  // the write landing on each port
  write_t mul_write;
  write_t lin_write;

  always_comb begin
    logic both;
    both = mul_wb_valid_i && mul_wb_i.wr && lin_wb_valid_i && lin_wb_i.wr &&
        mul_wb_i.ctx == lin_wb_i.ctx && mul_wb_i.dst == lin_wb_i.dst;
    mul_write = writes_q[mul_wb_i.ctx[CtxW-1:0]][mul_wb_i.dst[RegW-1:0]][0];
    lin_write = writes_q[lin_wb_i.ctx[CtxW-1:0]][lin_wb_i.dst[RegW-1:0]][both ? 1 : 0];
    for (int unsigned k = 0; k < Reads; k++) begin
      too_new[k] = takes_younger(read_now[k], k, 0, now_q, mul_wb_valid_i, mul_wb_i, mul_write,
                                 lin_wb_valid_i, lin_wb_i, lin_write);
      for (int unsigned d = 1; d <= LateDue; d++) begin
        too_new[k] |= takes_younger(read_q[d][k], k, d, now_q, mul_wb_valid_i, mul_wb_i,
                                    mul_write, lin_wb_valid_i, lin_wb_i, lin_write);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_time_q  <= '0;
      writes_q        <= '0;
      start_q         <= '0;
      now_q           <= '0;
      mul_prev_q      <= '0;
      mul_prev_data_q <= '0;
      lin_prev_q      <= '0;
      lin_prev_data_q <= '0;
      legendre_q      <= '0;
      read_q          <= '0;
    end else begin
      now_q      <= now_q + 1'b1;
      mul_prev_q <= {mul_prev_q[0], mul_issue_valid_o};
      lin_prev_q <= {lin_prev_q[0], lin_issue_valid_o};
      if (mul_issue_valid_o) mul_prev_data_q <= mul_issue_o;
      if (lin_issue_valid_o) lin_prev_data_q <= lin_issue_o;
      if (mul_issue_valid_o && 32'(mul_issue_o.ctx) < NumCtx) begin
        start_q[mul_issue_o.ctx[CtxW-1:0]][0] <= mul_since;
      end
      if (lin_issue_valid_o && 32'(lin_issue_o.ctx) < NumCtx) begin
        start_q[lin_issue_o.ctx[CtxW-1:0]][1] <= lin_since;
      end

      read_q[1] <= read_now;
      for (int unsigned d = 2; d <= LateDue; d++) begin
        for (int unsigned k = 0; k < Reads; k++) begin
          read_q[d][k] <= advanced(read_q[d-1][k], mul_wb_valid_i, mul_wb_i, lin_wb_valid_i,
                                   lin_wb_i);
        end
      end

      for (int unsigned c = 0; c < NumCtx; c++) begin
        for (int unsigned r = 0; r < NumRegs; r++) begin
          logic [1:0] count;
          write_t [2:0] writes;
          count = pending_q[c][r];
          writes = writes_q[c][r];
          if (mul_wb_valid_i && mul_wb_i.wr && mul_wb_i.ctx == CTX_W'(c) && mul_wb_i.dst == REG_W'(r)) begin
            count = count - 1'b1;
            writes = writes >> $bits(write_t);
          end
          if (lin_wb_valid_i && lin_wb_i.wr && lin_wb_i.ctx == CTX_W'(c) && lin_wb_i.dst == REG_W'(r)) begin
            count = count - 1'b1;
            writes = writes >> $bits(write_t);
          end
          if (mul_issue_valid_o && mul_issue_o.wr && mul_issue_o.ctx == CTX_W'(c) &&
              mul_issue_o.dst == REG_W'(r)) begin
            if (count < 2'd3) writes[count] = '{issued: now_q, lin: 1'b0};
            count = count + 1'b1;
            pending_time_q[c][r] <= now_q;
          end
          if (lin_issue_valid_o && lin_writes && lin_issue_o.ctx == CTX_W'(c) &&
              lin_issue_o.dst.index[REG_W-1:0] == REG_W'(r)) begin
            if (count < 2'd3) writes[count] = '{issued: now_q, lin: 1'b1};
            count = count + 1'b1;
            pending_time_q[c][r] <= now_q;
          end
          pending_q[c][r] <= count;
          writes_q[c][r]  <= writes;
        end
        legendre_q[c] <= legendre_q[c] +
            8'(leg_issue_valid_o && leg_ready_i && leg_issue_o.ctx == CTX_W'(c)) -
            8'(leg_rsp_valid_i && leg_rsp_i.ctx == CTX_W'(c));
      end
    end
  end

  // PROGRESS
  // A context requests when it holds queued work and nothing of it is in flight: no register
  // or flag write, no Legendre symbol, and every load-buffer slot of it valid. Its head is then
  // ready, and it must issue a slot or hand over a barrier within IssueBound cycles.
  logic [NumCtx-1:0]            requesting;
  logic [NumCtx-1:0]            served;
  logic [NumCtx-1:0][WaitW-1:0] waiting_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic busy;
      busy = flag_busy_o[c] || legendre_q[c] != '0 || lb_valid_i[c*LB_SLOTS+:LB_SLOTS] != '1;
      for (int unsigned r = 0; r < NumRegs; r++) busy |= pending_q[c][r] != '0;
      requesting[c] = !idle_o[c] && !busy && !(flush_valid_i && flush_ctx_i == CTX_W'(c));
      served[c] = (mul_issue_valid_o && mul_issue_o.ctx == CTX_W'(c)) ||
          (lin_issue_valid_o && lin_issue_o.ctx == CTX_W'(c)) ||
          (leg_issue_valid_o && leg_issue_o.ctx == CTX_W'(c)) ||
          (barrier_valid_o && barrier_o.ctx == CTX_W'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (!requesting[c] || served[c]) waiting_q[c] <= '0;
        else if (waiting_q[c] != '1) waiting_q[c] <= waiting_q[c] + 1'b1;
      end
    end
  end

  logic in_bound;

  always_comb begin
    in_bound = 1'b1;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (32'(waiting_q[c]) > IssueBound) in_bound = 1'b0;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  f_sources_landed : assert property (@(posedge clk_i)
      !rst_ni || stale == '0);
  f_no_younger_word : assert property (@(posedge clk_i) !rst_ni || too_new == '0);
  f_issue_bound : assert property (@(posedge clk_i) !rst_ni || in_bound);
`else
  a_sources_landed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      stale == '0);
  a_no_younger_word : assert property (@(posedge clk_i) disable iff (!rst_ni) too_new == '0);
  a_issue_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) in_bound);
`endif

endmodule

// Proof harness of hbv_jobs at two contexts: every opcode and unknown ones, with units and a
// page allocator that answer only what was started, and ring entries that end in any cycle after
// their head.
module hbv_jobs_formal
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     head_valid_i,
    input logic                     rest_i,        // the entry's last beat
    input logic                     rest_error_i,  // a later beat of the entry failed
    input hbv_desc_t                desc_i,
    input logic                     cpl_ready_i,
    input logic                     abort_valid_i,
    input logic [TAG_W-1:0]         abort_tag_i,
    input logic                     const_locked_i,
    input logic [CONST_PARTS-1:0]   const_complete_i,
    input logic [DST_SLOTS-1:0]     dst_valid_i,
    input logic [3:0]               start_ready_i,  // map, g2, g1, pair
    input logic                     barrier_valid_i,
    input hbv_barrier_t             barrier_i,
    input logic                     dma_fail_valid_i,
    input hbv_fail_t                dma_fail_i,
    input logic                     parse_fail_valid_i,
    input hbv_fail_t                parse_fail_i,
    input logic                     leg_fail_valid_i,
    input hbv_fail_t                leg_fail_i,
    input logic                     xmd_start_ready_i,
    input logic                     xmd_done_valid_i,
    input logic [CTX_W-1:0]         xmd_done_ctx_i,
    input logic                     parse_cmd_ready_i,
    input logic                     parse_done_valid_i,
    input logic [CTX_W-1:0]         parse_done_ctx_i,
    input logic                     out_ready_i,
    input logic                     out_done_valid_i,
    input logic [CTX_W-1:0]         out_done_ctx_i,
    input logic                     out_done_err_i,
    input logic                     page_grant_valid_i,
    input logic [CTX_W-1:0]         page_grant_ctx_i,
    input logic [NumCtx-1:0]        unit_idle_i
);

  localparam hbv_cfg_t Cfg = '{
      num_contexts: NumCtx,
      num_pairs: 128,
      has_pairing: 1'b1,
      has_g1: 1'b1
  };
  localparam int unsigned Indexes = 8;

  logic                          desc_valid;
  logic                          desc_ready;
  logic                          desc_drop;
  logic                          stage_busy;
  logic                          head_rejected;
  logic                          cpl_valid;
  hbv_cpl_t                      cpl;
  logic                          jobs_busy;
  logic                          log_valid;
  logic [7:0]                    log_code;
  logic [23:0]                   log_info;
  logic [3:0]                    start_valid;
  hbv_start_t [3:0]              start;
  logic                          barrier_ready;
  logic                          xmd_start_valid;
  hbv_xmd_start_t                xmd_start;
  logic                          parse_cmd_valid;
  hbv_parse_cmd_t                parse_cmd;
  logic                          out_valid;
  hbv_out_req_t                  out_req;
  logic                          page_req_valid;
  hbv_page_req_t                 page_req;
  logic                          budget_valid;
  logic [CTX_W-1:0]              budget_ctx;
  logic [31:0]                   budget_bytes;
  logic                          flush_valid;
  logic [CTX_W-1:0]              flush_ctx;
  logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen;
  logic [MAX_CONTEXTS-1:0]       idle;
  hbv_done_t                     xmd_done;
  hbv_done_t                     parse_done;
  hbv_out_done_t                 out_done;
  hbv_done_t                     page_grant;

  // UNIT MODEL
  // A unit reports only on what it was started for, in the generation it was started in, and
  // forgets the context at its flush.
  logic [RING_IDX_W-1:0]        index_q;
  logic [NumCtx-1:0]            routine_q;
  logic [NumCtx-1:0]            xmd_q;
  logic [NumCtx-1:0]            parse_q;
  logic [NumCtx-1:0]            out_q;
  logic [NumCtx-1:0]            page_q;
  logic [NumCtx-1:0][GEN_W-1:0] xmd_gen_q;
  logic [NumCtx-1:0][GEN_W-1:0] parse_gen_q;
  logic [NumCtx-1:0][GEN_W-1:0] out_gen_q;
  logic [NumCtx-1:0][GEN_W-1:0] page_gen_q;
  logic                         entry_open_q;  // head given, entry not yet ended
  logic                         started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q     <= '0;
      routine_q   <= '0;
      xmd_q       <= '0;
      parse_q     <= '0;
      out_q       <= '0;
      xmd_gen_q   <= '0;
      parse_gen_q <= '0;
      out_gen_q   <= '0;
      page_q      <= '0;
      page_gen_q  <= '0;
      entry_open_q <= 1'b0;
    end else begin
      // A dropped head that passed is read again at the same index.
      if ((desc_valid && desc_ready) || (desc_drop && head_rejected)) begin
        index_q <= RING_IDX_W'((32'(index_q) + 1) % Indexes);
      end
      if (head_valid_i) entry_open_q <= 1'b1;
      else if ((desc_valid && desc_ready) || desc_drop) entry_open_q <= 1'b0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        for (int unsigned u = 0; u < 4; u++) begin
          if (start_valid[u] && start_ready_i[u] && start[u].ctx == CTX_W'(c)) routine_q[c] <= 1'b1;
        end
        if (barrier_valid_i && barrier_i.ctx == CTX_W'(c)) routine_q[c] <= 1'b0;
        if (xmd_start_valid && xmd_start_ready_i && xmd_start.ctx == CTX_W'(c)) begin
          xmd_q[c]     <= 1'b1;
          xmd_gen_q[c] <= xmd_start.gen;
        end
        if (xmd_done_valid_i && xmd_done_ctx_i == CTX_W'(c)) xmd_q[c] <= 1'b0;
        if (parse_cmd_valid && parse_cmd_ready_i && parse_cmd.ctx == CTX_W'(c)) begin
          parse_q[c]     <= 1'b1;
          parse_gen_q[c] <= parse_cmd.gen;
        end
        if (parse_done_valid_i && parse_done_ctx_i == CTX_W'(c)) parse_q[c] <= 1'b0;
        if (out_valid && out_ready_i && out_req.ctx == CTX_W'(c)) begin
          out_q[c]     <= 1'b1;
          out_gen_q[c] <= out_req.gen;
        end
        if (out_done_valid_i && out_done_ctx_i == CTX_W'(c)) out_q[c] <= 1'b0;
        if (page_req_valid && page_req.ctx == CTX_W'(c)) begin
          page_q[c]     <= 1'b1;
          page_gen_q[c] <= page_req.gen;
        end
        if (page_grant_valid_i && page_grant_ctx_i == CTX_W'(c)) page_q[c] <= 1'b0;
        if (flush_valid && flush_ctx == CTX_W'(c)) begin
          routine_q[c] <= 1'b0;
          xmd_q[c]     <= 1'b0;
          parse_q[c]   <= 1'b0;
          out_q[c]     <= 1'b0;
          page_q[c]    <= 1'b0;
        end
      end
    end
  end

  // RING
  // The rest of an entry is offered in the cycle its last beat arrives, as a drop when the head
  // was rejected or a later beat failed.
  assign desc_valid = entry_open_q && rest_i && !rest_error_i && !head_rejected;
  assign desc_drop  = entry_open_q && rest_i && (rest_error_i || head_rejected);

  assign xmd_done   = '{ctx: xmd_done_ctx_i, gen: xmd_gen_q[xmd_done_ctx_i[0]]};
  assign parse_done = '{ctx: parse_done_ctx_i, gen: parse_gen_q[parse_done_ctx_i[0]]};
  assign out_done   = '{ctx: out_done_ctx_i, gen: out_gen_q[out_done_ctx_i[0]], err: out_done_err_i};
  assign page_grant = '{ctx: page_grant_ctx_i, gen: page_gen_q[page_grant_ctx_i[0]]};

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) idle[c] = (c < NumCtx) ? unit_idle_i[c] : 1'b1;
  end

  // ENVIRONMENT
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (head_valid_i) begin
      assume (!entry_open_q && !stage_busy);
      assume (desc_i.opcode inside {OPC_CHECK_G1, OPC_CHECK_G2, OPC_HASH_G2, OPC_HASH_G1,
                                    OPC_VERIFY_FAST, OPC_VERIFY_AGG, 8'h00});
      assume (desc_i.tag < 8'd4);
      // A ring index comes round only after its completion, as in the unit testbench.
      assume (!u_props.outstanding_q[index_q[2:0]]);
    end
    if (abort_valid_i) assume (abort_tag_i < 8'd4);
    if (barrier_valid_i) assume (barrier_i.ctx < CTX_W'(NumCtx) && routine_q[barrier_i.ctx[0]]);
    if (xmd_done_valid_i) assume (xmd_done_ctx_i < CTX_W'(NumCtx) && xmd_q[xmd_done_ctx_i[0]]);
    if (parse_done_valid_i) begin
      assume (parse_done_ctx_i < CTX_W'(NumCtx) && parse_q[parse_done_ctx_i[0]]);
    end
    if (out_done_valid_i) assume (out_done_ctx_i < CTX_W'(NumCtx) && out_q[out_done_ctx_i[0]]);
    if (page_grant_valid_i) begin
      assume (page_grant_ctx_i < CTX_W'(NumCtx) && page_q[page_grant_ctx_i[0]]);
    end
    if (dma_fail_valid_i) assume (dma_fail_i.ctx < CTX_W'(NumCtx));
    if (parse_fail_valid_i) assume (parse_fail_i.ctx < CTX_W'(NumCtx));
    if (leg_fail_valid_i) assume (leg_fail_i.ctx < CTX_W'(NumCtx));
  end

  hbv_jobs #(
      .Cfg(Cfg)
  ) u_jobs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_valid_i       (head_valid_i),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_drop_i        (desc_drop),
      .desc_i             (desc_i),
      .desc_index_i       (index_q),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready_i),
      .cpl_o              (cpl),
      .abort_valid_i      (abort_valid_i),
      .abort_tag_i        (abort_tag_i),
      .jobs_busy_o        (jobs_busy),
      .stage_busy_o       (stage_busy),
      .head_rejected_o    (head_rejected),
      .const_locked_i     (const_locked_i),
      .const_complete_i   (const_complete_i),
      .dst_valid_i        (dst_valid_i),
      .log_valid_o        (log_valid),
      .log_code_o         (log_code),
      .log_info_o         (log_info),
      .map_start_valid_o  (start_valid[0]),
      .map_start_ready_i  (start_ready_i[0]),
      .map_start_o        (start[0]),
      .g2_start_valid_o   (start_valid[1]),
      .g2_start_ready_i   (start_ready_i[1]),
      .g2_start_o         (start[1]),
      .g1_start_valid_o   (start_valid[2]),
      .g1_start_ready_i   (start_ready_i[2]),
      .g1_start_o         (start[2]),
      .pair_start_valid_o (start_valid[3]),
      .pair_start_ready_i (start_ready_i[3]),
      .pair_start_o       (start[3]),
      .barrier_valid_i    (barrier_valid_i),
      .barrier_ready_o    (barrier_ready),
      .barrier_i          (barrier_i),
      .dma_fail_valid_i   (dma_fail_valid_i),
      .dma_fail_i         (dma_fail_i),
      .parse_fail_valid_i (parse_fail_valid_i),
      .parse_fail_i       (parse_fail_i),
      .leg_fail_valid_i   (leg_fail_valid_i),
      .leg_fail_i         (leg_fail_i),
      .xmd_start_valid_o  (xmd_start_valid),
      .xmd_start_ready_i  (xmd_start_ready_i),
      .xmd_start_o        (xmd_start),
      .xmd_done_valid_i   (xmd_done_valid_i),
      .xmd_done_i         (xmd_done),
      .parse_cmd_valid_o  (parse_cmd_valid),
      .parse_cmd_ready_i  (parse_cmd_ready_i),
      .parse_cmd_o        (parse_cmd),
      .parse_done_valid_i (parse_done_valid_i),
      .parse_done_i       (parse_done),
      .record_msg_valid_i (1'b0),
      .record_msg_i       ('0),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready_i),
      .out_o              (out_req),
      .out_done_valid_i   (out_done_valid_i),
      .out_done_i         (out_done),
      .page_req_valid_o   (page_req_valid),
      .page_req_ready_i   (1'b1),
      .page_req_o         (page_req),
      .page_grant_valid_i (page_grant_valid_i),
      .page_grant_i       (page_grant),
      .budget_valid_o     (budget_valid),
      .budget_ctx_o       (budget_ctx),
      .budget_bytes_o     (budget_bytes),
      .flush_valid_o      (flush_valid),
      .flush_ctx_o        (flush_ctx),
      .sched_idle_i       (idle),
      .orf_idle_i         (idle),
      .fmul_idle_i        (idle),
      .dma_idle_i         (idle),
      .parse_idle_i       (idle),
      .xmd_idle_i         (idle),
      .map_idle_i         (idle),
      .g2_idle_i          (idle),
      .g1_idle_i          (idle),
      .pair_idle_i        (idle),
      .ctx_gen_o          (ctx_gen),
      .scalar_req_valid_o (),
      .scalar_req_ready_i (1'b1),
      .scalar_req_o       (),
      .scalar_rsp_valid_i (1'b0),
      .scalar_rsp_i       ('0),
      .drbg_instantiated_i(1'b0)
  );

  hbv_jobs_props #(
      .NumCtx (NumCtx),
      .Indexes(Indexes)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid_i),
      .desc_valid_i      (desc_valid),
      .desc_ready_o      (desc_ready),
      .desc_drop_i       (desc_drop),
      .desc_i            (desc_i),
      .desc_index_i      (index_q),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready_i),
      .cpl_o             (cpl),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .jobs_busy_o       (jobs_busy),
      .const_locked_i    (const_locked_i),
      .const_complete_i  (const_complete_i),
      .dst_valid_i       (dst_valid_i),
      .barrier_valid_i   (barrier_valid_i),
      .barrier_i         (barrier_i),
      .dma_fail_valid_i  (dma_fail_valid_i),
      .dma_fail_i        (dma_fail_i),
      .parse_fail_valid_i(parse_fail_valid_i),
      .parse_fail_i      (parse_fail_i),
      .leg_fail_valid_i  (leg_fail_valid_i),
      .leg_fail_i        (leg_fail_i),
      .out_done_valid_i  (out_done_valid_i),
      .out_done_i        (out_done),
      .budget_valid_o    (budget_valid),
      .budget_ctx_o      (budget_ctx),
      .ctx_gen_o         (ctx_gen)
  );

  // STATE INVARIANTS
  // The table's registers follow the checker's shadow state and the unit model, so that
  // induction closes. They name internal registers and serve the full proof only.
`ifdef JOBS_INVARIANTS
  localparam int unsigned Slots = MAX_CONTEXTS + 1;
  localparam int unsigned RejectSlot = MAX_CONTEXTS;
  localparam int unsigned Holders = NumCtx + 3;  // contexts, the stage, two queued completions
  localparam int unsigned RankW = 6;

  typedef logic [9:0] barriers_t;

  // barriers of a job before its row and record, and before its last
  function automatic barriers_t barriers_before(hbv_jobs_pkg::hbv_job_e job, logic [3:0] row,
                                                logic [7:0] record, logic [7:0] count);
    if (job != hbv_jobs_pkg::JOB_VERIFY_AGG || row < 4'd4) return barriers_t'(row);
    if (row == 4'd4) return barriers_t'(4) + barriers_t'(record);
    if (row == 4'd5) return barriers_t'(4) + barriers_t'(count);
    if (row <= 4'd8) begin
      return barriers_t'(4) + barriers_t'(count) + barriers_t'(3) * barriers_t'(record) +
          barriers_t'(row - 4'd6);
    end
    return barriers_t'(4) + barriers_t'({count, 2'b00}) + barriers_t'(row - 4'd9);
  endfunction

  function automatic barriers_t barriers_last(hbv_jobs_pkg::hbv_job_e job, logic [7:0] count);
    case (job)
      hbv_jobs_pkg::JOB_HASH_G2, hbv_jobs_pkg::JOB_HASH_G1: return barriers_t'(1);
      hbv_jobs_pkg::JOB_VERIFY_FAST: return barriers_t'(9);
      hbv_jobs_pkg::JOB_VERIFY_AGG: return barriers_t'(5) + barriers_t'({count, 2'b00});
      default: return barriers_t'(2);
    endcase
  endfunction

  function automatic logic [3:0] rows_last(hbv_jobs_pkg::hbv_job_e job);
    case (job)
      hbv_jobs_pkg::JOB_VERIFY_FAST: return 4'd9;
      hbv_jobs_pkg::JOB_VERIFY_AGG: return 4'd10;
      default: return 4'd2;
    endcase
  endfunction

  // where each ring index is held, and its place in the commit order
  logic [Indexes-1:0][Holders-1:0] holder;
  logic [Indexes-1:0]              holder_committed;
  logic [Indexes-1:0][RankW-1:0]   rank;
  logic [Indexes-1:0][7:0]         holder_status;
  logic [Slots-1:0][RankW-1:0]     slot_rank;
  logic [NumCtx-1:0][hbv_jobs_pkg::NUM_CMDS-1:0][5:0] flight;  // issue, output registers, unit model
  logic [NumCtx-1:0]               unit_busy;
  logic [NumCtx-1:0]               flushing;
  logic [3:0]                      holders_total;
  logic [Slots-1:0][4:0]           order_entry;  // order queue from its head

  function automatic logic [4:0] wrap(logic [4:0] base, int unsigned offset);
    logic [5:0] sum;
    sum = 6'(base) + 6'(offset);
    return (sum >= 6'(Slots)) ? 5'(sum - 6'(Slots)) : 5'(sum);
  endfunction

  always_comb begin
    slot_rank = '0;
    for (int unsigned m = 0; m < Slots; m++) begin
      order_entry[m] = u_jobs.u_order.u_order.storage_q[wrap(u_jobs.u_order.u_order.read_ptr_q, m)];
      if (m < 32'(u_jobs.u_order.u_order.count_q)) slot_rank[order_entry[m]] = RankW'(2 + m);
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      if (u_jobs.u_order.due_q[s]) begin
        slot_rank[s] = RankW'(2 + Slots);
        for (int unsigned t = 0; t < Slots; t++) begin
          if (u_jobs.u_order.due_q[t] && u_jobs.u_order.before_q[t][s]) slot_rank[s] += 1'b1;
        end
      end
    end

    holder = '0;
    holder_committed = '0;
    holder_status = '0;
    rank = '0;
    holders_total = '0;
    for (int unsigned i = 0; i < Indexes; i++) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if ((u_jobs.running_q[c] || u_jobs.u_order.open_q[c]) &&
            u_jobs.ring_index_q[c] == RING_IDX_W'(i)) begin
          holder[i][c] = 1'b1;
          holder_committed[i] = u_jobs.u_order.open_q[c];
          holder_status[i] = 8'(u_jobs.status_q[c]);
          rank[i] = slot_rank[c];
        end
      end
      // The stage of a rejected head whose completion is queued only waits for its entry's end.
      if (u_jobs.u_admit.stage_valid_q && !u_jobs.u_admit.stage_closed_q &&
          u_jobs.u_admit.stage_q.ring_index == RING_IDX_W'(i)) begin
        holder[i][NumCtx] = 1'b1;
        holder_committed[i] = u_jobs.u_admit.stage_rejected_q;
        holder_status[i] = 8'(u_jobs.u_admit.stage_status_q);
        rank[i] = slot_rank[RejectSlot];
      end
      for (int unsigned k = 0; k < 2; k++) begin
        hbv_jobs_pkg::hbv_cpl_entry_t entry;
        entry = u_jobs.u_order.u_completions.storage_q[
            u_jobs.u_order.u_completions.read_ptr_q ^ 1'(k)];
        if (k < 32'(u_jobs.u_order.u_completions.count_q) &&
            entry.ring_index == RING_IDX_W'(i)) begin
          holder[i][NumCtx+1+k] = 1'b1;
          holder_committed[i] = 1'b1;
          holder_status[i] = 8'(entry.status);
          rank[i] = RankW'(k);
        end
      end
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      holders_total += 4'(u_jobs.running_q[c] || u_jobs.u_order.open_q[c]);
    end
    holders_total += 4'(u_jobs.u_admit.stage_valid_q && !u_jobs.u_admit.stage_closed_q) +
        4'(u_jobs.u_order.u_completions.count_q);

    // commands of a context in flight, at most one of each kind
    for (int unsigned c = 0; c < NumCtx; c++) begin
      // No VERIFY_BATCH is admitted here, so no scalar request is ever in flight.
      logic [hbv_jobs_pkg::NUM_CMDS-1:0] unit_flags;
      unit_flags = {1'b0, page_q[c], out_q[c], parse_q[c], xmd_q[c], routine_q[c]};
      flight[c] = '0;
      for (int unsigned k = 0; k < hbv_jobs_pkg::NUM_CMDS; k++) begin
        flight[c][k][0] = u_jobs.issue_valid_q && u_jobs.issue_ctx_q == CTX_W'(c) &&
            u_jobs.issue_command_q[k];
        for (int unsigned p = 0; p < hbv_jobs_pkg::JOB_PORTS; p++) begin
          if (u_jobs.port_valid_q[p] && u_jobs.port_ctx[p] == CTX_W'(c) &&
              ((k == 0) ? (p < 4) : (p == k + 3))) begin
            flight[c][k][1+p%4] = 1'b1;
          end
        end
        flight[c][k][5] = unit_flags[k];
      end
      unit_busy[c] = routine_q[c] || xmd_q[c] || parse_q[c] || out_q[c] || page_q[c];
      flushing[c] = u_jobs.flush_valid_o && u_jobs.flush_ctx_o == CTX_W'(c);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // harness and checker
      assert (32'(index_q) < Indexes);
      for (int unsigned i = 0; i < Indexes; i++) begin
        assert (u_props.outstanding_q[i] == (holder[i] != '0));
        assert ($countones(holder[i]) <= 1);
        if (u_props.committed_q[i]) assert (u_props.outstanding_q[i] && holder_committed[i]);
        if (u_props.missing_q[i]) begin
          assert (u_props.outstanding_q[i] && holder_committed[i] &&
                  holder_status[i] == 8'(ST_NO_CONSTANTS));
        end
        if (u_props.expect_abort_q[i]) begin
          assert (u_props.committed_q[i] && holder_status[i] == 8'(ST_ABORTED));
        end
        if (u_props.committed_q[i]) begin
          for (int unsigned j = 0; j < Indexes; j++) begin
            if (u_props.committed_before_q[i][j]) begin
              assert (u_props.committed_q[j] && rank[j] < rank[i]);
            end
          end
        end
      end
      assert (u_props.outstanding_count == 4'(holders_total));

      // admission stage
      assert (u_jobs.u_admit.stage_rejected_q == u_jobs.u_order.open_q[RejectSlot]);
      if (u_jobs.u_order.open_q[RejectSlot]) assert (u_jobs.u_admit.stage_valid_q);
      assert (entry_open_q == (u_jobs.u_admit.stage_valid_q && !u_jobs.u_admit.stage_whole_q));
      if (u_jobs.u_admit.stage_whole_q) assert (u_jobs.u_admit.stage_valid_q);
      if (u_jobs.u_admit.stage_closed_q) begin
        assert (u_jobs.u_admit.stage_valid_q && !u_jobs.u_admit.stage_whole_q);
        assert (!u_jobs.u_admit.stage_rejected_q);
      end
      if (u_jobs.u_admit.stage_valid_q) begin
        logic [hbv_jobs_pkg::JOB_W:0] decoded;
        logic closed_or_rejected;
        decoded = hbv_jobs_pkg::hbv_job_decode(u_props.stage_opcode_q, u_props.stage_kfmt_q, 1'b1,
                                               1'b1);
        closed_or_rejected = u_jobs.u_admit.stage_rejected_q || u_jobs.u_admit.stage_closed_q;
        assert (u_jobs.u_admit.stage_q.ring_index < RING_IDX_W'(Indexes));
        assert (u_props.stage_live_q == !closed_or_rejected);
        // A stage is rejected before its entry ends only for its head.
        if (closed_or_rejected && !u_jobs.u_admit.stage_whole_q) begin
          assert (u_jobs.u_admit.stage_head_q != ST_OK);
          assert (u_jobs.u_admit.stage_status_q == u_jobs.u_admit.stage_head_q);
        end
        if (!closed_or_rejected) begin
          assert (u_props.stage_valid_q);
          assert (u_props.stage_whole_q == u_jobs.u_admit.stage_whole_q);
          assert ((u_jobs.u_admit.stage_head_q == ST_OK) == u_props.stage_head_pass);
          if (u_jobs.u_admit.stage_head_q != ST_OK) begin
            assert (u_jobs.u_admit.stage_head_q inside {ST_INVALID, ST_BAD_LENGTH});
          end
          assert (u_jobs.u_admit.stage_q.ring_index[2:0] == u_props.stage_index_q);
          assert (u_jobs.u_admit.stage_q.tag == u_props.stage_tag_q);
          assert ({u_jobs.u_admit.stage_q.known, u_jobs.u_admit.stage_q.job} == decoded);
          assert (u_jobs.u_admit.stage_q.kfmt_bad == (u_props.stage_kfmt_q > KFMT_AFFINE_TRUSTED));
          assert (u_jobs.u_admit.stage_q.count == u_props.stage_count_q);
          assert (u_jobs.u_admit.stage_q.msg_len == u_props.stage_msg_len_q);
          assert (u_jobs.u_admit.stage_q.dst_slot == u_props.stage_dst_slot_q);
        end
        assert (!u_jobs.budget_valid_o);
      end else if (!budget_valid) begin
        assert (!u_props.stage_live_q);
      end
      if (budget_valid) begin
        assert (32'(budget_ctx) < NumCtx);
        assert (u_props.stage_valid_q && u_props.stage_known);
        assert (u_jobs.running_q[budget_ctx] && u_jobs.fresh_q[budget_ctx]);
        assert (u_jobs.row_q[budget_ctx] == '0 && u_jobs.record_q[budget_ctx] == '0);
        assert (!u_jobs.no_return_q[budget_ctx]);
        assert (u_jobs.ring_index_q[budget_ctx][2:0] == u_props.stage_index_q);
        assert (u_jobs.tag_q[budget_ctx] == u_props.stage_tag_q);
        assert (u_jobs.job_q[budget_ctx] ==
                hbv_jobs_pkg::hbv_job_e'(hbv_jobs_pkg::hbv_job_decode(u_props.stage_opcode_q,
                                                                      u_props.stage_kfmt_q, 1'b1,
                                                                      1'b1)));
        assert (u_jobs.count_q[budget_ctx] == u_props.stage_count_q[7:0]);
        assert (!u_props.committed_q[u_props.stage_index_q]);
      end

      // issue pipeline and flush
      if (u_jobs.issue_valid_q) begin
        assert (32'(u_jobs.issue_ctx_q) < NumCtx);
        assert ($countones(u_jobs.issue_command_q) == 1);
        if (u_jobs.issue_command_q[hbv_jobs_pkg::CMD_ROUTINE]) begin
          assert (u_jobs.issue_port_q < hbv_jobs_pkg::JOB_PORT_W'(4));
        end else begin
          for (int unsigned k = 1; k < hbv_jobs_pkg::NUM_CMDS; k++) begin
            if (u_jobs.issue_command_q[k]) assert (32'(u_jobs.issue_port_q) == k + 3);
          end
        end
        assert (u_jobs.busy_q[u_jobs.issue_ctx_q]);
        assert (u_jobs.running_q[u_jobs.issue_ctx_q] || u_jobs.flush_due_q[u_jobs.issue_ctx_q]);
      end
      for (int unsigned p = 0; p < hbv_jobs_pkg::JOB_PORTS; p++) begin
        if (u_jobs.port_valid_q[p]) begin
          assert (32'(u_jobs.port_ctx[p]) < NumCtx);
          assert (u_jobs.busy_q[u_jobs.port_ctx[p]]);
          assert (u_jobs.running_q[u_jobs.port_ctx[p]] || u_jobs.flush_due_q[u_jobs.port_ctx[p]]);
        end
      end
      if (u_jobs.flush_valid_o) begin
        assert (32'(u_jobs.flush_ctx_o) < NumCtx);
        assert (u_jobs.busy_q[u_jobs.flush_ctx_o] && !u_jobs.running_q[u_jobs.flush_ctx_o]);
        assert (!u_jobs.flush_due_q[u_jobs.flush_ctx_o]);
        assert (u_jobs.settle_q[u_jobs.flush_ctx_o] == 2'd3);
      end

      // order queue
      assert (32'(u_jobs.u_order.u_order.count_q) <= NumCtx + 1);
      assert (32'(u_jobs.u_order.u_order.read_ptr_q) < Slots);
      assert (u_jobs.u_order.u_order.write_ptr_q ==
              wrap(u_jobs.u_order.u_order.read_ptr_q, 32'(u_jobs.u_order.u_order.count_q)));
      assert (u_jobs.u_order.u_completions.count_q <= 2'd2);
      assert (u_jobs.u_order.u_completions.write_ptr_q ==
              u_jobs.u_order.u_completions.read_ptr_q ^ u_jobs.u_order.u_completions.count_q[0]);
      assert ($countones(u_jobs.u_order.open_q & ~u_jobs.u_order.due_q) ==
              32'(u_jobs.u_order.u_order.count_q));
      for (int unsigned m = 0; m < Slots; m++) begin
        if (m < 32'(u_jobs.u_order.u_order.count_q)) begin
          assert (32'(order_entry[m]) < NumCtx || 32'(order_entry[m]) == RejectSlot);
          assert (u_jobs.u_order.open_q[order_entry[m]] && !u_jobs.u_order.due_q[order_entry[m]]);
          for (int unsigned n = 0; n < m; n++) assert (order_entry[n] != order_entry[m]);
        end
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        if (u_jobs.u_order.due_q[s]) assert (u_jobs.u_order.open_q[s]);
        if (s >= NumCtx && s != RejectSlot) assert (!u_jobs.u_order.open_q[s]);
      end
      for (int unsigned a = 0; a <= NumCtx; a++) begin
        for (int unsigned b = 0; b <= NumCtx; b++) begin
          int unsigned s, t;
          s = (a < NumCtx) ? a : RejectSlot;
          t = (b < NumCtx) ? b : RejectSlot;
          if (s == t) assert (!u_jobs.u_order.before_q[s][s]);
          if (s != t && u_jobs.u_order.due_q[s] && u_jobs.u_order.due_q[t]) begin
            assert (u_jobs.u_order.before_q[s][t] != u_jobs.u_order.before_q[t][s]);
            for (int unsigned d = 0; d <= NumCtx; d++) begin
              int unsigned v;
              v = (d < NumCtx) ? d : RejectSlot;
              if (v != s && v != t && u_jobs.u_order.due_q[v]) begin
                assert (!(u_jobs.u_order.before_q[s][t] && u_jobs.u_order.before_q[t][v] &&
                          u_jobs.u_order.before_q[v][s]));
              end
            end
          end
        end
      end

      // contexts
      for (int unsigned c = NumCtx; c < MAX_CONTEXTS; c++) begin
        assert (!u_jobs.busy_q[c] && !u_jobs.running_q[c] && !u_jobs.flush_due_q[c]);
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        hbv_jobs_pkg::hbv_job_e job;
        logic [3:0] row;
        logic [7:0] record;
        logic [7:0] count;
        logic in_row;
        job = u_jobs.job_q[c];
        row = u_jobs.row_q[c];
        record = u_jobs.record_q[c];
        count = u_jobs.count_q[c];
        in_row = !u_jobs.fresh_q[c] && u_jobs.commands[c][hbv_jobs_pkg::CMD_ROUTINE] &&
            !u_jobs.wait_q[c][hbv_jobs_pkg::CMD_ROUTINE];

        if (u_jobs.running_q[c] || u_jobs.u_order.open_q[c] || u_jobs.flush_due_q[c]) begin
          assert (u_jobs.busy_q[c]);
        end
        if (u_jobs.running_q[c]) assert (!u_jobs.u_order.open_q[c] && !u_jobs.flush_due_q[c]);
        if (!u_jobs.running_q[c]) begin
          assert (!u_jobs.fresh_q[c] && u_jobs.pending_q[c] == '0 && u_jobs.wait_q[c] == '0);
        end
        if (unit_busy[c]) assert (u_jobs.busy_q[c]);
        if (unit_busy[c] && !u_jobs.running_q[c]) assert (u_jobs.flush_due_q[c] || flushing[c]);
        // no job of this harness asks for a scalar
        assert (!u_jobs.pending_q[c][hbv_jobs_pkg::CMD_SCALAR]);
        assert (!u_jobs.wait_q[c][hbv_jobs_pkg::CMD_SCALAR]);
        assert (!(u_jobs.issue_valid_q && u_jobs.issue_command_q[hbv_jobs_pkg::CMD_SCALAR]));
        assert (!u_jobs.port_valid_q[hbv_jobs_pkg::JOB_PORT_SCALAR]);
        for (int unsigned k = 0; k < hbv_jobs_pkg::NUM_CMDS; k++) begin
          assert ($countones(flight[c][k]) <= 1);
          if (u_jobs.running_q[c] && flight[c][k] != '0) begin
            assert (!u_jobs.fresh_q[c] && u_jobs.wait_q[c][k] && !u_jobs.pending_q[c][k]);
          end
        end

        if (u_jobs.running_q[c]) begin
          assert (u_props.followed[c] == !u_jobs.no_return_q[c]);
          assert (u_jobs.ring_index_q[c] < RING_IDX_W'(Indexes));
          assert (!u_props.committed_q[u_jobs.ring_index_q[c][2:0]]);
          assert (job inside {hbv_jobs_pkg::JOB_HASH_G2, hbv_jobs_pkg::JOB_HASH_G1,
                              hbv_jobs_pkg::JOB_VERIFY_FAST, hbv_jobs_pkg::JOB_VERIFY_AGG,
                              hbv_jobs_pkg::JOB_CHECK_G1, hbv_jobs_pkg::JOB_CHECK_G2});
          assert (row <= rows_last(job));
          if (u_jobs.no_return_q[c]) begin
            assert (job inside {hbv_jobs_pkg::JOB_HASH_G2, hbv_jobs_pkg::JOB_HASH_G1} &&
                    row == 4'd2);
          end
          if (job inside {hbv_jobs_pkg::JOB_VERIFY_FAST, hbv_jobs_pkg::JOB_VERIFY_AGG}) begin
            assert (count != '0 && count <= 8'd128);
          end
          if (job == hbv_jobs_pkg::JOB_VERIFY_AGG && row inside {4'd4, 4'd6, 4'd7, 4'd8}) begin
            assert (record < count);
          end else begin
            assert (record == '0);
          end
          if (!u_jobs.fresh_q[c]) begin
            assert ((u_jobs.wait_q[c] & ~u_jobs.commands[c]) == '0);
            assert ((u_jobs.pending_q[c] & ~u_jobs.wait_q[c]) == '0);
            if (u_jobs.commands[c] != '0) assert (u_jobs.wait_q[c] != '0);
          end
        end else begin
          assert (!u_props.followed[c]);
        end

        if (u_props.followed[c]) begin
          assert (u_props.run_index[c] == u_jobs.ring_index_q[c][2:0]);
          assert (u_props.run_tag[c] == u_jobs.tag_q[c]);
          assert (u_props.run_hash[c] ==
                  (job inside {hbv_jobs_pkg::JOB_HASH_G2, hbv_jobs_pkg::JOB_HASH_G1}));
          assert (u_props.run_last[c] == barriers_last(job, count));
          assert (u_props.run_barriers[c] <= u_props.run_last[c]);
          assert (u_props.run_barriers[c] ==
                  barriers_before(job, row, record, count) + barriers_t'(in_row));
        end
      end
    end
  end
`endif

  // REACHED STATES
`ifndef JOBS_COMMIT_COVER
  logic waited_for;  // a committed job waits for the completion given now

  always_comb begin
    waited_for = 1'b0;
    for (int unsigned i = 0; i < Indexes; i++) begin
      waited_for |= u_props.committed_q[i] && u_props.committed_before_q[i][cpl.ring_index[2:0]];
    end
  end

  c_aborted : cover property (@(posedge clk_i)
      rst_ni && cpl_valid && cpl.status == 8'(ST_ABORTED));
  c_check_done : cover property (@(posedge clk_i)
      rst_ni && cpl_valid && cpl.status == 8'(ST_OK));
  c_ordered : cover property (@(posedge clk_i) rst_ni && cpl_valid && cpl_ready_i && waited_for);
  c_verify_row : cover property (@(posedge clk_i)
      rst_ni && u_props.followed_q[0] && u_props.run_last_q[0] >= 10'd9 &&
      u_props.run_barriers_q[0] != '0);
  c_verify_aborted : cover property (@(posedge clk_i)
      rst_ni && u_props.followed_q[1] && u_props.run_last_q[1] >= 10'd9 && u_props.aborted[1]);
  c_g1_part_missing : cover property (@(posedge clk_i)
      rst_ni && u_props.stage_missing && const_locked_i && const_complete_i[CONST_PART_G2] &&
      u_props.stage_opcode_q == OPC_HASH_G1);
  c_hash_g1_started : cover property (@(posedge clk_i)
      rst_ni && xmd_start_valid && xmd_start.g1 && start_valid[0] &&
      start[0].routine == RT_MAP_G1);
  c_head_closed_then_drop : cover property (@(posedge clk_i)
      rst_ni && u_jobs.u_admit.stage_closed_q && desc_drop && rest_error_i);
  c_head_dropped : cover property (@(posedge clk_i) rst_ni && u_jobs.u_admit.discard);
`else
  // One VERIFY_AGG descriptor of one record, its head right after reset and its rest in the next
  // cycle, and units that take every command and answer it in the next cycle, without aborts or
  // failure reports. Every input is then fixed, so the search stays short.
  logic offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offered_q <= 1'b0;
    else if (head_valid_i) offered_q <= 1'b1;
  end

  always_comb begin
    hbv_desc_t agg;
    agg = '0;
    agg.opcode = OPC_VERIFY_AGG;
    agg.count = 16'd1;
    assume (head_valid_i == !offered_q && rest_i && !rest_error_i && desc_i == agg);
    assume (const_locked_i && const_complete_i == '1 && dst_valid_i == '1 && unit_idle_i == '1 &&
            cpl_ready_i);
    assume (start_ready_i == '1 && xmd_start_ready_i && parse_cmd_ready_i && out_ready_i);
    assume (!abort_valid_i && abort_tag_i == '0);
    assume (!dma_fail_valid_i && !parse_fail_valid_i && !leg_fail_valid_i);
    assume (dma_fail_i == '0 && parse_fail_i == '0 && leg_fail_i == '0);
    assume (barrier_valid_i == routine_q[0] && barrier_i == '0);
    assume (xmd_done_valid_i == xmd_q[0] && xmd_done_ctx_i == '0);
    assume (parse_done_valid_i == parse_q[0] && parse_done_ctx_i == '0);
    assume (page_grant_valid_i == page_q[0] && page_grant_ctx_i == '0);
    assume (!out_done_valid_i && out_done_ctx_i == '0 && !out_done_err_i);
  end

  c_verify_agg_commit : cover property (@(posedge clk_i)
      rst_ni && u_props.followed[0] && barrier_valid_i && barrier_i.ctx == '0 && !barrier_i.fail &&
      u_props.run_barriers[0] == u_props.run_last[0] &&
      u_jobs.job_q[0] == hbv_jobs_pkg::JOB_VERIFY_AGG);
`endif

endmodule

// Completion and abort checks of the job table hbv_jobs at its ports.
module hbv_jobs_props
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx  = 16,
    parameter int unsigned Indexes = RING_ENTRIES  // ring indices the testbench uses
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          desc_valid_i,
    input logic                          desc_ready_o,
    input hbv_desc_t                     desc_i,
    input logic [RING_IDX_W-1:0]         desc_index_i,
    input logic                          cpl_valid_o,
    input logic                          cpl_ready_i,
    input hbv_cpl_t                      cpl_o,
    input logic                          abort_valid_i,
    input logic [TAG_W-1:0]              abort_tag_i,
    input logic                          jobs_busy_o,
    input logic                          barrier_valid_i,
    input hbv_barrier_t                  barrier_i,
    input logic                          dma_fail_valid_i,
    input hbv_fail_t                     dma_fail_i,
    input logic                          parse_fail_valid_i,
    input hbv_fail_t                     parse_fail_i,
    input logic                          leg_fail_valid_i,
    input hbv_fail_t                     leg_fail_i,
    input logic                          out_done_valid_i,
    input hbv_out_done_t                 out_done_i,
    input logic                          budget_valid_o,
    input logic [CTX_W-1:0]              budget_ctx_o,
    input logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen_o
);

  localparam int unsigned IndexW = (Indexes > 1) ? $clog2(Indexes) : 1;

  // SHADOW STATE
  // Every descriptor taken and not yet completed, by ring index. A CHECK_G1, CHECK_G2 or
  // HASH_G2 job is followed in its context from its admission (the budget output) for as long as
  // the ports tell for certain that it has not committed. Its commit is seen at the ports when a
  // failure report of its generation, a failing barrier, the third barrier of a CHECK job or an
  // abort ends it. The second barrier of HASH_G2 ends the following without a commit, because the
  // result write that follows makes the job immune to an abort.
  logic [Indexes-1:0]              outstanding_q;
  logic [Indexes-1:0]              expect_abort_q;
  logic [Indexes-1:0]              committed_q;  // commit seen at the ports
  logic [Indexes-1:0][Indexes-1:0] committed_before_q;
  logic                            stage_valid_q;
  logic [IndexW-1:0]               stage_index_q;
  logic [TAG_W-1:0]                stage_tag_q;
  logic [7:0]                      stage_opcode_q;
  logic [NumCtx-1:0]               followed_q;
  logic [NumCtx-1:0][IndexW-1:0]   run_index_q;
  logic [NumCtx-1:0][TAG_W-1:0]    run_tag_q;
  logic [NumCtx-1:0]               run_hash_q;
  logic [NumCtx-1:0][1:0]          run_barriers_q;

  logic                            take;
  logic                            complete;
  logic [IndexW-1:0]               take_index;
  logic [IndexW-1:0]               cpl_index;
  logic                            stage_followable;
  logic                            stage_aborted;
  logic [NumCtx-1:0]               followed;
  logic [NumCtx-1:0][IndexW-1:0]   run_index;
  logic [NumCtx-1:0][TAG_W-1:0]    run_tag;
  logic [NumCtx-1:0]               run_hash;
  logic [NumCtx-1:0][1:0]          run_barriers;
  logic [NumCtx-1:0]               ends;
  logic [NumCtx-1:0]               aborted;
  logic [Indexes-1:0]              commit_now;
  logic [Indexes-1:0]              abort_now;

  assign take       = desc_valid_i && desc_ready_o;
  assign complete   = cpl_valid_o && cpl_ready_i;
  assign take_index = IndexW'(desc_index_i);
  assign cpl_index  = IndexW'(cpl_o.ring_index);

  // A staged CHECK_G1 or CHECK_G2 always passes validation, so an abort of its tag must end it.
  assign stage_followable = stage_valid_q &&
      (stage_opcode_q == OPC_CHECK_G1 || stage_opcode_q == OPC_CHECK_G2);
  assign stage_aborted = abort_valid_i && stage_followable && !budget_valid_o &&
      stage_tag_q == abort_tag_i;

  always_comb begin
    commit_now = '0;
    abort_now  = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic [GEN_W-1:0] gen;
      logic             barrier_hit;
      logic             admitted_now;

      gen = ctx_gen_o[c*GEN_W+:GEN_W];
      admitted_now = budget_valid_o && budget_ctx_o == CTX_W'(c);

      // the job admitted in the cycle before shows here first
      followed[c] = followed_q[c];
      run_index[c] = run_index_q[c];
      run_tag[c] = run_tag_q[c];
      run_hash[c] = run_hash_q[c];
      run_barriers[c] = run_barriers_q[c];
      if (admitted_now) begin
        followed[c] = stage_valid_q && (stage_followable || stage_opcode_q == OPC_HASH_G2);
        run_index[c] = stage_index_q;
        run_tag[c] = stage_tag_q;
        run_hash[c] = stage_opcode_q == OPC_HASH_G2;
        run_barriers[c] = '0;
      end

      barrier_hit = barrier_valid_i && barrier_i.ctx == CTX_W'(c);
      ends[c] = (barrier_hit && (barrier_i.fail ||
                 run_barriers[c] == (run_hash[c] ? 2'd1 : 2'd2))) ||
          (dma_fail_valid_i && dma_fail_i.ctx == CTX_W'(c) && dma_fail_i.gen == gen) ||
          (parse_fail_valid_i && parse_fail_i.ctx == CTX_W'(c) && parse_fail_i.gen == gen) ||
          (leg_fail_valid_i && leg_fail_i.ctx == CTX_W'(c) && leg_fail_i.gen == gen) ||
          (out_done_valid_i && out_done_i.ctx == CTX_W'(c) && out_done_i.gen == gen);
      aborted[c] = followed[c] && !ends[c] && abort_valid_i && run_tag[c] == abort_tag_i;

      // Every end but the second barrier of HASH_G2 commits the job in its own cycle, and so
      // does an abort.
      if (followed[c] && (aborted[c] || (ends[c] &&
          !(run_hash[c] && barrier_hit && !barrier_i.fail)))) begin
        commit_now[run_index[c]] = 1'b1;
      end
      if (aborted[c]) abort_now[run_index[c]] = 1'b1;
    end
    if (stage_aborted) begin
      commit_now[stage_index_q] = 1'b1;
      abort_now[stage_index_q]  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q      <= '0;
      expect_abort_q     <= '0;
      committed_q        <= '0;
      committed_before_q <= '0;
      stage_valid_q      <= 1'b0;
      stage_index_q      <= '0;
      stage_tag_q        <= '0;
      stage_opcode_q     <= '0;
      followed_q         <= '0;
      run_index_q        <= '0;
      run_tag_q          <= '0;
      run_hash_q         <= '0;
      run_barriers_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        followed_q[c]     <= followed[c] && !ends[c] && !aborted[c];
        run_index_q[c]    <= run_index[c];
        run_tag_q[c]      <= run_tag[c];
        run_hash_q[c]     <= run_hash[c];
        run_barriers_q[c] <= run_barriers[c] +
            2'(barrier_valid_i && barrier_i.ctx == CTX_W'(c) && run_barriers[c] != '1);
      end

      for (int unsigned i = 0; i < Indexes; i++) begin
        if (commit_now[i] && !committed_q[i]) begin
          committed_q[i]        <= 1'b1;
          committed_before_q[i] <= committed_q & outstanding_q;
        end
        if (abort_now[i]) expect_abort_q[i] <= 1'b1;
      end

      if (budget_valid_o || stage_aborted) stage_valid_q <= 1'b0;
      if (complete && stage_valid_q && cpl_index == stage_index_q) stage_valid_q <= 1'b0;
      if (take) begin
        stage_valid_q  <= 1'b1;
        stage_index_q  <= take_index;
        stage_tag_q    <= desc_i.tag;
        stage_opcode_q <= desc_i.opcode;
      end

      if (complete) begin
        outstanding_q[cpl_index]  <= 1'b0;
        expect_abort_q[cpl_index] <= 1'b0;
        committed_q[cpl_index]    <= 1'b0;
      end
      if (take) outstanding_q[take_index] <= 1'b1;
    end
  end

  logic [IndexW:0] outstanding_count;

  always_comb begin
    outstanding_count = '0;
    for (int unsigned i = 0; i < Indexes; i++) outstanding_count += (IndexW + 1)'(outstanding_q[i]);
  end

  // PROPERTIES
  // Exactly one completion for every descriptor taken, none for any other, and all of them
  // out once the table is idle. Completions follow the commits seen at the ports, and an abort
  // ends every followed job of its tag, and a staged CHECK descriptor of its tag, with ABORTED
  // (interface specification, Abort and Ordering rules). The table holds at most the contexts
  // plus four descriptors without a completion (interface specification, Rings).
  logic cpl_known;
  logic cpl_status_ok;
  logic cpl_in_order;
  logic take_fresh;

  assign cpl_known     = outstanding_q[cpl_index] && 32'(cpl_o.ring_index) < Indexes;
  assign cpl_status_ok = !expect_abort_q[cpl_index] || cpl_o.status == 8'(ST_ABORTED);
  assign cpl_in_order  = !committed_q[cpl_index] ||
      (committed_before_q[cpl_index] & committed_q & outstanding_q) == '0;
  assign take_fresh    = !outstanding_q[take_index];

`ifdef FORMAL
  f_completion_known : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_known);
  f_completion_status : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_status_ok);
  f_completion_order : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_in_order);
  f_all_completed : assert property (@(posedge clk_i)
      !rst_ni || jobs_busy_o || cpl_valid_o || outstanding_q == '0);
  f_held_bound : assert property (@(posedge clk_i)
      !rst_ni || 32'(outstanding_count) <= NumCtx + 4);
`else
  a_index_fresh : assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> take_fresh);
  a_completion_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete |-> cpl_known);
  a_completion_status : assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete |-> cpl_status_ok);
  a_completion_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete |-> cpl_in_order);
  a_all_completed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !jobs_busy_o && !cpl_valid_o |-> outstanding_q == '0);
  a_held_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_count) <= NumCtx + 4);
`endif

endmodule

// Completion and abort checks of the job table hbv_jobs at its ports.
module hbv_jobs_props
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx     = 16,
    parameter int unsigned Indexes    = RING_ENTRIES,  // ring indices the testbench uses
    parameter bit          HasPairing = 1'b1,
    parameter bit          HasG1      = 1'b1,
    parameter int unsigned NumPairs   = 128
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          head_valid_i,
    input logic                          desc_valid_i,
    input logic                          desc_ready_o,
    input logic                          desc_drop_i,
    input hbv_desc_t                     desc_i,
    input logic [RING_IDX_W-1:0]         desc_index_i,
    input logic                          cpl_valid_o,
    input logic                          cpl_ready_i,
    input hbv_cpl_t                      cpl_o,
    input logic                          abort_valid_i,
    input logic [TAG_W-1:0]              abort_tag_i,
    input logic                          jobs_busy_o,
    input logic                          const_locked_i,
    input logic [CONST_PARTS-1:0]        const_complete_i,
    input logic [DST_SLOTS-1:0]          dst_valid_i,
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
  localparam int unsigned BarrierW = 10;  // the longest VERIFY_AGG has 514 barriers

  // SHADOW STATE
  // Every descriptor taken (from its head) and not yet completed, by ring index. A passed head
  // dropped for a read error leaves the set, because its entry is read again. An admitted job is
  // followed in its context from its admission (the budget output) for as long as the ports tell for
  // certain that it has not committed. Each phase of a job that runs a routine ends with one
  // barrier, so the barriers count its phases. Its commit is seen at the ports when a failure report
  // of its generation, a failing barrier, its last barrier or an abort ends it. The second barrier
  // of HASH_G2 and HASH_G1 ends the following without a commit, because the result write that
  // follows makes the job immune to an abort.
  logic [Indexes-1:0]              outstanding_q;
  logic [Indexes-1:0]              expect_abort_q;
  logic [Indexes-1:0]              committed_q;  // commit seen at the ports
  logic [Indexes-1:0]              missing_q;  // decided while its part of the table was incomplete
  logic [Indexes-1:0][Indexes-1:0] committed_before_q;
  logic                            stage_valid_q;
  logic                            stage_live_q;  // passed every check so far
  logic                            stage_whole_q;  // rest of the entry taken
  logic [IndexW-1:0]               stage_index_q;
  logic [TAG_W-1:0]                stage_tag_q;
  logic [7:0]                      stage_opcode_q;
  logic [7:0]                      stage_kfmt_q;
  logic [15:0]                     stage_count_q;
  logic [MSG_LEN_W-1:0]            stage_msg_len_q;
  logic [7:0]                      stage_dst_slot_q;
  logic [NumCtx-1:0]               followed_q;
  logic [NumCtx-1:0][IndexW-1:0]   run_index_q;
  logic [NumCtx-1:0][TAG_W-1:0]    run_tag_q;
  logic [NumCtx-1:0]               run_hash_q;
  logic [NumCtx-1:0][BarrierW-1:0] run_last_q;  // barriers before the last one
  logic [NumCtx-1:0][BarrierW-1:0] run_barriers_q;

  logic                            take;
  logic                            complete;
  logic [IndexW-1:0]               take_index;
  logic [IndexW-1:0]               cpl_index;
  logic                            stage_checks_pass;
  logic                            stage_head_pass;
  logic                            stage_decided;
  logic                            discard;
  logic                            stage_known;
  logic [BarrierW-1:0]             stage_last;
  logic                            stage_aborted;
  logic                            stage_missing;
  logic                            stage_part_missing;
  logic                            stage_earlier_pass;
  logic [NumCtx-1:0]               followed;
  logic [NumCtx-1:0][IndexW-1:0]   run_index;
  logic [NumCtx-1:0][TAG_W-1:0]    run_tag;
  logic [NumCtx-1:0]               run_hash;
  logic [NumCtx-1:0][BarrierW-1:0] run_last;
  logic [NumCtx-1:0][BarrierW-1:0] run_barriers;
  logic [NumCtx-1:0]               ends;
  logic [NumCtx-1:0]               aborted;
  logic [Indexes-1:0]              commit_now;
  logic [Indexes-1:0]              abort_now;

  assign take       = head_valid_i;
  assign complete   = cpl_valid_o && cpl_ready_i;
  assign take_index = IndexW'(desc_index_i);
  assign cpl_index  = IndexW'(cpl_o.ring_index);

  // CHECKS AT ADMISSION
  // The descriptor checks of the interface specification (Status), on the staged fields
  // and the present DST slots and constant lock. The opcode, kfmt, count and msg_len checks are
  // decided from the head, and the others once the rest of the entry has been taken. A staged
  // descriptor that fails one is rejected at once, and one that passes waits for a context, so
  // an abort of its tag must end it.
  always_comb begin
    logic verify;
    logic hashes;
    logic [15:0] count_max;
    logic part_complete;
    logic batch_known;
    verify = stage_opcode_q inside {OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH};
    hashes = stage_opcode_q inside {
      OPC_HASH_G2, OPC_HASH_G1, OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH
    };
    count_max = (stage_opcode_q inside {OPC_VERIFY_AGG, OPC_VERIFY_BATCH}) ? 16'(NumPairs - 1) :
                                                                          16'd128;
    part_complete = (stage_opcode_q == OPC_HASH_G1) ? const_complete_i[CONST_PART_G1] :
                                                      const_complete_i[CONST_PART_G2];
    case (stage_opcode_q)
      OPC_HASH_G2, OPC_CHECK_G2: stage_known = 1'b1;
      OPC_CHECK_G1, OPC_HASH_G1: stage_known = HasG1;
      OPC_VERIFY_FAST: stage_known = HasPairing && HasG1;
      OPC_VERIFY_AGG: stage_known = HasPairing && (HasG1 || stage_kfmt_q == KFMT_AFFINE_TRUSTED);
      default: stage_known = 1'b0;
    endcase
    // A VERIFY_BATCH is checked up to its constants and not followed further, because the DRBG
    // state that decides NO_SEED is not at these ports.
    batch_known = stage_opcode_q == OPC_VERIFY_BATCH && HasPairing && HasG1;
    stage_head_pass = (stage_known || batch_known) &&
        !(verify && stage_kfmt_q > KFMT_AFFINE_TRUSTED) &&
        !(verify && (stage_count_q == '0 || stage_count_q > count_max)) &&
        !(stage_opcode_q inside {OPC_HASH_G2, OPC_HASH_G1, OPC_VERIFY_FAST} &&
          stage_msg_len_q > MSG_LEN_W'(MSG_MAX_BYTES));
    stage_earlier_pass = stage_head_pass &&
        !(hashes && (stage_dst_slot_q >= 8'(DST_SLOTS) ||
                     !dst_valid_i[stage_dst_slot_q[DST_SLOT_W-1:0]]));
    stage_part_missing = hashes && !(const_locked_i && part_complete);
    stage_checks_pass = stage_earlier_pass && !stage_part_missing && !batch_known;

    // barriers of the job but its last, one per phase with a routine (architecture document,
    // Phases)
    case (stage_opcode_q)
      OPC_HASH_G2, OPC_HASH_G1: stage_last = BarrierW'(1);
      OPC_VERIFY_FAST: stage_last = BarrierW'(9);
      OPC_VERIFY_AGG: stage_last = BarrierW'(5) + BarrierW'({stage_count_q[7:0], 2'b00});
      default: stage_last = BarrierW'(2);
    endcase
  end

  // A head is decided as it is staged, and the rest of its checks wait for the whole entry.
  assign stage_decided = stage_valid_q && stage_live_q && !budget_valid_o &&
      (stage_whole_q || !stage_head_pass);
  assign stage_aborted = abort_valid_i && stage_decided && stage_checks_pass &&
      stage_tag_q == abort_tag_i;
  assign discard = desc_drop_i && stage_valid_q && stage_live_q && stage_head_pass &&
      !stage_whole_q;

  // The staged descriptor is decided in this cycle, and the constants alone refuse it.
  assign stage_missing = stage_decided && stage_earlier_pass && stage_part_missing;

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
      run_last[c] = run_last_q[c];
      run_barriers[c] = run_barriers_q[c];
      if (admitted_now) begin
        followed[c] = stage_valid_q && stage_known;
        run_index[c] = stage_index_q;
        run_tag[c] = stage_tag_q;
        run_hash[c] = stage_opcode_q inside {OPC_HASH_G2, OPC_HASH_G1};
        run_last[c] = stage_last;
        run_barriers[c] = '0;
      end

      barrier_hit = barrier_valid_i && barrier_i.ctx == CTX_W'(c);
      ends[c] = (barrier_hit && (barrier_i.fail || run_barriers[c] == run_last[c])) ||
          (dma_fail_valid_i && dma_fail_i.ctx == CTX_W'(c) && dma_fail_i.gen == gen) ||
          (parse_fail_valid_i && parse_fail_i.ctx == CTX_W'(c) && parse_fail_i.gen == gen) ||
          (leg_fail_valid_i && leg_fail_i.ctx == CTX_W'(c) && leg_fail_i.gen == gen) ||
          (out_done_valid_i && out_done_i.ctx == CTX_W'(c) && out_done_i.gen == gen);
      aborted[c] = followed[c] && !ends[c] && abort_valid_i && run_tag[c] == abort_tag_i;

      // Every end but the second barrier of a hash commits the job in its own cycle, and so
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
      missing_q          <= '0;
      committed_before_q <= '0;
      stage_valid_q      <= 1'b0;
      stage_live_q       <= 1'b0;
      stage_whole_q      <= 1'b0;
      stage_index_q      <= '0;
      stage_tag_q        <= '0;
      stage_opcode_q     <= '0;
      stage_kfmt_q       <= '0;
      stage_count_q      <= '0;
      stage_msg_len_q    <= '0;
      stage_dst_slot_q   <= '0;
      followed_q         <= '0;
      run_index_q        <= '0;
      run_tag_q          <= '0;
      run_hash_q         <= '0;
      run_last_q         <= '0;
      run_barriers_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        followed_q[c]     <= followed[c] && !ends[c] && !aborted[c];
        run_index_q[c]    <= run_index[c];
        run_tag_q[c]      <= run_tag[c];
        run_hash_q[c]     <= run_hash[c];
        run_last_q[c]     <= run_last[c];
        run_barriers_q[c] <= run_barriers[c] +
            BarrierW'(barrier_valid_i && barrier_i.ctx == CTX_W'(c) && run_barriers[c] != '1);
      end

      for (int unsigned i = 0; i < Indexes; i++) begin
        if (commit_now[i] && !committed_q[i]) begin
          committed_q[i]        <= 1'b1;
          committed_before_q[i] <= committed_q & outstanding_q;
        end
        if (abort_now[i]) expect_abort_q[i] <= 1'b1;
      end

      if (stage_decided && !stage_checks_pass) stage_live_q <= 1'b0;
      if (stage_missing) missing_q[stage_index_q] <= 1'b1;
      if (desc_valid_i && desc_ready_o) stage_whole_q <= 1'b1;
      if (budget_valid_o || stage_aborted || discard) begin
        stage_valid_q <= 1'b0;
        stage_live_q  <= 1'b0;
      end
      if (complete && stage_valid_q && cpl_index == stage_index_q) begin
        stage_valid_q <= 1'b0;
        stage_live_q  <= 1'b0;
      end
      if (take) begin
        stage_valid_q    <= 1'b1;
        stage_live_q     <= 1'b1;
        stage_whole_q    <= 1'b0;
        stage_index_q    <= take_index;
        stage_tag_q      <= desc_i.tag;
        stage_opcode_q   <= desc_i.opcode;
        stage_kfmt_q     <= desc_i.kfmt;
        stage_count_q    <= desc_i.count;
        stage_msg_len_q  <= desc_i.msg_len;
        stage_dst_slot_q <= desc_i.dst_slot;
      end

      // A completed index leaves every snapshot, so that a later job on that index is not taken
      // for one that had to complete first.
      if (complete) begin
        outstanding_q[cpl_index]  <= 1'b0;
        expect_abort_q[cpl_index] <= 1'b0;
        committed_q[cpl_index]    <= 1'b0;
        missing_q[cpl_index]      <= 1'b0;
        for (int unsigned i = 0; i < Indexes; i++) committed_before_q[i][cpl_index] <= 1'b0;
      end
      if (discard) outstanding_q[stage_index_q] <= 1'b0;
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
  // ends every followed job of its tag, and a staged descriptor of its tag that passed its
  // checks, with ABORTED (interface specification, Abort and Ordering rules). The table holds
  // at most the contexts plus three descriptors without a completion (interface specification,
  // Rings). A descriptor decided while the part of the constant table that it reads is
  // incomplete, or while the table is unlocked, never completes OK (interface specification,
  // Constant table).
  logic cpl_known;
  logic cpl_status_ok;
  logic cpl_in_order;
  logic take_fresh;
  logic cpl_constants_ok;

  assign cpl_known     = outstanding_q[cpl_index] && 32'(cpl_o.ring_index) < Indexes;
  assign cpl_status_ok = !expect_abort_q[cpl_index] || cpl_o.status == 8'(ST_ABORTED);
  assign cpl_in_order  = !committed_q[cpl_index] ||
      (committed_before_q[cpl_index] & committed_q & outstanding_q) == '0;
  assign take_fresh    = !outstanding_q[take_index];
  assign cpl_constants_ok = !missing_q[cpl_index] || cpl_o.status == 8'(ST_NO_CONSTANTS);

`ifdef FORMAL
  f_completion_known : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_known);
  f_completion_status : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_status_ok);
  f_completion_order : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_in_order);
  f_all_completed : assert property (@(posedge clk_i)
      !rst_ni || jobs_busy_o || cpl_valid_o || outstanding_q == '0);
  f_held_bound : assert property (@(posedge clk_i)
      !rst_ni || 32'(outstanding_count) <= NumCtx + 3);
  f_no_constants : assert property (@(posedge clk_i) !rst_ni || !complete || cpl_constants_ok);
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
      32'(outstanding_count) <= NumCtx + 3);
  a_no_constants : assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete |-> cpl_constants_ok);
`endif

endmodule

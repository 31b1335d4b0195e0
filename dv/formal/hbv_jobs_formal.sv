// Proof harness of hbv_jobs at two contexts: every opcode and unknown ones, with units and a
// page allocator that answer only what was started.
module hbv_jobs_formal
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     desc_valid_i,
    input hbv_desc_t                desc_i,
    input logic                     cpl_ready_i,
    input logic                     abort_valid_i,
    input logic [TAG_W-1:0]         abort_tag_i,
    input logic                     const_locked_i,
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

  logic                          desc_ready;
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
  logic                         desc_held_q;
  hbv_desc_t                    desc_prev_q;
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
      desc_held_q <= 1'b0;
    end else begin
      if (desc_valid_i && desc_ready) index_q <= RING_IDX_W'((32'(index_q) + 1) % Indexes);
      desc_held_q <= desc_valid_i && !desc_ready;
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

  always_ff @(posedge clk_i) desc_prev_q <= desc_i;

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
    if (desc_held_q) assume (desc_valid_i && desc_i == desc_prev_q);
    if (desc_valid_i) begin
      assume (desc_i.opcode inside {OPC_CHECK_G1, OPC_CHECK_G2, OPC_HASH_G2, OPC_VERIFY_FAST,
                                    OPC_VERIFY_AGG, 8'h00});
      assume (desc_i.tag < 8'd4);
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
      .desc_valid_i       (desc_valid_i),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc_i),
      .desc_index_i       (index_q),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready_i),
      .cpl_o              (cpl),
      .abort_valid_i      (abort_valid_i),
      .abort_tag_i        (abort_tag_i),
      .jobs_busy_o        (jobs_busy),
      .const_locked_i     (const_locked_i),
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
      .ctx_gen_o          (ctx_gen)
  );

  hbv_jobs_props #(
      .NumCtx (NumCtx),
      .Indexes(Indexes)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_valid_i      (desc_valid_i),
      .desc_ready_o      (desc_ready),
      .desc_i            (desc_i),
      .desc_index_i      (index_q),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready_i),
      .cpl_o             (cpl),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .jobs_busy_o       (jobs_busy),
      .const_locked_i    (const_locked_i),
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

  // REACHED STATES
  c_aborted : cover property (@(posedge clk_i)
      rst_ni && cpl_valid && cpl.status == 8'(ST_ABORTED));
  c_check_done : cover property (@(posedge clk_i)
      rst_ni && cpl_valid && cpl.status == 8'(ST_OK));
  c_ordered : cover property (@(posedge clk_i)
      rst_ni && cpl_valid && cpl_ready_i && u_props.committed_q[cpl.ring_index[2:0]] &&
      u_props.committed_before_q[cpl.ring_index[2:0]] != '0);
  c_verify_row : cover property (@(posedge clk_i)
      rst_ni && u_props.followed_q[0] && u_props.run_last_q[0] >= 10'd9 &&
      u_props.run_barriers_q[0] != '0);
  c_verify_aborted : cover property (@(posedge clk_i)
      rst_ni && u_props.followed_q[1] && u_props.run_last_q[1] >= 10'd9 && u_props.aborted[1]);

endmodule

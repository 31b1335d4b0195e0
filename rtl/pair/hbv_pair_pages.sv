// Pair-pool page allocator: whole requests granted in arrival order, pages released by context.
module hbv_pair_pages
  import hbv_pkg::*;
#(
    parameter hbv_cfg_t Cfg = HBV_CFG_DEFAULT
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             req_valid_i,    // from the job table
    output logic                             req_ready_o,
    input  hbv_page_req_t                    req_i,          // ctx, gen, pages 1..16
    output logic                             grant_valid_o,  // one cycle, the whole request
    output hbv_done_t                        grant_o,        // ctx, gen of the granted request
    input  logic                             flush_valid_i,  // job end of that context
    input  logic [CTX_W-1:0]                 flush_ctx_i,
    output hbv_page_map_t                    page_map_o,     // per context, its pages in grant order
    output hbv_page_owner_t [POOL_PAGES-1:0] owner_o,        // per page: held, ctx, gen
    output logic [MAX_CONTEXTS-1:0]          idle_o          // context holds no page and waits for none
);

  localparam int unsigned NumContexts = Cfg.num_contexts;

  logic                                                 ready_q;
  logic            [MAX_CONTEXTS-1:0]                   waiting_q;
  logic            [MAX_CONTEXTS-1:0][       GEN_W-1:0] wait_gen_q;
  logic            [MAX_CONTEXTS-1:0][PAGE_COUNT_W-1:0] wait_pages_q;
  logic            [MAX_CONTEXTS-1:0][MAX_CONTEXTS-1:0] older_q;  // [c][d]: d waited before c
  hbv_page_owner_t [  POOL_PAGES-1:0]                   owner_q;
  hbv_page_map_t                                        map_q;
  logic            [MAX_CONTEXTS-1:0][PAGE_COUNT_W-1:0] held_count_q;  // pages of each context
  logic            [PAGE_COUNT_W-1:0]                   free_count_q;

  logic                                                 accept;
  logic            [MAX_CONTEXTS-1:0]                   flush_hit;
  logic            [MAX_CONTEXTS-1:0]                   head;
  logic                                                 head_valid;
  logic            [       CTX_W-1:0]                   head_ctx;
  logic            [       GEN_W-1:0]                   head_gen;
  logic            [PAGE_COUNT_W-1:0]                   head_pages;
  logic            [  POOL_PAGES-1:0]                   held;
  logic            [  POOL_PAGES-1:0][PAGE_COUNT_W-1:0] rank;  // free pages below this one
  logic            [  POOL_PAGES-1:0][      PAGE_W-1:0] free_page;  // k-th free page
  logic            [MAX_CONTEXTS-1:0]                   fits;
  logic                                                 grant;
  logic            [  POOL_PAGES-1:0]                   take;
  logic            [  POOL_PAGES-1:0]                   released;

  assign req_ready_o = ready_q;
  assign accept      = req_valid_i && ready_q;

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      flush_hit[c] = flush_valid_i && flush_ctx_i == CTX_W'(c);
    end
  end

  // HEAD OF THE QUEUE
  always_comb begin
    head       = '0;
    head_ctx   = '0;
    head_gen   = '0;
    head_pages = '0;
    fits       = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      head[c] = waiting_q[c] && (older_q[c] & waiting_q) == '0;
      fits[c] = wait_pages_q[c] <= free_count_q;
      head_ctx |= head[c] ? CTX_W'(c) : '0;
      head_gen |= head[c] ? wait_gen_q[c] : '0;
      head_pages |= head[c] ? wait_pages_q[c] : '0;
    end
  end

  assign head_valid = head != '0;

  // FREE PAGES
  // The free count is kept in a register, because counting the owners in the grant cycle
  // left almost no slack on the grant output.
  always_comb begin
    logic [PAGE_COUNT_W-1:0] count;
    count = '0;
    for (int unsigned p = 0; p < POOL_PAGES; p++) begin
      held[p] = owner_q[p].valid;
      rank[p] = count;
      count   = count + PAGE_COUNT_W'(!held[p]);
    end

    free_page = '0;
    for (int unsigned p = 0; p < POOL_PAGES; p++) begin
      for (int unsigned k = 0; k <= p; k++) begin
        if (!held[p] && rank[p] == PAGE_COUNT_W'(k)) free_page[k] = PAGE_W'(p);
      end
    end
  end

  // GRANT AND RELEASE
  // A flush of the head's own context withdraws it in this cycle, so it is never granted then.
  // Every context's request is compared with the free count beside the head search, which
  // keeps the comparison off the end of the grant path.
  assign grant         = (head & fits & ~flush_hit) != '0;
  assign grant_valid_o = grant;
  assign grant_o.ctx   = head_ctx;
  assign grant_o.gen   = head_gen;

  always_comb begin
    for (int unsigned p = 0; p < POOL_PAGES; p++) begin
      take[p]     = grant && !held[p] && rank[p] < head_pages;
      released[p] = held[p] && flush_hit[owner_q[p].ctx];
    end
  end

  // REQUEST STATE
  // A request taken in the cycle of a flush of its context belongs to the job being ended,
  // so it is dropped with that job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      waiting_q    <= '0;
      wait_gen_q   <= '0;
      wait_pages_q <= '0;
      older_q      <= '0;
    end else begin
      ready_q <= 1'b1;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (flush_hit[c] || (grant && head[c])) waiting_q[c] <= 1'b0;

        if (accept && req_i.ctx == CTX_W'(c) && !flush_hit[c]) begin
          waiting_q[c]    <= 1'b1;
          wait_gen_q[c]   <= req_i.gen;
          wait_pages_q[c] <= req_i.pages;
          for (int unsigned d = 0; d < NumContexts; d++) begin
            older_q[c][d] <= waiting_q[d] && d != c;
            if (d != c) older_q[d][c] <= 1'b0;
          end
        end
      end
    end
  end

  // PAGE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q      <= '0;
      map_q        <= '0;
      held_count_q <= '0;
      free_count_q <= PAGE_COUNT_W'(POOL_PAGES);
    end else begin
      free_count_q <= free_count_q - (grant ? head_pages : '0)
          + (flush_valid_i ? held_count_q[flush_ctx_i] : '0);
      if (flush_valid_i) held_count_q[flush_ctx_i] <= '0;
      if (grant) held_count_q[head_ctx] <= head_pages;

      for (int unsigned p = 0; p < POOL_PAGES; p++) begin
        if (take[p]) begin
          owner_q[p].valid <= 1'b1;
          owner_q[p].ctx   <= head_ctx;
          owner_q[p].gen   <= head_gen;
        end else if (released[p]) begin
          owner_q[p].valid <= 1'b0;
        end
      end

      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (grant && head[c]) begin
          for (int unsigned k = 0; k < POOL_PAGES; k++) begin
            map_q[c][k] <= (PAGE_COUNT_W'(k) < head_pages) ? free_page[k] : '0;
          end
        end
      end
    end
  end

  assign owner_o    = owner_q;
  assign page_map_o = map_q;

  always_comb begin
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      logic holds;
      holds = 1'b0;
      for (int unsigned p = 0; p < POOL_PAGES; p++) holds |= held[p] && owner_q[p].ctx == CTX_W'(c);
      idle_o[c] = !waiting_q[c] && !holds;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow state of the checks: arrival tickets, the pages of each grant and their count.
  logic [MAX_CONTEXTS-1:0][            31:0] ticket_q;
  logic [            31:0]                   next_ticket_q;
  logic [MAX_CONTEXTS-1:0][  POOL_PAGES-1:0] granted_q;
  logic [MAX_CONTEXTS-1:0][PAGE_COUNT_W-1:0] live_pages_q;
  logic [  POOL_PAGES-1:0]                   granted_any;
  logic                                      granted_overlap;
  int                                        live_sum;
  logic                                      oldest_granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticket_q      <= '0;
      next_ticket_q <= '0;
      granted_q     <= '0;
      live_pages_q  <= '0;
    end else begin
      if (accept) begin
        ticket_q[req_i.ctx] <= next_ticket_q;
        next_ticket_q       <= next_ticket_q + 1;
      end
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        if (flush_hit[c]) begin
          granted_q[c]    <= '0;
          live_pages_q[c] <= '0;
        end
      end
      if (grant) begin
        granted_q[head_ctx]    <= take;
        live_pages_q[head_ctx] <= head_pages;
      end
    end
  end

  always_comb begin
    granted_any     = '0;
    granted_overlap = 1'b0;
    live_sum        = 0;
    oldest_granted  = 1'b1;
    for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
      granted_overlap |= (granted_any & granted_q[c]) != '0;
      granted_any |= granted_q[c];
      live_sum += int'(live_pages_q[c]);
      if (waiting_q[c] && ticket_q[c] < ticket_q[head_ctx]) oldest_granted = 1'b0;
    end
  end

  a_one_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(head));
  a_request_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> idle_o[req_i.ctx] || flush_hit[req_i.ctx]);
  a_request_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> req_i.pages != '0 && 32'(req_i.pages) <= POOL_PAGES
          && 32'(req_i.ctx) < NumContexts);
  a_flush_beats_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && flush_hit[head_ctx] |-> !grant_valid_o && take == '0);
  a_grant_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> oldest_granted);
  a_grant_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> $countones(take) == int'(head_pages));
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take & held) == '0);
  a_owned_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !granted_overlap && granted_any == held);
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i |-> released == granted_q[flush_ctx_i] && (released & ~held) == '0);
  a_held_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(held) == live_sum && int'(free_count_q) + $countones(held) == int'(POOL_PAGES));
`endif

endmodule

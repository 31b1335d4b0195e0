// Request-order model of the pool page allocator hbv_pair_pages, checked against its ports.
module hbv_pair_pages_props
  import hbv_pkg::*;
#(
    parameter int unsigned NumCtx = 16,
    parameter int unsigned TimeW  = 16  // cycle counters, saturating
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             req_valid_i,
    input logic                             req_ready_o,
    input hbv_page_req_t                    req_i,
    input logic                             grant_valid_o,
    input hbv_done_t                        grant_o,
    input logic                             flush_valid_i,
    input logic [CTX_W-1:0]                 flush_ctx_i,
    input hbv_page_map_t                    page_map_o,
    input hbv_page_owner_t [POOL_PAGES-1:0] owner_o,
    input logic [MAX_CONTEXTS-1:0]          idle_o
);

  localparam logic [TimeW-1:0] TimeMax = '1;

  // MODEL STATE
  // Waiting requests with their age order, the pages each context holds, and the times that
  // the wait bound is measured with.
  logic [NumCtx-1:0]                    waiting_q;
  logic [NumCtx-1:0][GEN_W-1:0]         wait_gen_q;
  logic [NumCtx-1:0][PAGE_COUNT_W-1:0]  wait_pages_q;
  logic [NumCtx-1:0][NumCtx-1:0]        older_q;  // [c][d]: d waited before c
  logic [NumCtx-1:0][PAGE_COUNT_W-1:0]  held_q;
  logic [NumCtx-1:0][GEN_W-1:0]         held_gen_q;
  logic [NumCtx-1:0][TimeW-1:0]         headed_q;  // cycles at the head of the queue
  logic [NumCtx-1:0][TimeW-1:0]         hold_age_q;
  logic [TimeW-1:0]                     hold_max_q;  // H, the longest hold so far
  hbv_page_owner_t [POOL_PAGES-1:0]     owner_prev_q;
  logic                                 grant_prev_q;
  hbv_done_t                            grant_prev_data_q;
  logic                                 flush_prev_q;
  logic [CTX_W-1:0]                     flush_prev_ctx_q;
  logic                                 started_q;

  logic                                 accept;
  logic [NumCtx-1:0]                    flush_hit;
  logic [NumCtx-1:0]                    head;
  logic                                 head_valid;
  logic [CTX_W-1:0]                     head_ctx;
  logic [GEN_W-1:0]                     head_gen;
  logic [PAGE_COUNT_W-1:0]              head_pages;
  logic [PAGE_COUNT_W+4-1:0]            held_total;
  logic [PAGE_COUNT_W-1:0]              free_pages;
  logic                                 model_grant;

  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    held_total = '0;
    head       = '0;
    head_ctx   = '0;
    head_gen   = '0;
    head_pages = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      flush_hit[c] = flush_valid_i && flush_ctx_i == CTX_W'(c);
      head[c]      = waiting_q[c] && (older_q[c] & waiting_q) == '0;
      held_total   = held_total + (PAGE_COUNT_W + 4)'(held_q[c]);
      if (head[c]) begin
        head_ctx   = CTX_W'(c);
        head_gen   = wait_gen_q[c];
        head_pages = wait_pages_q[c];
      end
    end
    head_valid  = head != '0;
    free_pages  = PAGE_COUNT_W'(POOL_PAGES - 32'(held_total));
    model_grant = head_valid && head_pages <= free_pages && !flush_hit[head_ctx];
  end

  // MODEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q           <= '0;
      wait_gen_q          <= '0;
      wait_pages_q        <= '0;
      older_q             <= '0;
      held_q              <= '0;
      held_gen_q          <= '0;
      headed_q            <= '0;
      hold_age_q          <= '0;
      hold_max_q          <= '0;
      owner_prev_q        <= '0;
      grant_prev_q        <= 1'b0;
      grant_prev_data_q   <= '0;
      flush_prev_q        <= 1'b0;
      flush_prev_ctx_q    <= '0;
      started_q           <= 1'b0;
    end else begin
      started_q         <= 1'b1;
      owner_prev_q      <= owner_o;
      grant_prev_q      <= grant_valid_o;
      grant_prev_data_q <= grant_o;
      flush_prev_q      <= flush_valid_i;
      flush_prev_ctx_q  <= flush_ctx_i;

      for (int unsigned c = 0; c < NumCtx; c++) begin
        // waits and holds
        if (head[c] && headed_q[c] != TimeMax) headed_q[c] <= headed_q[c] + 1'b1;
        if (!waiting_q[c]) headed_q[c] <= '0;
        if (held_q[c] != '0 && hold_age_q[c] != TimeMax) begin
          hold_age_q[c] <= hold_age_q[c] + 1'b1;
          if (hold_age_q[c] + 1'b1 > hold_max_q) hold_max_q <= hold_age_q[c] + 1'b1;
        end

        // grant of the head, then the end of the job
        if (model_grant && head[c]) begin
          waiting_q[c]  <= 1'b0;
          held_q[c]     <= wait_pages_q[c];
          held_gen_q[c] <= wait_gen_q[c];
          hold_age_q[c] <= '0;
        end
        if (flush_hit[c]) begin
          waiting_q[c]  <= 1'b0;
          held_q[c]     <= '0;
          hold_age_q[c] <= '0;
        end

        // A request taken in the cycle of a flush of its own context ends with that job.
        if (accept && req_i.ctx == CTX_W'(c) && !flush_hit[c]) begin
          waiting_q[c]           <= 1'b1;
          wait_gen_q[c]          <= req_i.gen;
          wait_pages_q[c]        <= req_i.pages;
          for (int unsigned d = 0; d < NumCtx; d++) begin
            older_q[c][d] <= waiting_q[d] && !flush_hit[d] && d != c;
            if (d != c) older_q[d][c] <= 1'b0;
          end
        end
      end
    end
  end

  // OWNERSHIP
  // Pages of each context as the owner table shows them, and the page list in grant order.
  logic [NumCtx-1:0][PAGE_COUNT_W-1:0] owned_count;
  logic [NumCtx-1:0]                   owner_gen_ok;
  logic [NumCtx-1:0]                   map_ok;
  logic                                owner_ctx_ok;
  logic [POOL_PAGES-1:0]               owner_change_ok;

  always_comb begin
    owned_count  = '0;
    owner_gen_ok = '1;
    owner_ctx_ok = 1'b1;
    map_ok       = '1;
    for (int unsigned p = 0; p < POOL_PAGES; p++) begin
      if (owner_o[p].valid) begin
        if (32'(owner_o[p].ctx) >= NumCtx) begin
          owner_ctx_ok = 1'b0;
        end else begin
          owned_count[owner_o[p].ctx] = owned_count[owner_o[p].ctx] + 1'b1;
          if (owner_o[p].gen != held_gen_q[owner_o[p].ctx]) owner_gen_ok[owner_o[p].ctx] = 1'b0;
        end
      end
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      for (int unsigned k = 0; k < POOL_PAGES; k++) begin
        if (PAGE_COUNT_W'(k) < held_q[c]) begin
          if (!owner_o[page_map_o[c][k]].valid || owner_o[page_map_o[c][k]].ctx != CTX_W'(c))
            map_ok[c] = 1'b0;
          if (k > 0 && page_map_o[c][k] <= page_map_o[c][k-1]) map_ok[c] = 1'b0;
        end
      end
    end

    // A page changes owner only when taken by the grant of the cycle before or released by the
    // flush of its owner in the cycle before.
    for (int unsigned p = 0; p < POOL_PAGES; p++) begin
      owner_change_ok[p] = 1'b1;
      if (owner_o[p] != owner_prev_q[p]) begin
        if (owner_prev_q[p].valid) begin
          owner_change_ok[p] = !owner_o[p].valid && flush_prev_q &&
              flush_prev_ctx_q == owner_prev_q[p].ctx;
        end else begin
          owner_change_ok[p] = owner_o[p].valid && grant_prev_q &&
              owner_o[p].ctx == grant_prev_data_q.ctx && owner_o[p].gen == grant_prev_data_q.gen;
        end
      end
    end
  end

  logic [NumCtx-1:0] idle_model;
  logic              wait_in_bound;

  always_comb begin
    wait_in_bound = 1'b1;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      idle_model[c] = !waiting_q[c] && held_q[c] == '0;
      if (head[c] && (TimeW + 1)'(headed_q[c]) > (TimeW + 1)'(hold_max_q) + 1'b1) wait_in_bound = 1'b0;
    end
  end

  // PROPERTIES
  // Request order, all or nothing, and the wait bound follow the pool pages section of the
  // architecture document and VERIFY_AGG under Operations in the interface specification.
  // The wait bound is checked one head at a time: the head of the queue is granted within H + 1
  // cycles, H being the longest hold seen so far. A request that finds k older ones waiting is
  // head after at most k such spells, which gives the (k + 1)(H + 1) of the specification.
  logic check;

  assign check = rst_ni && started_q;

`ifdef FORMAL
  f_grant_head : assert property (@(posedge clk_i)
      !check || !grant_valid_o || (model_grant && grant_o.ctx == head_ctx && grant_o.gen == head_gen));
  f_grant_when_fits : assert property (@(posedge clk_i) !check || !model_grant || grant_valid_o);
  f_owned_whole : assert property (@(posedge clk_i) !check || (owned_count == held_q && owner_ctx_ok));
  f_owner_gen : assert property (@(posedge clk_i) !check || owner_gen_ok == '1);
  f_page_list : assert property (@(posedge clk_i) !check || map_ok == '1);
  f_owner_change : assert property (@(posedge clk_i) !check || owner_change_ok == '1);
  f_idle : assert property (@(posedge clk_i) !check || idle_o[NumCtx-1:0] == idle_model);
  f_wait_bound : assert property (@(posedge clk_i) !check || wait_in_bound);
`else
  a_grant_head : assert property (@(posedge clk_i) disable iff (!check)
      grant_valid_o |-> model_grant && grant_o.ctx == head_ctx && grant_o.gen == head_gen);
  a_grant_when_fits : assert property (@(posedge clk_i) disable iff (!check)
      model_grant |-> grant_valid_o);
  a_owned_whole : assert property (@(posedge clk_i) disable iff (!check)
      owned_count == held_q && owner_ctx_ok);
  a_owner_gen : assert property (@(posedge clk_i) disable iff (!check) owner_gen_ok == '1);
  a_page_list : assert property (@(posedge clk_i) disable iff (!check) map_ok == '1);
  a_owner_change : assert property (@(posedge clk_i) disable iff (!check) owner_change_ok == '1);
  a_idle : assert property (@(posedge clk_i) disable iff (!check)
      idle_o[NumCtx-1:0] == idle_model);
  a_wait_bound : assert property (@(posedge clk_i) disable iff (!check) wait_in_bound);
`endif

endmodule

// Commit order of finished jobs and the completion queue towards the host interface.
module hbv_jobs_order #(
    parameter  int unsigned Slots    = 17,
    parameter  int unsigned CplDepth = 2,
    parameter  type         entry_t  = hbv_jobs_pkg::hbv_cpl_entry_t,
    parameter  type         cpl_t    = hbv_pkg::hbv_cpl_t,
    localparam int unsigned SlotW    = $clog2(Slots)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic   [Slots-1:0] commit_i,      // slot committed in this cycle
    input  entry_t [Slots-1:0] entries_i,     // completion fields of every slot
    output logic   [Slots-1:0] open_o,        // committed, completion not yet queued
    output logic               close_o,       // completion of close_slot_o queued
    output logic   [SlotW-1:0] close_slot_o,
    output logic               cpl_valid_o,
    input  logic               cpl_ready_i,
    output cpl_t               cpl_o
);

  // AGE MATRIX
  // Commits enter the order queue oldest first, and commits of one cycle by slot index, so
  // several contexts that end together (one abort) still keep the order of later commits.
  logic   [             Slots-1:0]            due_q;  // committed, not yet in the order queue
  logic   [             Slots-1:0][Slots-1:0] before_q;  // [a][b]: a committed ahead of b
  logic   [             Slots-1:0]            open_q;
  logic   [             Slots-1:0]            oldest;
  logic                                       push;
  logic   [             SlotW-1:0]            push_slot;
  logic                                       order_ready;
  logic                                       head_valid;
  logic   [             SlotW-1:0]            head;
  logic                                       cpl_ready;
  logic   [   $clog2(Slots+1)-1:0]            order_count;
  logic   [$clog2(CplDepth+1)-1:0]            cpl_count;
  entry_t                                     head_entry;
  entry_t                                     cpl_entry;

  always_comb begin
    push_slot = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      logic ahead;
      ahead = 1'b0;
      for (int unsigned t = 0; t < Slots; t++) ahead |= due_q[t] && before_q[t][s];
      oldest[s] = due_q[s] && !ahead;
      if (oldest[s]) push_slot = SlotW'(s);
    end
  end

  assign push = |due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q    <= '0;
      before_q <= '0;
      open_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (commit_i[s]) begin
          due_q[s]  <= 1'b1;
          open_q[s] <= 1'b1;
          for (int unsigned t = 0; t < Slots; t++) begin
            before_q[s][t] <= commit_i[t] && s < t;
            if (t != s && !commit_i[t]) before_q[t][s] <= due_q[t];
          end
        end
        if (push && push_slot == SlotW'(s)) due_q[s] <= 1'b0;
        if (close_o && head == SlotW'(s)) open_q[s] <= 1'b0;
      end
    end
  end

  // ORDER QUEUE
  hbv_fifo #(
      .data_t(logic [SlotW-1:0]),
      .Depth (Slots)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (order_ready),
      .in_data_i  (push_slot),
      .out_valid_o(head_valid),
      .out_ready_i(cpl_ready),
      .out_data_o (head),
      .count_o    (order_count)
  );

  assign close_o      = head_valid && cpl_ready;
  assign close_slot_o = head;
  assign open_o       = open_q;

  // COMPLETION QUEUE
  always_comb begin
    head_entry = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (head == SlotW'(s)) head_entry = entries_i[s];
    end
  end

  hbv_fifo #(
      .data_t(entry_t),
      .Depth (CplDepth)
  ) u_completions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (head_valid),
      .in_ready_o (cpl_ready),
      .in_data_i  (head_entry),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_entry),
      .count_o    (cpl_count)
  );

  always_comb begin
    cpl_o            = '0;
    cpl_o.tag        = cpl_entry.tag;
    cpl_o.status     = 8'(cpl_entry.status);
    cpl_o.ring_index = cpl_entry.ring_index;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> order_ready);
  a_commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_i & open_q) == '0);
  a_order_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      open_q & ~due_q
  ) == int'(order_count));
  a_close_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_o |-> open_q[head] && !due_q[head]);
  a_cpl_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o == (cpl_count != '0));
`endif

endmodule

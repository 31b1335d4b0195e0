// Lane sequencer that sends the slots of one granted macro-operation in consecutive cycles.
module hbv_sched_seq
  import hbv_pkg::*;
  import hbv_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic grant_i,
    input logic [CTX_W-1:0] grant_ctx_i,
    input hbv_mop_t grant_mop_i,
    output logic free_o,  // a grant this cycle sends its first slot next cycle
    output logic active_o,
    output logic [CTX_W-1:0] ctx_o,
    output hbv_mop_t mop_o,
    output logic emit_o,
    output hbv_sched_slot_t slot_o
);

  logic                         valid_q;
  logic                         gap_q;
  logic            [SLOT_W-1:0] index_q;
  logic            [ CTX_W-1:0] ctx_q;
  hbv_mop_t                     mop_q;
  hbv_sched_slot_t              slot;
  logic                         done;

  assign slot = lane_slot(mop_q, index_q);

  // A slot whose sources share a read port is followed by one empty cycle on the lane.
  assign done = valid_q && slot.last && (gap_q || !slot.conflict);
  assign free_o = !valid_q || done;
  assign active_o = valid_q;
  assign ctx_o = ctx_q;
  assign mop_o = mop_q;
  assign emit_o = valid_q && !gap_q;
  assign slot_o = slot;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      gap_q   <= 1'b0;
      index_q <= '0;
      ctx_q   <= '0;
    end else if (grant_i) begin
      valid_q <= 1'b1;
      gap_q   <= 1'b0;
      index_q <= '0;
      ctx_q   <= grant_ctx_i;
    end else if (valid_q) begin
      if (!gap_q && slot.conflict) begin
        gap_q <= 1'b1;
      end else begin
        gap_q <= 1'b0;
        if (slot.last) valid_q <= 1'b0;
        else index_q <= index_q + 1'b1;
      end
    end
  end

  // OPERATION
  always_ff @(posedge clk_i) begin
    if (grant_i) mop_q <= grant_mop_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> free_o);
  a_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> index_q < SLOT_W'(MAX_SLOTS));
`endif

endmodule

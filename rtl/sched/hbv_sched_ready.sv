// Readiness of one context's next head, computed a cycle before the arbiters use it.
module hbv_sched_ready
  import hbv_pkg::*;
  import hbv_sched_pkg::*;
#(
    parameter int unsigned ResvWindow = 4
) (
    input hbv_mop_t head_i,
    input hbv_mop_t next_i,
    input logic head_valid_i,
    input logic next_valid_i,
    input logic pop_i,
    input logic flush_i,
    input logic [NUM_REGS-1:0] busy_i,
    input logic [NUM_REGS-1:0] src_release_i,  // write-back reaches the lane request
    input logic [NUM_REGS-1:0] leg_release_i,  // write-back lands by the read at the macros
    input logic [NUM_REGS-1:0] dst_release_i,  // write-back lands by the grant
    input logic [NUM_FLAGS-1:0] flag_pending_i,
    input logic [LB_SLOTS-1:0] lb_ok_i,
    input logic store_pending_i,
    input logic quiet_i,  // nothing in flight for a barrier
    input logic [NUM_BANKS-1:0] claim_i,
    input logic [NUM_BANKS-1:0][ResvWindow-1:0] resv_i,
    output logic ready_mul_o,
    output logic ready_lin_o,
    output logic depend_lin_o,  // linear head ready but for its banks
    output logic ready_leg_o,
    output logic ready_barrier_o,
    output logic [NUM_REGS-1:0] head_dst_mask_o,
    output logic [NUM_BANKS-1:0] head_banks_o,
    output logic [1:0] head_flag_writes_o
);

  // The checks below take whole operations and slots and each reads only some of the fields.
  /* verilator lint_off UNUSEDSIGNAL */

  typedef struct packed {
    logic mul;
    logic lin;
    logic depend_lin;
    logic leg;
    logic barrier;
  } ready_t;

  function automatic logic [NUM_BANKS-1:0] dst_banks(hbv_mop_t mop);
    hbv_mop_info_t                    info;
    logic          [   NUM_BANKS-1:0] result;
    logic          [OPND_INDEX_W-1:0] upper;
    info   = mop_info(mop.op);
    upper  = mop.dst.index + 1'b1;
    result = '0;
    if (info.writes_reg && mop.dst.space == SPACE_REG) begin
      result[mop.dst.index[BANK_W-1:0]] = 1'b1;
      if (info.dst_pair) result[upper[BANK_W-1:0]] = 1'b1;
    end
    return result;
  endfunction

  function automatic ready_t evaluate(
      hbv_mop_t mop, logic valid, logic [NUM_REGS-1:0] src_row, logic [NUM_REGS-1:0] leg_row,
      logic [NUM_REGS-1:0] dst_row,
      logic [NUM_FLAGS-1:0] flag_pending, logic [LB_SLOTS-1:0] lb_ok, logic store_pending,
      logic quiet, logic [NUM_BANKS-1:0] claim, logic [NUM_BANKS-1:0][ResvWindow-1:0] resv);
    hbv_mop_info_t                      info;
    ready_t                             result;
    hbv_sched_slot_t                    low;
    hbv_sched_slot_t                    high;
    logic                               regs_ok;
    logic                               leg_regs_ok;
    logic                               flags_ok;
    logic                               load_ok;
    logic                               bank_ok;
    logic            [OPND_INDEX_W-1:0] upper;
    logic            [   LB_SLOT_W-1:0] lb_slot;
    logic            [   LB_SLOT_W-1:0] lb_slot_upper;
    logic                               fp2;
    logic                               is_load;
    info = mop_info(mop.op);
    fp2 = mop_is_fp2(mop.op);
    upper = mop.dst.index + 1'b1;
    lb_slot = mop.src_a.index[LB_SLOT_W-1:0];
    lb_slot_upper = lb_slot + 1'b1;
    is_load = mop.op inside {MOP_LOAD, MOP_FP2_LOAD};

    // registers
    regs_ok = ((mop_src_mask(mop) & src_row) | (mop_dst_mask(mop) & dst_row)) == '0;
    leg_regs_ok = ((mop_src_mask(mop) & leg_row) | (mop_dst_mask(mop) & dst_row)) == '0;

    // flags
    flags_ok = !(info.reads_flag_a && flag_pending[mop.flag_a]) &&
        !(info.reads_flag_b && flag_pending[mop.flag_b]) &&
        !(mop_writes_flag(mop) && flag_pending[mop.flag_dst]);

    // load buffer and pair store
    load_ok = 1'b1;
    if (is_load && mop.src_a.space == SPACE_LB)
      load_ok = lb_ok[lb_slot] && (!fp2 || lb_ok[lb_slot_upper]);
    if (is_load && mop.src_a.space == SPACE_PAIR) load_ok = !store_pending;

    // bank write slots against the multiply write record
    low = lin_slot(mop, 2'd0);
    high = lin_slot(mop, 2'd1);
    bank_ok = 1'b1;
    if (info.writes_reg && mop.dst.space == SPACE_REG) begin
      if (resv[mop.dst.index[BANK_W-1:0]][2'(low.conflict)]) bank_ok = 1'b0;
      if (fp2 && resv[upper[BANK_W-1:0]][2'd1+2'(low.conflict)+2'(high.conflict)]) bank_ok = 1'b0;
    end

    result = '0;
    result.mul = valid && info.lane == LANE_MUL && regs_ok && flags_ok &&
        (dst_banks(mop) & claim) == '0;
    result.depend_lin = valid && info.lane == LANE_LIN && regs_ok && flags_ok && load_ok;
    result.lin = result.depend_lin && bank_ok;
    result.leg = valid && info.lane == LANE_LEG && leg_regs_ok;
    result.barrier = valid && info.barrier && quiet;
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  ready_t                 head_ready;
  ready_t                 next_ready;
  ready_t                 ready;
  logic   [ NUM_REGS-1:0] src_busy;
  logic   [ NUM_REGS-1:0] leg_busy;
  logic   [ NUM_REGS-1:0] dst_busy;
  logic   [ NUM_REGS-1:0] head_dst_mask;
  logic   [NUM_FLAGS-1:0] head_flag_hot;
  logic                   head_load_lb;
  logic                   head_store;

  assign src_busy = busy_i & ~src_release_i;
  assign leg_busy = busy_i & ~leg_release_i;
  assign dst_busy = busy_i & ~dst_release_i;
  assign head_dst_mask = mop_dst_mask(head_i);
  assign head_load_lb = head_i.op inside {MOP_LOAD, MOP_FP2_LOAD} && head_i.src_a.space == SPACE_LB;
  assign head_store = head_i.op inside {MOP_STORE, MOP_FP2_STORE};

  always_comb begin
    head_flag_hot = '0;
    if (mop_writes_flag(head_i)) head_flag_hot[head_i.flag_dst] = 1'b1;
  end

  // The next entry is checked as if the head had issued this cycle: it also waits on the
  // head's destinations, flag and load-buffer slots, which reach the tables only next cycle.
  assign head_ready = evaluate(
      head_i,
      head_valid_i,
      src_busy,
      leg_busy,
      dst_busy,
      flag_pending_i,
      lb_ok_i,
      store_pending_i,
      quiet_i,
      claim_i,
      resv_i
  );
  assign next_ready = evaluate(
      next_i,
      next_valid_i,
      src_busy | head_dst_mask,
      leg_busy | head_dst_mask,
      dst_busy | head_dst_mask,
      flag_pending_i | head_flag_hot,
      head_load_lb ? '0 : lb_ok_i,
      store_pending_i || head_store,
      1'b0,
      claim_i,
      resv_i
  );

  assign ready = flush_i ? '0 : (pop_i ? next_ready : head_ready);

  assign ready_mul_o = ready.mul;
  assign ready_lin_o = ready.lin;
  assign depend_lin_o = ready.depend_lin;
  assign ready_leg_o = ready.leg;
  assign ready_barrier_o = ready.barrier;
  assign head_dst_mask_o = head_dst_mask;
  assign head_banks_o = dst_banks(head_i);
  assign head_flag_writes_o = mop_flag_writes(head_i);

endmodule

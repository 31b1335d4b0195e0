// G1 unit: key screen, decompression, subgroup check, aggregation, batch key scaling and outputs.
module hbv_g1
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;
  import hbv_g1_microcode_pkg::*;
#(
    parameter hbv_cfg_t Cfg     = HBV_CFG_DEFAULT,
    parameter type      start_t = hbv_start_t,
    parameter type      push_t  = hbv_mop_push_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         start_valid_i,
    output logic                                         start_ready_o,
    input  start_t                                       start_i,
    input  logic                                         flush_valid_i,
    input  logic            [                 CTX_W-1:0] flush_ctx_i,
    output logic            [          MAX_CONTEXTS-1:0] idle_o,
    output logic                                         mop_valid_o,
    output push_t                                        mop_o,
    input  logic            [          MAX_CONTEXTS-1:0] mop_space_i,
    input  logic            [MAX_CONTEXTS*NUM_FLAGS-1:0] flags_i,
    input  logic            [          MAX_CONTEXTS-1:0] flag_busy_i,
    input  logic            [ MAX_CONTEXTS*LB_SLOTS-1:0] lb_valid_i,
    input  hbv_page_map_t                                page_map_i,
    // scalars of batch verification
    input  logic                                         scalar_valid_i,
    input  hbv_scalar_rsp_t                              scalar_i
);

  // MICROCODE
  localparam hbv_seq_word_t G1Rom[ROM_WORDS] = g1_rom_table();

  // ENTRY POINTS
  function automatic logic [PC_W-1:0] entry(hbv_routine_e routine, logic affine);
    case (routine)
      RT_G1_SCREEN: return PC_W'(affine ? L_SCREEN_A : L_SCREEN);
      RT_G1_DECOMP: return PC_W'(L_DECOMP);
      RT_G1_SUBGROUP: return PC_W'(L_SUBGROUP);
      RT_G1_AGGREGATE: return PC_W'(affine ? L_AGG_A : L_AGG_C);
      RT_G1_AFFINE: return PC_W'(L_AFFINE);
      RT_G1_PAIR_KEY: return PC_W'(affine ? L_PAIR_KEY_A : L_PAIR_KEY_C);
      RT_G1_HASH_OUT: return PC_W'(L_HASH_OUT);
      RT_G1_BATCH_KEY: return PC_W'(L_BATCH_KEY);
      default: return PC_W'(L_END);
    endcase
  endfunction

  // SEQUENCER
  logic [      PC_W-1:0] rom_addr;
  logic [EXP_ADDR_W-1:0] exp_addr;

  // The deepest call path holds eight return entries: aggregation tree levels 6 to 3, a block of
  // keys, the key's subgroup check, the ladder and its doubling.
  hbv_seq_core #(
      .Cfg          (Cfg),
      .start_t      (start_t),
      .push_t       (push_t),
      .StackDepth   (8),
      .HasScalar    (1'b1),
      .ScalarWindowW(ScalarWindow),
      .ScalarStride (ScalarStride)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (start_valid_i),
      .start_ready_o (start_ready_o),
      .start_i       (start_i),
      .start_pc_i    (entry(start_i.routine, start_i.kfmt_affine)),
      .flush_valid_i (flush_valid_i),
      .flush_ctx_i   (flush_ctx_i),
      .idle_o        (idle_o),
      .rom_addr_o    (rom_addr),
      .rom_data_i    (hbv_seq_instr_t'(G1Rom[rom_addr])),
      .exp_addr_o    (exp_addr),
      .exp_entry_i   (hbv_exp_rom(exp_addr)),
      .mop_valid_o   (mop_valid_o),
      .mop_o         (mop_o),
      .mop_space_i   (mop_space_i),
      .flags_i       (flags_i),
      .flag_busy_i   (flag_busy_i),
      .lb_valid_i    (lb_valid_i),
      .page_map_i    (page_map_i),
      .scalar_valid_i(scalar_valid_i),
      .scalar_i      (scalar_i)
  );

  if (L_END > 2 ** PC_W) begin : g_rom_size
    $error("G1 microcode does not fit the program counter");
  end

  if (ScalarTable + ScalarStride * (2 ** ScalarWindow - 1) + 3 > NUM_REGS) begin : g_table_size
    $error("the window table of the batch key does not fit the registers");
  end

  if (HASH_G1_IMAGE0 != 32'(AX1.index)) begin : g_image0
    $error("the hash output expects image 0 in the first operand of the addition");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The simulator's table is compared with run-time calls of the microcode function.
  initial begin
    for (int unsigned a = 0; a < ROM_WORDS; a++) begin
      a_table_word : assert (G1Rom[a] == hbv_seq_word_t'(g1_rom(PC_W'(a))));
    end
  end

  // Shadow state of each context: the routine and pair of its start, and the level coordinates
  // that differ from the empty point (0 : 1 : 0), from the moves the unit has mop_o.mop.
  localparam int unsigned KeySlots = LB_SLOTS - KeySlot;
  localparam int unsigned TreeKeys = 8 << (Levels - 3);  // blocks of eight under levels 3 to 6

  hbv_routine_e                   shadow_routine_q[MAX_CONTEXTS];
  logic         [PAIR_SLOT_W-1:0] shadow_pair_q   [MAX_CONTEXTS];
  logic         [   3*Levels-1:0] level_used_q    [MAX_CONTEXTS];
  logic         [   3*Levels-1:0] level_hit;
  logic         [   3*Levels-1:0] level_clean;
  logic         [PAIR_SLOT_W-1:0] store_slot;

  assign store_slot = hbv_pair_slot(mop_o.ctx, shadow_pair_q[mop_o.ctx], page_map_i);
  always_comb begin
    for (int unsigned l = 0; l < Levels; l++) begin
      level_hit[3*l]     = mop_o.mop.dst == level_x(l);
      level_hit[3*l+1]   = mop_o.mop.dst == level_y(l);
      level_hit[3*l+2]   = mop_o.mop.dst == level_z(l);
      level_clean[3*l]   = mop_o.mop.op == MOP_MOV && mop_o.mop.src_a == K_ZERO;
      level_clean[3*l+1] = mop_o.mop.op == MOP_MOV && mop_o.mop.src_a == K_ONE;
      level_clean[3*l+2] = mop_o.mop.op == MOP_MOV && mop_o.mop.src_a == K_ZERO;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < MAX_CONTEXTS; c++) begin
        shadow_routine_q[c] <= RT_G1_SCREEN;
        shadow_pair_q[c] <= '0;
        level_used_q[c] <= '0;
      end
    end else begin
      if (start_valid_i && start_ready_o) begin
        shadow_routine_q[start_i.ctx] <= start_i.routine;
        shadow_pair_q[start_i.ctx] <= start_i.pair;
      end
      if (mop_valid_o) begin
        level_used_q[mop_o.ctx] <= (level_used_q[mop_o.ctx] & ~level_hit) |
            (level_hit & ~level_clean);
      end
    end
  end

  a_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> start_i.routine inside {RT_G1_SCREEN, RT_G1_DECOMP, RT_G1_SUBGROUP,
                                                RT_G1_AGGREGATE, RT_G1_AFFINE, RT_G1_PAIR_KEY,
                                                RT_G1_HASH_OUT, RT_G1_BATCH_KEY});
  a_key_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine inside {RT_G1_SCREEN, RT_G1_AGGREGATE} |->
      start_i.count != '0);
  a_tree_keys :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine == RT_G1_AGGREGATE |-> 32'(start_i.count) <= TreeKeys);
  a_pair_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine inside {RT_G1_AFFINE, RT_G1_PAIR_KEY, RT_G1_BATCH_KEY} |->
      32'(start_i.pair) < Cfg.num_pairs);

  // key slots
  a_key_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && mop_o.mop.src_a.space == SPACE_LB |->
      32'(mop_o.mop.src_a.index) >= KeySlot && 32'(mop_o.mop.src_a.index) < KeySlot + KeySlots);
  a_key_slot_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o |-> mop_o.mop.src_b.space != SPACE_LB && mop_o.mop.dst.space != SPACE_LB);

  // Every level is back at (0 : 1 : 0) when an aggregation completes.
  a_levels_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && mop_o.mop.op == MOP_DONE && shadow_routine_q[mop_o.ctx] == RT_G1_AGGREGATE |->
      level_used_q[mop_o.ctx] == '0);

  // Only the routines that store P write the pair store, and only into the pair of their start.
  a_pair_store_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && mop_o.mop.dst.space == SPACE_PAIR |->
      shadow_routine_q[mop_o.ctx] inside {RT_G1_AFFINE, RT_G1_PAIR_KEY, RT_G1_BATCH_KEY});
  a_pair_store_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && mop_o.mop.dst.space == SPACE_PAIR |->
      mop_o.mop.dst.index[OPND_INDEX_W-1:4] == store_slot);

  // The batch key alone reads the pair store, P of the pair of its start, and no load buffer.
  a_pair_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && mop_o.mop.src_a.space == SPACE_PAIR |->
      shadow_routine_q[mop_o.ctx] == RT_G1_BATCH_KEY && mop_o.mop.op == MOP_LOAD &&
      mop_o.mop.src_a.index[OPND_INDEX_W-1:4] == store_slot &&
      32'(mop_o.mop.src_a.index[3:0]) inside {PW_PX, PW_PY});
  a_batch_key_lb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && shadow_routine_q[mop_o.ctx] == RT_G1_BATCH_KEY |->
      mop_o.mop.src_a.space != SPACE_LB);

  // Only the hash output writes result words, x and y.
  a_out_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mop_valid_o && mop_o.mop.dst.space == SPACE_OUT |->
      shadow_routine_q[mop_o.ctx] == RT_G1_HASH_OUT && 32'(mop_o.mop.dst.index) < 2);
`endif

endmodule

// G2 unit: signature checks, cofactor clearing of hashes, and trusted keys in builds without G1.
module hbv_g2
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;
  import hbv_g2_microcode_pkg::*;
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
  localparam hbv_seq_word_t G2Rom[ROM_WORDS] = g2_rom_table();

  // ENTRY POINTS
  function automatic logic [PC_W-1:0] entry(hbv_routine_e routine);
    case (routine)
      RT_G2_SCREEN: return PC_W'(L_SCREEN);
      RT_G2_DECOMP: return PC_W'(L_DECOMP_JOB);
      RT_G2_SUBGROUP: return PC_W'(L_SIG_CHECK);
      RT_G2_SIG_PAIR: return PC_W'(L_SIG_PAIR);
      RT_G2_CLEAR_PAIR: return PC_W'(L_HASH_PAIR);
      RT_G1_PAIR_KEY: return PC_W'(L_KEY_PAIR);
      RT_G1_SCREEN: return PC_W'(L_KEY_SCREEN);
      RT_G2_SCREEN_N: return PC_W'(L_SCREEN_N);
      RT_G2_BATCH_CHECK: return PC_W'(L_BATCH_CHECK);
      RT_G2_BATCH_INIT: return PC_W'(L_BATCH_INIT);
      RT_G2_BATCH_SIG: return PC_W'(L_BATCH_SIG);
      RT_G2_BATCH_SUM: return PC_W'(L_BATCH_SUM);
      default: return PC_W'(L_HASH_OUT);
    endcase
  endfunction

  // SEQUENCER
  logic [      PC_W-1:0] rom_addr;
  logic [EXP_ADDR_W-1:0] exp_addr;

  // The deepest call path, cofactor clearing to the ladder, its addition of the base and the
  // complete addition, holds four return entries.
  hbv_seq_core #(
      .Cfg          (Cfg),
      .start_t      (start_t),
      .push_t       (push_t),
      .StackDepth   (4),
      .HasScalar    (1'b1),
      .ScalarWindowW(ScalarWindow),
      .ScalarStride (TableStride)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (start_valid_i),
      .start_ready_o (start_ready_o),
      .start_i       (start_i),
      .start_pc_i    (entry(start_i.routine)),
      .flush_valid_i (flush_valid_i),
      .flush_ctx_i   (flush_ctx_i),
      .idle_o        (idle_o),
      .rom_addr_o    (rom_addr),
      .rom_data_i    (hbv_seq_instr_t'(G2Rom[rom_addr])),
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
    $error("G2 microcode does not fit the program counter");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The simulator's table is compared with run-time calls of the microcode function.
  initial begin
    for (int unsigned a = 0; a < ROM_WORDS; a++) begin
      a_table_word : assert (G2Rom[a] == hbv_seq_word_t'(g2_rom(PC_W'(a))));
    end
  end

  a_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> start_i.routine inside {RT_G2_CLEAR_OUT, RT_G2_SCREEN, RT_G2_DECOMP,
                                                RT_G2_SUBGROUP, RT_G2_SIG_PAIR, RT_G2_CLEAR_PAIR,
                                                RT_G1_PAIR_KEY, RT_G1_SCREEN, RT_G2_SCREEN_N,
                                                RT_G2_BATCH_CHECK, RT_G2_BATCH_INIT,
                                                RT_G2_BATCH_SIG, RT_G2_BATCH_SUM});
  a_screen_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine inside {RT_G2_SCREEN_N, RT_G1_SCREEN} |->
      start_i.count != '0);
  a_batch_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine inside {RT_G2_BATCH_CHECK, RT_G2_BATCH_SIG} |->
      32'(start_i.pair) < Cfg.num_pairs);
  a_key_trusted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine inside {RT_G1_PAIR_KEY, RT_G1_SCREEN} |->
      start_i.kfmt_affine);
`endif

endmodule

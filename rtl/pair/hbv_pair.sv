// Pairing unit: Miller loop shared by every pair of a job, final exponentiation and the test for one.
module hbv_pair
  import hbv_pkg::*;
  import hbv_seq_pkg::*;
  import hbv_exp_rom_pkg::*;
  import hbv_pair_microcode_pkg::*;
#(
    parameter hbv_cfg_t Cfg     = HBV_CFG_DEFAULT,
    parameter type      start_t = hbv_start_t,
    parameter type      push_t  = hbv_mop_push_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_valid_i,
    output logic                                          start_ready_o,
    input  start_t                                        start_i,
    input  logic                                          flush_valid_i,
    input  logic            [                 CTX_W-1:0]  flush_ctx_i,
    output logic            [          MAX_CONTEXTS-1:0]  idle_o,
    output logic                                          mop_valid_o,
    output push_t                                         mop_o,
    input  logic            [          MAX_CONTEXTS-1:0]  mop_space_i,
    input  logic            [MAX_CONTEXTS*NUM_FLAGS-1:0]  flags_i,
    input  logic            [          MAX_CONTEXTS-1:0]  flag_busy_i,
    input  logic            [ MAX_CONTEXTS*LB_SLOTS-1:0]  lb_valid_i,
    input  logic                                          page_req_valid_i,
    output logic                                          page_req_ready_o,
    input  hbv_page_req_t                                 page_req_i,
    output logic                                          page_grant_valid_o,
    output hbv_done_t                                     page_grant_o,
    output hbv_page_map_t                                 page_map_o,
    output hbv_page_owner_t [            POOL_PAGES-1:0]  page_owner_o
);

  // MICROCODE
  localparam hbv_seq_word_t PairRom[ROM_WORDS] = pair_rom_table();

  // SEQUENCER
  logic          [      PC_W-1:0] rom_addr;
  logic          [EXP_ADDR_W-1:0] exp_addr;
  logic          [MAX_CONTEXTS-1:0] core_idle;
  logic          [MAX_CONTEXTS-1:0] pages_idle;
  hbv_page_map_t                  page_map;

  // The deepest call path, an Fp12 product of the power of x in the hard part, holds two return
  // entries.
  hbv_seq_core #(
      .Cfg       (Cfg),
      .start_t   (start_t),
      .push_t    (push_t),
      .StackDepth(2)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_i      (start_i),
      .start_pc_i   (pair_entry(start_i.routine)),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .idle_o       (core_idle),
      .rom_addr_o   (rom_addr),
      .rom_data_i   (hbv_seq_instr_t'(PairRom[rom_addr])),
      .exp_addr_o   (exp_addr),
      .exp_entry_i  (hbv_exp_rom(exp_addr)),
      .mop_valid_o  (mop_valid_o),
      .mop_o        (mop_o),
      .mop_space_i  (mop_space_i),
      .flags_i      (flags_i),
      .flag_busy_i  (flag_busy_i),
      .lb_valid_i   (lb_valid_i),
      .page_map_i   (page_map),
      .scalar_valid_i(1'b0),
      .scalar_i      ('0)
  );

  // POOL PAGES
  hbv_pair_pages #(
      .Cfg(Cfg)
  ) u_pages (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (page_req_valid_i),
      .req_ready_o  (page_req_ready_o),
      .req_i        (page_req_i),
      .grant_valid_o(page_grant_valid_o),
      .grant_o      (page_grant_o),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .page_map_o   (page_map),
      .owner_o      (page_owner_o),
      .idle_o       (pages_idle)
  );

  assign page_map_o = page_map;
  assign idle_o = core_idle & pages_idle;

  // ASSERTIONS
  if (L_END > 2 ** PC_W) begin : g_rom_size
    $error("pairing microcode does not fit the program counter");
  end

`ifndef SYNTHESIS
  // The simulator's table is compared with run-time calls of the microcode function.
  initial begin
    for (int unsigned a = 0; a < ROM_WORDS; a++) begin
      a_table_word : assert (PairRom[a] == hbv_seq_word_t'(pair_rom(PC_W'(a))));
    end
  end

  a_routine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> start_i.routine inside {RT_PAIR_MILLER, RT_PAIR_FINAL});
  a_pair_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_i.routine == RT_PAIR_MILLER |->
      start_i.count != '0 && 32'(start_i.count) <= Cfg.num_pairs);
`endif

endmodule

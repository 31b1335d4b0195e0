// Descriptor checks of one reduced build, with every unit failing the first command it takes.
module tb_jobs_build #(
    parameter hbv_pkg::hbv_cfg_t Cfg = hbv_pkg::HBV_CFG_NO_PAIRING,
    parameter int unsigned Descriptors = 400
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);
  import hbv_pkg::*;
  import tb_jobs_ref_pkg::*;

  localparam hbv_status_e FailStatus = ST_NOT_IN_SUBGROUP;

  logic desc_valid, desc_ready;
  hbv_desc_t desc;
  logic [RING_IDX_W-1:0] desc_index;
  logic cpl_valid;
  hbv_cpl_t cpl;
  logic jobs_busy;
  logic [3:0] start_valid;
  hbv_start_t start[4];
  logic barrier_valid;
  hbv_barrier_t barrier;
  logic xmd_start_valid, parse_cmd_valid, out_valid;
  hbv_xmd_start_t xmd_start;
  hbv_parse_cmd_t parse_cmd;
  hbv_out_req_t   out_req;
  logic dma_fail_valid, parse_fail_valid;
  hbv_fail_t dma_fail, parse_fail;
  logic [DST_SLOTS-1:0] dst_valid = 8'b0111_1111;

  hbv_jobs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i(desc),
      .desc_index_i(desc_index),
      .cpl_valid_o(cpl_valid),
      .cpl_ready_i(1'b1),
      .cpl_o(cpl),
      .abort_valid_i(1'b0),
      .abort_tag_i('0),
      .jobs_busy_o(jobs_busy),
      .const_locked_i(1'b1),
      .dst_valid_i(dst_valid),
      .log_valid_o(),
      .log_code_o(),
      .log_info_o(),
      .map_start_valid_o(start_valid[0]),
      .map_start_ready_i(1'b1),
      .map_start_o(start[0]),
      .g2_start_valid_o(start_valid[1]),
      .g2_start_ready_i(1'b1),
      .g2_start_o(start[1]),
      .g1_start_valid_o(start_valid[2]),
      .g1_start_ready_i(1'b1),
      .g1_start_o(start[2]),
      .pair_start_valid_o(start_valid[3]),
      .pair_start_ready_i(1'b1),
      .pair_start_o(start[3]),
      .barrier_valid_i(barrier_valid),
      .barrier_ready_o(),
      .barrier_i(barrier),
      .dma_fail_valid_i(dma_fail_valid),
      .dma_fail_i(dma_fail),
      .parse_fail_valid_i(parse_fail_valid),
      .parse_fail_i(parse_fail),
      .leg_fail_valid_i(1'b0),
      .leg_fail_i('0),
      .xmd_start_valid_o(xmd_start_valid),
      .xmd_start_ready_i(1'b1),
      .xmd_start_o(xmd_start),
      .xmd_done_valid_i(1'b0),
      .xmd_done_i('0),
      .parse_cmd_valid_o(parse_cmd_valid),
      .parse_cmd_ready_i(1'b1),
      .parse_cmd_o(parse_cmd),
      .parse_done_valid_i(1'b0),
      .parse_done_i('0),
      .record_msg_valid_i(1'b0),
      .record_msg_i('0),
      .out_valid_o(out_valid),
      .out_ready_i(1'b1),
      .out_o(out_req),
      .out_done_valid_i(1'b0),
      .out_done_i('0),
      .page_req_valid_o(),
      .page_req_ready_i(1'b1),
      .page_req_o(),
      .page_grant_valid_i(1'b0),
      .page_grant_i('0),
      .budget_valid_o(),
      .budget_ctx_o(),
      .budget_bytes_o(),
      .flush_valid_o(),
      .flush_ctx_o(),
      .sched_idle_i('1),
      .orf_idle_i('1),
      .fmul_idle_i('1),
      .dma_idle_i('1),
      .parse_idle_i('1),
      .xmd_idle_i('1),
      .map_idle_i('1),
      .g2_idle_i('1),
      .g1_idle_i('1),
      .pair_idle_i('1),
      .ctx_gen_o()
  );

  // FAILING UNITS
  // Each command is answered in the next cycle by a failure of its job. Only one start
  // is issued per cycle, so one barrier port is enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_valid <= 1'b0;
      dma_fail_valid <= 1'b0;
      parse_fail_valid <= 1'b0;
    end else begin
      barrier_valid <= |start_valid;
      for (int u = 0; u < 4; u++) begin
        if (start_valid[u]) barrier <= '{ctx: start[u].ctx, fail: 1'b1, status: FailStatus};
      end
      dma_fail_valid <= xmd_start_valid;
      dma_fail <= '{ctx: xmd_start.ctx, gen: xmd_start.gen, status: FailStatus};
      parse_fail_valid <= parse_cmd_valid;
      parse_fail <= '{ctx: parse_cmd.ctx, gen: parse_cmd.gen, status: FailStatus};
    end
  end

  // DESCRIPTORS AND COMPLETIONS
  hbv_status_e expected[int];
  int sent = 0;
  bit taken = 0;
  int received = 0;

  function automatic hbv_desc_t random_desc();
    hbv_desc_t d = '0;
    d.opcode = 8'($urandom_range(6, 0));
    d.tag = 8'($urandom);
    d.kfmt = 8'($urandom_range(2, 0));
    d.count = 16'($urandom_range(130, 0));
    d.msg_len = $urandom_range(7, 0) == 0 ? 16'd4097 : 16'($urandom_range(4096, 0));
    d.dst_slot = 8'($urandom_range(8, 0));
    return d;
  endfunction

  initial begin
    errors_o = 0;
    done_o = 0;
    desc_valid = 0;
    desc = '0;
    desc_index = '0;
    @(posedge rst_ni);
    while (sent < Descriptors || desc_valid) begin
      @(negedge clk_i);
      if (taken) begin
        desc_valid = 0;
        taken = 0;
      end
      if (!desc_valid && sent < Descriptors) begin
        desc = random_desc();
        desc_index = RING_IDX_W'(sent % RING_ENTRIES);
        desc_valid = 1;
      end
      #1;
      if (desc_valid && desc_ready) begin
        expected[sent%RING_ENTRIES] = validate(Cfg, desc, 1'b1, dst_valid);
        if (expected[sent%RING_ENTRIES] == ST_OK) expected[sent%RING_ENTRIES] = FailStatus;
        sent++;
        taken = 1;
      end
    end
    desc_valid = 0;
    wait (received == Descriptors);
    repeat (20) @(posedge clk_i);
    if (jobs_busy) begin
      errors_o++;
      $display("ERROR build check: job table still busy");
    end
    done_o = 1;
  end

  always @(negedge clk_i) begin
    if (cpl_valid) begin
      int index;
      index = int'(cpl.ring_index);
      if (!expected.exists(index)) begin
        errors_o++;
        $display("ERROR build check: completion for ring index %0d", index);
      end else begin
        if (cpl.status != 8'(expected[index])) begin
          errors_o++;
          if (errors_o < 10)
            $display(
                "ERROR build check: ring index %0d status %0d, expected %s",
                index,
                cpl.status,
                expected[index].name()
            );
        end
        expected.delete(index);
      end
      received++;
    end
  end

endmodule

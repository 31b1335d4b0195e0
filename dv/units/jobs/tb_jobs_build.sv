// Descriptor checks and job flow of one reduced build, with units that fail some of their commands.
module tb_jobs_build #(
    parameter hbv_pkg::hbv_cfg_t Cfg = hbv_pkg::HBV_CFG_NO_PAIRING,
    parameter int unsigned Descriptors = 400,
    parameter int unsigned FailPerMille = 30,
    parameter logic [hbv_pkg::CONST_PARTS-1:0] ConstComplete = '1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
  import tb_jobs_ref_pkg::*;

  localparam hbv_status_e FailStatus = ST_NOT_IN_SUBGROUP;
  localparam int unsigned UnitG2 = 1;
  localparam int unsigned UnitG1 = 2;
  localparam int unsigned UnitPair = 3;

  logic head_valid, desc_valid, desc_ready, desc_drop;
  logic stage_busy, head_rejected;
  hbv_desc_t desc;
  logic [RING_IDX_W-1:0] desc_index;
  logic cpl_valid;
  hbv_cpl_t cpl;
  logic jobs_busy;
  logic [3:0] start_valid;
  hbv_start_t start[4];
  logic barrier_valid;
  hbv_barrier_t barrier;
  logic xmd_start_valid, parse_cmd_valid, out_valid, page_req_valid;
  hbv_xmd_start_t xmd_start;
  hbv_parse_cmd_t parse_cmd;
  hbv_out_req_t   out_req;
  hbv_page_req_t  page_req;
  logic dma_fail_valid, parse_fail_valid;
  hbv_fail_t dma_fail, parse_fail;
  logic xmd_done_valid, parse_done_valid, page_grant_valid, record_msg_valid, out_done_valid;
  hbv_done_t xmd_done, parse_done, page_grant;
  hbv_record_t record_msg;
  hbv_out_done_t out_done;
  logic [MAX_CONTEXTS*GEN_W-1:0] ctx_gen;
  logic [DST_SLOTS-1:0] dst_valid = 8'b0111_1111;
  logic scalar_req_valid;
  hbv_scalar_req_t scalar_req;

  hbv_jobs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_valid_i(head_valid),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_drop_i(desc_drop),
      .desc_i(desc),
      .desc_index_i(desc_index),
      .cpl_valid_o(cpl_valid),
      .cpl_ready_i(1'b1),
      .cpl_o(cpl),
      .abort_valid_i(1'b0),
      .abort_tag_i('0),
      .jobs_busy_o(jobs_busy),
      .stage_busy_o(stage_busy),
      .head_rejected_o(head_rejected),
      .const_locked_i(1'b1),
      .const_complete_i(ConstComplete),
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
      .xmd_done_valid_i(xmd_done_valid),
      .xmd_done_i(xmd_done),
      .parse_cmd_valid_o(parse_cmd_valid),
      .parse_cmd_ready_i(1'b1),
      .parse_cmd_o(parse_cmd),
      .parse_done_valid_i(parse_done_valid),
      .parse_done_i(parse_done),
      .record_msg_valid_i(record_msg_valid),
      .record_msg_i(record_msg),
      .out_valid_o(out_valid),
      .out_ready_i(1'b1),
      .out_o(out_req),
      .out_done_valid_i(out_done_valid),
      .out_done_i(out_done),
      .page_req_valid_o(page_req_valid),
      .page_req_ready_i(1'b1),
      .page_req_o(page_req),
      .page_grant_valid_i(page_grant_valid),
      .page_grant_i(page_grant),
      .scalar_req_valid_o(scalar_req_valid),
      .scalar_req_ready_i(1'b1),
      .scalar_req_o(scalar_req),
      .scalar_rsp_valid_i(1'b0),
      .scalar_rsp_i('0),
      .drbg_instantiated_i(1'b1),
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
      .ctx_gen_o(ctx_gen)
  );

  // JOBS OF EACH CONTEXT
  // Valid descriptors are admitted in order, and a new generation of a context names its job.
  hbv_status_e expected[int];
  bit failed[int];
  int admit_queue[$];
  int ring_of_ctx[MAX_CONTEXTS];
  logic [GEN_W-1:0] gen_seen[MAX_CONTEXTS];
  int trusted_keys_on_g2 = 0;
  int key_screens_on_g2 = 0;
  bit screened[int];
  int count_of[int];
  int finished_ok = 0;
  int hash_g1_ok = 0;
  int hash_g1_refused = 0;
  int batch_refused = 0;
  logic [7:0] opcode_of[int];

  function automatic void error(string text);
    errors_o++;
    if (errors_o < 10) $display("ERROR build check: %s", text);
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        if (ctx_gen[c*GEN_W+:GEN_W] != gen_seen[c]) begin
          gen_seen[c] = ctx_gen[c*GEN_W+:GEN_W];
          if (admit_queue.size() == 0) error("admission without a valid descriptor");
          else ring_of_ctx[c] = admit_queue.pop_front();
        end
      end
    end
  end

  // UNITS
  // Each command is answered in the next cycle, by a failure of its job now and then. Only one
  // command is issued per cycle, so one answer port of each kind is enough.
  function automatic bit fails(int ctx);
    bit fail = ($urandom_range(999, 0) < FailPerMille);
    if (fail) failed[ring_of_ctx[ctx]] = 1;
    return fail;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_valid <= 1'b0;
      dma_fail_valid <= 1'b0;
      parse_fail_valid <= 1'b0;
      xmd_done_valid <= 1'b0;
      parse_done_valid <= 1'b0;
      record_msg_valid <= 1'b0;
      out_done_valid <= 1'b0;
      page_grant_valid <= 1'b0;
    end else begin
      barrier_valid <= |start_valid;
      for (int u = 0; u < 4; u++) begin
        if (start_valid[u]) begin
          barrier <= '{ctx: start[u].ctx, fail: fails(int'(start[u].ctx)), status: FailStatus};
          if ((u == UnitG1 && !Cfg.has_g1) || (u == UnitPair && !Cfg.has_pairing))
            error($sformatf(
                  "%s started on unit %0d, which the build lacks", start[u].routine.name(), u));
          if (start[u].routine == RT_G1_PAIR_KEY && !Cfg.has_g1) begin
            if (u != UnitG2 || !start[u].kfmt_affine)
              error($sformatf("key routine on unit %0d without G1", u));
            trusted_keys_on_g2++;
          end

          // Without G1 the first pass of trusted keys is screened on the G2 unit, every key of
          // the job, before the signature is decompressed.
          if (start[u].routine == RT_G1_SCREEN && !Cfg.has_g1) begin
            int index;
            index = ring_of_ctx[start[u].ctx];
            if (u != UnitG2 || !start[u].kfmt_affine)
              error($sformatf("key screen on unit %0d without G1", u));
            if (int'(start[u].count) != count_of[index])
              error($sformatf(
                    "key screen of %0d keys for a job of %0d", start[u].count, count_of[index]));
            screened[index] = 1;
            key_screens_on_g2++;
          end
          if (start[u].routine == RT_G2_DECOMP && !Cfg.has_g1 &&
              opcode_of[ring_of_ctx[start[u].ctx]] == OPC_VERIFY_AGG &&
              !screened[ring_of_ctx[start[u].ctx]])
            error($sformatf(
                  "VERIFY_AGG of ring index %0d decompresses its signature unscreened",
                  ring_of_ctx[start[u].ctx]
                  ));
        end
      end

      xmd_done_valid <= 1'b0;
      dma_fail_valid <= 1'b0;
      if (xmd_start_valid) begin
        xmd_done <= '{ctx: xmd_start.ctx, gen: xmd_start.gen};
        dma_fail <= '{ctx: xmd_start.ctx, gen: xmd_start.gen, status: FailStatus};
        if (fails(int'(xmd_start.ctx))) dma_fail_valid <= 1'b1;
        else xmd_done_valid <= 1'b1;
      end

      parse_done_valid <= 1'b0;
      parse_fail_valid <= 1'b0;
      record_msg_valid <= 1'b0;
      if (parse_cmd_valid) begin
        if (parse_cmd.enc == ENC_PAIR_RECORD && !parse_cmd.pass2)
          error($sformatf(
                "pair records of context %0d read without their load-buffer writes", parse_cmd.ctx
                ));
        parse_done <= '{ctx: parse_cmd.ctx, gen: parse_cmd.gen};
        parse_fail <= '{ctx: parse_cmd.ctx, gen: parse_cmd.gen, status: FailStatus};
        record_msg <= '{
            ctx: parse_cmd.ctx,
            gen: parse_cmd.gen,
            msg_addr: parse_cmd.addr,
            msg_len: MSG_LEN_W'(32)
        };
        if (fails(int'(parse_cmd.ctx))) begin
          parse_fail_valid <= 1'b1;
        end else begin
          parse_done_valid <= 1'b1;
          record_msg_valid <= (parse_cmd.enc == ENC_PAIR_RECORD);
        end
      end

      out_done_valid <= out_valid;
      out_done <= '{ctx: out_req.ctx, gen: out_req.gen, err: 1'b0};
      page_grant_valid <= page_req_valid;
      page_grant <= '{ctx: page_req.ctx, gen: page_req.gen};
      if (page_req_valid && !Cfg.has_pairing) error("page request in a build without pairing");
      if (scalar_req_valid)
        error($sformatf("scalar request of context %0d in a build without the DRBG", scalar_req.ctx
              ));
    end
  end

  // DESCRIPTORS AND COMPLETIONS
  // An entry starts only while the stage is empty: the head first, then the rest one to four
  // cycles later, or a drop if the head was rejected.
  int sent = 0;
  bit taken = 0;
  bit entry_open = 0;
  int rest_wait = 0;
  int received = 0;

  function automatic hbv_desc_t random_desc();
    hbv_desc_t d = '0;
    d.opcode = 8'($urandom_range(7, 0));
    d.tag = 8'($urandom);
    d.kfmt = 8'($urandom_range(2, 0));
    d.count = $urandom_range(3, 0) == 0 ? 16'($urandom_range(130, 0)) : 16'($urandom_range(4, 1));
    d.msg_len = $urandom_range(7, 0) == 0 ? 16'd4097 : 16'($urandom_range(4096, 0));
    d.dst_slot = 8'($urandom_range(8, 0));
    return d;
  endfunction

  initial begin
    errors_o = 0;
    done_o = 0;
    head_valid = 0;
    desc_valid = 0;
    desc_drop = 0;
    desc = '0;
    desc_index = '0;
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      ring_of_ctx[c] = -1;
      gen_seen[c] = '0;
    end
    @(posedge rst_ni);
    for (int c = 0; c < MAX_CONTEXTS; c++) gen_seen[c] = ctx_gen[c*GEN_W+:GEN_W];
    while (sent < Descriptors || entry_open || head_valid || desc_valid || desc_drop) begin
      @(negedge clk_i);
      head_valid = 0;
      desc_drop  = 0;
      if (taken) begin
        desc_valid = 0;
        taken = 0;
      end
      if (!entry_open && !stage_busy && sent < Descriptors) begin
        desc = random_desc();
        desc_index = RING_IDX_W'(sent % RING_ENTRIES);
        head_valid = 1;
        entry_open = 1;
        rest_wait = $urandom_range(3, 0);
      end else if (entry_open && !desc_valid) begin
        if (rest_wait != 0) rest_wait--;
        else if (head_rejected) desc_drop = 1;
        else desc_valid = 1;
      end
      #1;
      if (head_valid) begin
        int index;
        index = sent % RING_ENTRIES;
        expected[index] = validate(Cfg, desc, 1'b1, ConstComplete, dst_valid, 1'b1);
        failed[index] = 0;
        opcode_of[index] = desc.opcode;
        count_of[index] = int'(desc.count);
        screened[index] = 0;
        // Without G1 the opcode is refused ahead of the DST and constant checks.
        if (desc.opcode == OPC_HASH_G1 && !Cfg.has_g1 && expected[index] != ST_INVALID)
          error($sformatf("reference gives %s for HASH_G1 without G1", expected[index].name()));
        if (desc.opcode == OPC_VERIFY_BATCH && expected[index] != ST_INVALID)
          error($sformatf("reference gives %s for VERIFY_BATCH", expected[index].name()));
        if (expected[index] == ST_OK) admit_queue.push_back(index);
      end
      if ((desc_valid && desc_ready) || desc_drop) begin
        sent++;
        taken = desc_valid;
        entry_open = 0;
      end
    end
    desc_valid = 0;
    wait (received == Descriptors);
    repeat (20) @(posedge clk_i);
    if (jobs_busy) error("job table still busy");
    if (!Cfg.has_g1 && trusted_keys_on_g2 == 0) error("no trusted key reached the G2 unit");
    if (!Cfg.has_g1 && key_screens_on_g2 == 0) error("no trusted-key screen ran on the G2 unit");
    if (finished_ok == 0) error("no job finished OK");
    if (Cfg.has_g1 && hash_g1_ok == 0) error("no HASH_G1 finished OK");
    if (!Cfg.has_g1 && hash_g1_refused == 0) error("no HASH_G1 refused");
    if (batch_refused == 0) error("no VERIFY_BATCH refused");
    $display(
        "build check: %0d jobs finished OK, %0d trusted keys and %0d key screens on the G2 unit",
        finished_ok, trusted_keys_on_g2, key_screens_on_g2);
    $display("build check: HASH_G1 %0d finished OK, %0d refused as INVALID", hash_g1_ok,
             hash_g1_refused);
    $display("build check: VERIFY_BATCH %0d refused as INVALID with the DRBG reported seeded",
             batch_refused);
    done_o = 1;
  end

  always @(negedge clk_i) begin
    if (cpl_valid) begin
      int index;
      index = int'(cpl.ring_index);
      if (!expected.exists(index)) begin
        error($sformatf("completion for ring index %0d", index));
      end else begin
        hbv_status_e want;
        want = expected[index];
        if (want == ST_OK && failed[index]) want = FailStatus;
        if (want == ST_OK) finished_ok++;
        if (opcode_of[index] == OPC_HASH_G1) begin
          if (want == ST_OK) hash_g1_ok++;
          if (cpl.status == 8'(ST_INVALID)) hash_g1_refused++;
        end
        if (opcode_of[index] == OPC_VERIFY_BATCH && cpl.status == 8'(ST_INVALID)) batch_refused++;
        if (cpl.status != 8'(want))
          error($sformatf("ring index %0d status %0d, expected %s", index, cpl.status, want.name()
                ));
        expected.delete(index);
      end
      received++;
    end
  end

endmodule

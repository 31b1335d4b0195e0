// A bind whose target module is not in the build is ignored, so every coverage build takes this
// file. The job table's points need its package, and the pairing and G1 ROMs are absent from the
// builds without pairing and without G1, so these are bound in files of their own.

// MICROCODE WORDS
// The word count of each ROM is taken from the unit's own labels.
bind hbv_map hbv_cov_rom #(
    .Words(L_G1_OUT + 6),
    .PcW  (PC_W),
    .Unit (0)
) cov_map_rom (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .advance_i(u_core.advance),
    .pc_i     (u_core.pc)
);

bind hbv_g2 hbv_cov_rom #(
    .Words(L_END),
    .PcW  (PC_W),
    .Unit (1)
) cov_g2_rom (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .advance_i(u_core.advance),
    .pc_i     (u_core.pc)
);

// RINGS
bind hbv_csr_ring hbv_cov_ring #(
    .IndexW(RING_IDX_W)
) cov_ring (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sq_tail_i       (sq_tail_i),
    .sq_head_i       (sq_head_o),
    .desc_taken_i    (desc_valid_o && desc_ready_i),
    .desc_index_i    (desc_index_o),
    .fetch_held_i    (enable_i && !sq_stopped_o && sq_head_o != sq_tail_i && !fetch_busy_q &&
        !desc_valid_o && stage_busy_i),
    .last_beat_i     (rd_beat_valid_i && rd_beat_i.last),
    .beat_err_i      (beat_err),
    .head_sent_i     (head_sent_q),
    .head_rejected_i (head_rejected_i),
    .sq_restart_i    (sq_restart_i),
    .cq_restart_i    (cq_restart_i),
    .cpl_error_i     (cpl_state_q == CplResponse && wr_rsp_valid_i && wr_rsp_i.err),
    .cq_full_i       (cq_full),
    .cpl_valid_i     (cpl_valid_i),
    .cpl_written_i   (cpl_written_o),
    .cq_tail_i       (cq_tail_o)
);

// POOL PAGES
bind hbv_pair_pages hbv_cov_pages #(
    .Pages   (POOL_PAGES),
    .Contexts(MAX_CONTEXTS)
) cov_pages (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take_i      (take),
    .head_valid_i(head_valid),
    .head_i      (head),
    .fits_i      (fits)
);

// SCHEDULER
bind hbv_sched hbv_cov_sched cov_sched (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .mul_conflict_i      (mul_emit && mul_issue_slot.conflict),
    .lin_conflict_i      (lin_emit && lin_issue_slot.conflict),
    .bank_claim_i        (claim_q != '0),
    .pair_load_flushed_i (lin_active && flush_hot[lin_ctx] && !lin_issue_slot.last
        && lin_issue_slot.op == 4'(LIN_LOAD) && lin_issue_slot.src_a.space == SPACE_PAIR),
    .pair_store_flushed_i(lin_active && flush_hot[lin_ctx] && !lin_issue_slot.last
        && lin_issue_slot.op == 4'(LIN_STORE) && lin_issue_slot.dst.space == SPACE_PAIR)
);

bind hbv_sched_arbiter hbv_cov_arbiter #(
    .Requesters(Requesters)
) cov_arbiter (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .old_i  (old_q),
    .grant_i(grant_o)
);

// MEMORY MASTER
bind hbv_dma hbv_cov_dma #(
    .Ids(NumClients),
    .IdW(AXI_ID_W)
) cov_dma (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .rvalid_i           (m_axi_rvalid),
    .rready_i           (m_axi_rready),
    .rid_i              (m_axi_rid),
    .rresp_i            (m_axi_rresp),
    .rlast_i            (m_axi_rlast),
    .bvalid_i           (m_axi_bvalid),
    .bready_i           (m_axi_bready),
    .bresp_i            (m_axi_bresp),
    .reads_outstanding_i(rd_outstanding_q != '0)
);

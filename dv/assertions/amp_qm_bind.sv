// amp_qm_bind: binds the queue-manager checkers to amp_qm_cache, amp_qm_fetch and
// amp_qm_ring, by module name, on their internal state (slot flags, fence depths, rounds, slot
// counts, credits, the ring-word port).

bind amp_qm_cache amp_qm_cache_chk #(
    .NumQueues(NumQueues),
    .Slots    (Slots),
    .SlotW    (SlotW),
    .QIdxW    (QIdxW)
) u_amp_qm_cache_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_q       (valid_q),
    .nop_q         (nop_q),
    .queue_q       (queue_q),
    .older_q       (older_q),
    .fence_q       (fence_q),
    .prio_q        (prio_q),
    .elig_q        (elig_q),
    .rem_q         (rem_q),
    .q_prio_i      (q_prio_i),
    .q_fault_i     (q_fault_i),
    .nop_pend_q    (nop_pend_q),
    .disp_valid_i  (disp_valid_i),
    .disp_slot_i   (disp_slot_i),
    .ev_valid_q    (ev_valid_q),
    .is_cmp_q      (is_cmp_q),
    .multi_q       (multi_q),
    .cmp_class_ok_i(cmp_class_ok_i)
);

bind amp_qm_fetch amp_qm_fetch_chk #(
    .NumQueues (NumQueues),
    .Slots     (Slots),
    .CredW     (CredW),
    .SlotCap   (SlotCap),
    .HiReserved(HiReserved)
) u_amp_qm_fetch_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .qslots_q (qslots_q),
    .credits_q(credits_q),
    .freed_q  (freed_q),
    .f2_issue (f2_issue),
    .f2_hi_q  (f2_hi_q),
    .f2_count (f2_count)
);

bind amp_qm_ring amp_qm_ring_chk #(
    .NumQueues(NumQueues),
    .QIdxW    (QIdxW),
    .WordW    (WordW)
) u_amp_qm_ring_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_i             (init_i),
    .rew_gnt            (rew_gnt),
    .adv_gnt            (adv_gnt),
    .fetch_gnt          (fetch_gnt),
    .reg_gnt            (reg_gnt),
    .adv_pend_q         (adv_pend_q),
    .adv_valid_i        (adv_valid_i),
    .o1_op_q            (o1_op_q),
    .o1_queue_q         (o1_queue_q),
    .o1_word            (o1_word),
    .wr_en              (wr_en),
    .wr_addr            (wr_addr),
    .wr_word            (wr_word),
    .reg_wr_base_lo_i   (reg_wr_base_lo_i),
    .reg_wr_base_hi_i   (reg_wr_base_hi_i),
    .reg_wr_size_i      (reg_wr_size_i),
    .db_valid_i         (db_valid_i),
    .db_queue_i         (db_queue_i),
    .abort_start_valid_i(abort_start_valid_i),
    .abort_start_queue_i(abort_start_queue_i),
    .fetch_req_i        (fetch_req_i),
    .fetch_queue_i      (fetch_queue_i),
    .reg_req_i          (reg_req_i),
    .reg_queue_i        (reg_queue_i),
    .nonempty_q         (nonempty_q)
);

// The job interfaces of both paths, on the queue manager's ports.
bind amp_qm amp_job_if_chk #(
    .NumQueues  (NumQueues),
    .NumCmpLanes(NumCmpLanes)
) u_amp_job_if_chk_cmp (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid      (cmp_job.req_valid),
    .req_ready      (cmp_job.req_ready),
    .req_class_ready(cmp_job.req_class_ready),
    .req_desc       (cmp_job.req_desc),
    .req_tag        (cmp_job.req_tag),
    .done_valid     (cmp_job.done_valid),
    .done_ready     (cmp_job.done_ready),
    .done_tag       (cmp_job.done_tag),
    .done_result    (cmp_job.done_result),
    .abort_valid    (cmp_job.abort_valid),
    .abort_queue    (cmp_job.abort_queue)
);

bind amp_qm amp_job_if_chk #(
    .NumQueues  (NumQueues),
    .NumCmpLanes(NumCmpLanes)
) u_amp_job_if_chk_inf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid      (inf_job.req_valid),
    .req_ready      (inf_job.req_ready),
    .req_class_ready(inf_job.req_class_ready),
    .req_desc       (inf_job.req_desc),
    .req_tag        (inf_job.req_tag),
    .done_valid     (inf_job.done_valid),
    .done_ready     (inf_job.done_ready),
    .done_tag       (inf_job.done_tag),
    .done_result    (inf_job.done_result),
    .abort_valid    (inf_job.abort_valid),
    .abort_queue    (inf_job.abort_queue)
);

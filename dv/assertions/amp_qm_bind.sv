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

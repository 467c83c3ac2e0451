// amp_qm_bind: binds the queue-manager checkers to amp_qm_cache and amp_qm_fetch, by module
// name, on their internal state (slot flags, fence depths, rounds, slot counts, credits).

bind amp_qm_cache amp_qm_cache_chk #(
    .NumQueues(NumQueues),
    .Slots    (Slots),
    .SlotW    (SlotW),
    .QIdxW    (QIdxW)
) u_amp_qm_cache_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_q     (valid_q),
    .nop_q       (nop_q),
    .queue_q     (queue_q),
    .older_q     (older_q),
    .fence_q     (fence_q),
    .prio_q      (prio_q),
    .elig_q      (elig_q),
    .rem_q       (rem_q),
    .q_prio_i    (q_prio_i),
    .nop_pend_q  (nop_pend_q),
    .disp_valid_i(disp_valid_i),
    .disp_slot_i (disp_slot_i),
    .ev_valid_q  (ev_valid_q)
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

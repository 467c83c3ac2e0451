// amp_zstd_bind: binds the Zstandard decoder's checkers (amp_zstd_chk, amp_zstd_xxh64_chk,
// amp_zstd_far_chk, amp_zstd_fwd_chk, amp_zstd_wr_ck_chk) to every instance, by module name.

bind amp_zstd_frame amp_zstd_chk #(
    .AvailW(AvailW)
) u_amp_zstd_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .run_i        (run_i),
    .avail_i      (avail_i),
    .adv_o        (adv_o),
    .chunk_valid_o(chunk_valid_o),
    .chunk_op_o   (chunk_op_o),
    .chunk_data_o (chunk_data_o),
    .chunk_bytes_o(chunk_bytes_o),
    .cmd_room_i   (cmd_room_i),
    .done_o       (done_o),
    .fail_o       (fail_o),
    .size_pend_q  (size_pend_q),
    .content_rd   (blk_start || state_q == ZsFinal)
);

bind amp_zstd_xxh64 amp_zstd_xxh64_chk u_amp_zstd_xxh64_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .in_valid_i(in_valid_i),
    .in_bytes_i(in_bytes_i),
    .final_q   (final_q),
    .st_v_q    (st_v_q),
    .mp_v_q    (mp_v_q),
    .m_v_q     (m_v_q),
    .m_take    (m_take)
);

// On the executor, which has both far ports (the requests of its resolve stage and the data of
// its execute stage); the job position is the resolve stage's
bind amp_zstd_exec amp_zstd_far_chk u_amp_zstd_far_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .far_mode_o  (far_mode_o),
    .far_valid_o (far_valid_o),
    .far_ready_i (far_ready_i),
    .far_off_o   (far_off_o),
    .far_len_o   (far_len_o),
    .far_dvalid_i(far_dvalid_i),
    .far_dready_o(far_dready_o),
    .produced_i  (produced_i),
    .acked_i     (acked_i),
    .pos_q       (u_resolve.pos_q),
    .done_o      (done_o),
    .fail_o      (fail_o)
);

// The forward window: its registered requests and the position they name
bind amp_zstd_fwd amp_zstd_fwd_chk u_amp_zstd_fwd_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .seek_i      (seek_i),
    .seek_byte_i (seek_byte_i),
    .adv_i       (adv_i),
    .adv_n_i     (adv_n_i),
    .ram_rvalid_i(ram_rvalid_i),
    .valid_o     (valid_o),
    .pos_o       (pos_o),
    .busy_q      (busy_q)
);

// The record checksum after a write error: a drop is a push of the newest entry at a full FIFO
bind amp_zstd_wr_ck amp_zstd_wr_ck_chk #(
    .MaxWrOut(MaxWrOut)
) u_amp_zstd_wr_ck_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .upd_i     (upd_i),
    .end_i     (end_i),
    .value_i   (value_i),
    .open_i    (open_i),
    .acked_i   (acked_i),
    .checksum_o(checksum_o),
    .busy_o    (busy_o),
    .drop      (push_req && ff_full),
    .level     (ff_level)
);

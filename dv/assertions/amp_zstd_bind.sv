// amp_zstd_bind: binds the Zstandard decoder's checkers (amp_zstd_chk, amp_zstd_xxh64_chk) to
// every instance, by module name.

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
    .fail_o       (fail_o)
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

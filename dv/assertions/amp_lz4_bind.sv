// amp_lz4_bind: binds the LZ4 block decoder's checker (amp_lz4_chk) to every instance, by
// module name.

bind amp_lz4_dec amp_lz4_chk #(
    .AvailW(AvailW)
) u_amp_lz4_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .run_i        (run_i),
    .avail_i      (avail_i),
    .in_end_i     (in_end_i),
    .adv_o        (adv_o),
    .chunk_valid_o(chunk_valid_o),
    .chunk_op_o   (chunk_op_o),
    .copy_len     (chunk_data_o[8:0]),
    .copy_dist    (chunk_data_o[31:16]),
    .chunk_bytes_o(chunk_bytes_o),
    .cmd_room_i   (cmd_room_i),
    .done_o       (done_o),
    .fail_o       (fail_o),
    .far_mode_o   (far_mode_o),
    .far_valid_o  (far_valid_o),
    .far_ready_i  (far_ready_i),
    .far_off_o    (far_off_o),
    .far_len_o    (far_len_o),
    .far_dvalid_i (far_dvalid_i),
    .far_dready_o (far_dready_o),
    .acked_i      (acked_i),
    .pos_q        (pos_q),
    .scan_full    (state_q == LzLen && run_i && !scan_found && scan_take == 5'd16)
);

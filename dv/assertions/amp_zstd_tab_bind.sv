// amp_zstd_tab_bind: binds the checkers of the Zstandard table units (amp_zstd_fse_tab_chk,
// amp_zstd_huf_tab_chk) and of the Huffman table word merge (amp_zstd_huf_pack_chk) to every
// instance, by module name.

bind amp_zstd_fse_tab amp_zstd_fse_tab_chk u_amp_zstd_fse_tab_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .kind_i     (kind_i),
    .mode_i     (mode_i),
    .win_valid_i(win_valid_i),
    .win_avail_i(win_avail_i),
    .adv_o      (adv_o),
    .wr_valid_o (wr_valid_o),
    .wr_addr_o  (wr_addr_o),
    .done_o     (done_o),
    .log_o      (log_o),
    .err_o      (err_o)
);

bind amp_zstd_huf_tab amp_zstd_huf_tab_chk u_amp_zstd_huf_tab_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (start_i),
    .w_valid_i (w_valid_i),
    .w_ready_o (w_ready_o),
    .wr_valid_o(wr_valid_o),
    .wr_addr_o (wr_addr_o),
    .done_o    (done_o),
    .max_bits_o(max_bits_o),
    .err_o     (err_o)
);

bind amp_zstd_huf_pack amp_zstd_huf_pack_chk #(
    .Slots(Slots)
) u_amp_zstd_huf_pack_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid_i),
    .sel_i     (sel),
    .wr_valid_o(wr_valid_o)
);

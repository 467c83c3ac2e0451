// amp_tok_buf_bind: binds the histogram read-out and lock checker to every amp_tok_buf, by
// module name. The bind directive sits at compilation-unit scope, so it applies whatever the
// top module.

bind amp_tok_buf amp_tok_buf_chk #(
    .Config(Config)
) u_amp_tok_buf_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hist_valid      (hist.valid),
    .hist_ready      (hist.ready),
    .hist_freq       (hist.freq),
    .hist_last       (hist.last),
    .hist_mode       (hist.mode),
    .hist_blk_first  (hist.blk_first),
    .hist_blk_bytes  (hist.blk_bytes),
    .lock            (hist_lock),
    .close           (hist_close),
    .close_set       (wr_half),
    .take            (hist_take),
    .row_choose      (ram_wr_en),
    .row_valid       (ram_wr_en_q != '0),
    .row_set         (ram_wr_en_q[1]),
    .row_blk_end     (wr_reg_blk_end),
    .row_count_en    (hist_on_q),
    .rdo_fifo_wr     (u_hist.root_valid),
    .rdo_fifo_ready  (u_hist.fifo_wr_ready),
    .seg_bytes_push  (seg_fire && rec_push),
    .hist_bytes_push (hist_bytes_valid),
    .bytes_fifo_ready(bytes_wr_ready)
);

// amp_tok_buf_bind: binds the histogram read-out and lock checker to every amp_tok_buf, and the
// tail-boundary checker to every amp_tok_tail, by module name. The bind directives sit at
// compilation-unit scope, so they apply whatever the top module.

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
    .close_set       (blk_set_q),
    .take            (hist_take),
    .row_choose      (ram_wr_en),
    .row_valid       (ram_wr_en_q != '0),
    .row_set         (reg_set_q),
    .row_blk_end     (wr_reg_blk_end),
    .row_count_en    (hist_on_q),
    .rdo_fifo_wr     (u_hist.fifo_wr),
    .rdo_fifo_ready  (u_hist.fifo_wr_ready),
    .seg_bytes_push  (seg_fire && rec_push),
    .hist_bytes_push (hist_bytes_valid),
    .bytes_fifo_ready(bytes_wr_ready),
    .store_slots     (32'(u_store.slot_cnt_q)),
    .store_pairs     (32'(u_store.pair_cnt_q)),
    .store_rd_issue  (u_store.rd_issue),
    .store_rd_half   (u_store.rd_ptr_q[RowAW-1]),
    .store_pair_done (u_store.pair_done),
    .store_pair_half (u_store.pair_half),
    .store_buf_wr    (u_store.rd_data_valid_q),
    .store_buf_ready (u_store.unused_buf_ready),
    .hold            (dbg_blk.hold),
    .step            (dbg_blk.step),
    .held            (held),
    .blk_start       (blk_start),
    .win_req_valid   (win_hist.req_valid),
    .win_req_ready   (win_hist.req_ready),
    .win_req_addr    (win_hist.req_addr),
    .win_rsp_valid   (win_hist.rsp_valid),
    .win_rsp_err     (win_hist.rsp_err)
);

bind amp_tok_tail amp_tok_tail_chk #(
    .Config(Config)
) u_amp_tok_tail_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .out_valid (out_valid_o),
    .out_ready (out_ready_i),
    .out_tok   (out_tok_o),
    .out_count (out_count_o),
    .out_bytes (out_bytes_o),
    .out_last  (out_last_o),
    .out_close (out_close_o),
    .in_fire   (in_fire),
    .in_bytes  (in_bytes_i),
    .on        (on_q),
    .pass      (pass),
    .dist_ahead(dist_q),
    .gap       (gap),
    .bnd       (bnd_q)
);

// amp_tok_row_bind: binds the token-row handshake checker to every amp_encoder's rows port,
// by module name. The bind directive sits at compilation-unit scope, so it applies whatever
// the top module.

bind amp_encoder amp_tok_row_chk #(
    .N(W)
) u_amp_tok_row_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .blk_valid  (rows.blk_valid),
    .blk_ready  (rows.blk_ready),
    .blk_seg_end(rows.blk_seg_end),
    .blk_bytes  (rows.blk_bytes),
    .row_valid  (rows.row_valid),
    .row_ready  (rows.row_ready),
    .row_tok    (rows.row_tok),
    .row_count  (rows.row_count),
    .row_blk_end(rows.row_blk_end),
    .row_seg_end(rows.row_seg_end),
    .blk_wait   (blk_wait_o)
);

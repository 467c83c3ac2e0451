// amp_enc_bind: binds the encoder's checkers by module name: amp_enc_chk to amp_encoder,
// amp_enc_tab_chk to amp_enc_tab and amp_enc_seq. The bind directives sit at compilation-unit
// scope, so they apply whatever the top module.

bind amp_encoder amp_enc_chk #(
    .Config(Config)
) u_amp_enc_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .htab_valid    (htab.valid),
    .htab_ready    (htab.ready),
    .htab_kind     (htab.kind),
    .htab_choice   (htab.choice),
    .htab_cost     (htab.cost),
    .htab_code_rev (htab.code_rev),
    .htab_code_len (htab.code_len),
    .htab_hdr_bits (htab.hdr_bits),
    .htab_hdr_nbits(htab.hdr_nbits),
    .htab_last     (htab.last),
    .blk_fire      (rows.blk_valid && rows.blk_ready),
    .info_fire     (info_valid && info_ready),
    .seg_huff      (u_seq.seg_q.huff),
    .rd_req_valid  (rd.req_valid),
    .rd_req_ready  (rd.req_ready),
    .rd_req_addr   (rd.req_addr),
    .rd_req_len    (rd.req_len),
    .rd_rsp_valid  (rd.rsp_valid),
    .rd_rsp_ready  (rd.rsp_ready),
    .rd_rsp_data   (rd.rsp_data),
    .rd_rsp_bytes  (rd.rsp_bytes),
    .rd_rsp_last   (rd.rsp_last),
    .wr_dat_valid  (wr.dat_valid),
    .wr_dat_ready  (wr.dat_ready),
    .wr_dat_data   (wr.dat_data),
    .wr_dat_bytes  (wr.dat_bytes),
    .wr_dat_last   (wr.dat_last)
);

bind amp_enc_tab amp_enc_tab_chk u_amp_enc_tab_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .set_full (set_full_q),
    .ram_we   (ram_we_q),
    .ram_set  (ram_waddr_q[6]),
    .code_we  (code_go && htab_fire),
    .code_set (ld_sel_q),
    .rel      (rel_i),
    .rel_set  (rel_set_i),
    .dyn_issue(1'b0),
    .use_set  (1'b0)
);

bind amp_enc_seq amp_enc_tab_chk u_amp_enc_tab_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .set_full (set_full_i),
    .ram_we   (1'b0),
    .ram_set  (1'b0),
    .code_we  (1'b0),
    .code_set (1'b0),
    .rel      (1'b0),
    .rel_set  (1'b0),
    .dyn_issue(issue && (kind_d == amp_enc_pkg::GrpDyn || state_q == StDynSet)),
    .use_set  (use_sel_q)
);

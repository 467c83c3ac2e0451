// amp_common_bind: binds the checkers of the common cells to every instance, by module name.
// The bind directives sit at compilation-unit scope, so they apply whatever the top module.

bind amp_fifo_sync amp_fifo_sync_chk #(
    .Width(Width),
    .Depth(Depth)
) u_amp_fifo_sync_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .level_o   (level_o)
);

bind amp_fifo_ram amp_fifo_ram_chk #(
    .Width(Width),
    .Depth(Depth)
) u_amp_fifo_ram_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid_i),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .rd_valid_o(rd_valid_o),
    .rd_ready_i(rd_ready_i),
    .rd_data_o (rd_data_o),
    .level_o   (level_o)
);

bind amp_reg_slice amp_reg_slice_chk #(
    .Width(Width)
) u_amp_reg_slice_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);

bind amp_arb_rr amp_arb_rr_chk #(
    .N(N)
) u_amp_arb_rr_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .grant_o      (grant_o),
    .grant_idx_o  (grant_idx_o),
    .grant_valid_o(grant_valid_o),
    .accept_i     (accept_i),
    .mask_q       (mask_q)
);

bind amp_credit_cnt amp_credit_cnt_chk #(
    .MaxCredits(MaxCredits)
) u_amp_credit_cnt_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .avail_o(avail_o),
    .count_o(count_o)
);

bind amp_sync_handshake amp_sync_handshake_chk #(
    .ReqWidth(ReqWidth),
    .RspWidth(RspWidth)
) u_amp_sync_handshake_chk (
    .src_clk_i      (src_clk_i),
    .src_rst_ni     (src_rst_ni),
    .src_req_valid_i(src_req_valid_i),
    .src_req_ready_o(src_req_ready_o),
    .src_req_data_i (src_req_data_i),
    .src_rsp_valid_o(src_rsp_valid_o),
    .src_rsp_data_o (src_rsp_data_o),
    .src_rsp_abort_o(src_rsp_abort_o),
    .dst_clk_i      (dst_clk_i),
    .dst_rst_ni     (dst_rst_ni),
    .dst_req_valid_o(dst_req_valid_o),
    .dst_req_data_o (dst_req_data_o),
    .dst_rsp_valid_i(dst_rsp_valid_i),
    .dst_rsp_data_i (dst_rsp_data_i)
);

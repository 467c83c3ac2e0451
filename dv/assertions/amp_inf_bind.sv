// amp_inf_bind: binds the inflate lane's checkers (amp_inf_fill_chk, amp_inf_dyn_hdr_chk,
// amp_inf_rdreq_chk, amp_inf_far_chk, amp_inf_decode_chk, amp_inf_push_chk on the command and
// chunk FIFOs, amp_copy_snap_chk on the checksum snapshots, amp_inf_adv_chk on the bit-buffer
// advance) to every instance, by module name.

bind amp_inf_fill amp_inf_fill_chk #(
    .RootBits(RootBits),
    .SubAddrW(SubAddrW)
) u_amp_inf_fill_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (start_i),
    .clear_i   (clear_i),
    .busy_o    (busy_o),
    .done_o    (done_o),
    .root_we_o (root_we_o),
    .sub_we_o  (sub_we_o),
    .sub_addr_o(sub_addr_o)
);

bind amp_inf_dyn_hdr amp_inf_dyn_hdr_chk #(
    .AvailW(AvailW)
) u_amp_inf_dyn_hdr_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(start_i),
    .clear_i(clear_i),
    .done_o (done_o),
    .err_o  (err_o),
    .avail_i(avail_i),
    .adv_o  (adv_o)
);

bind amp_inf_rdreq amp_inf_rdreq_chk #(
    .Chunks  (Chunks),
    .BurstCap(BurstCap),
    .BcntW   (BcntW)
) u_amp_inf_rdreq_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .req_valid_o(req_valid_o),
    .req_ready_i(req_ready_i),
    .req_addr_o (req_addr_o),
    .req_len_o  (req_len_o),
    .rsp_take_i (rsp_take_i),
    .rsp_last_i (rsp_last_i),
    .in_last_o  (in_last_o),
    .credits_o  (credits_o),
    .rsp_far_o  (rsp_far_o),
    .bursts     (bcnt_q)
);

bind amp_inf_rdreq amp_inf_far_chk #(
    .CntW   (CntW),
    .FarMax (FarMax),
    .FarCntW(FarCntW)
) u_amp_inf_far_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .far_mode_i (far_mode_i),
    .far_valid_i(far_valid_i),
    .far_ready_o(far_ready_o),
    .far_req_q  (far_req_q),
    .far_cnt_q  (far_cnt_q),
    .issue      (issue),
    .issue_far  (issue_far),
    .pend_q     (pend_q),
    .rewind     (rewind),
    .rsp_far_o  (rsp_far_o),
    .rsp_drop_o (rsp_drop_o),
    .rsp_take_i (rsp_take_i),
    .rsp_last_i (rsp_last_i),
    .cnt_q      (cnt_q)
);

bind amp_inf_decode amp_inf_decode_chk u_amp_inf_decode_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .t2_push    (t2_push),
    .chunk_valid(chunk_valid_i),
    .end_valid  (end_i)
);

bind amp_inf_lane amp_inf_push_chk u_amp_inf_cmd_push_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni && !copy_start),
    .push  (cmd_push),
    .ready (unused_cmdq_wready)
);

bind amp_inf_lane amp_inf_adv_chk #(
    .AvailW(AvailW),
    .Owners(amp_inf_pkg::AdvOwners)
) u_amp_inf_adv_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .owner (adv_owner),
    .adv   (adv),
    .avail (avail),
    .in_end(in_end)
);

bind amp_copy_engine amp_inf_push_chk u_amp_inf_chunk_push_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni && !start_i),
    .push  (chf_push),
    .ready (unused_chf_wready)
);

bind amp_copy_cksum amp_copy_snap_chk u_amp_copy_snap_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni && !start_i),
    .drop  (tag_q[HiDelay-1] && sf_full),
    .pop   (pop)
);

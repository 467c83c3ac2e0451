// amp_rdma_bind: binds the read DMA's checkers by module name: the ID-rule checker to
// amp_rdma_rob on its internal state (IDs held per requester, free IDs, the ID rule's
// registered flags), the ID checker to amp_rdma, the ring checker to each
// amp_rdma_align and the list checker to amp_rdma_list.

bind amp_rdma_rob amp_rdma_rob_chk #(
    .NumReq (NumReq),
    .MaxOut (MaxOut),
    .HeldW  (HeldW),
    .ReqIdxW(ReqIdxW),
    .IdCap  (IdCap),
    .IdMin  (IdMin)
) u_amp_rdma_rob_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .held_q     (held_q),
    .free_cnt_q (free_cnt_q),
    .free_any_q (free_any_q),
    .below_min_q(below_min_q),
    .below_cap_q(below_cap_q),
    .alloc_i    (alloc_i),
    .alloc_req_i(alloc_req_i),
    .wait_i     (wait_i),
    .alloc_ok_o (alloc_ok_o)
);

// The ID allocation seen from the AR issue of amp_rdma: a requester is waiting when its
// splitter offers a burst (its issue-order list has room for every ID it may hold).
bind amp_rdma amp_rdma_id_chk #(
    .NumReq(NumReq),
    .MaxOut(MaxOut),
    .IdW   (IdW)
) u_amp_rdma_id_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (bst_valid),
    .ar_ready_i (ar_in_ready),
    .alloc_ok_i (alloc_ok),
    .alloc_i    (ar_gnt_valid),
    .alloc_req_i(ar_gnt_idx),
    .alloc_id_i (alloc_id),
    .rvalid_i   (axi.rvalid),
    .rid_i      (axi.rid),
    .rlast_i    (axi.rlast),
    .pop_i      (pop),
    .pop_id_i   (pop_id)
);

// The replay ring of each requester's realigner.
bind amp_rdma_align amp_rdma_ring_chk #(
    .PtrW     (PtrW),
    .RingDepth(RingDepth)
) u_amp_rdma_ring_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (flush_i),
    .head_q    (head_q),
    .tail_q    (tail_q),
    .replay_q  (replay_q),
    .new_ok_o  (new_ok_o),
    .new_req_i (new_req_i),
    .rd_req_o  (rd_req_o),
    .rd_grant_i(rd_grant_i),
    .replaying (replaying),
    .in_valid  (in_valid),
    .pop       (pop),
    .rel_o     (rel_o),
    .rel_hold_o(rel_hold_o),
    .o_valid_q (o_valid_q)
);

// The issue-order lists.
bind amp_rdma_list amp_rdma_list_chk #(
    .NumReq(NumReq),
    .MaxOut(MaxOut),
    .IdxW  (IdxW)
) u_amp_rdma_list_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (|push_i),
    .push_id_i   (push_id_i),
    .head_valid_o(head_valid_o),
    .head_id_o   (head_id_o),
    .pop_i       (pop_i)
);

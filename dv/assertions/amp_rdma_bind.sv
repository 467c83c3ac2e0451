// amp_rdma_bind: binds the ID-rule checker to amp_rdma_rob, by module name, on its internal
// state (IDs held per requester, free IDs, IDs owed to waiting requesters below their minimum).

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
    .owed       (owed),
    .alloc_i    (alloc_i),
    .alloc_req_i(alloc_req_i),
    .wait_i     (wait_i),
    .alloc_ok_o (alloc_ok_o)
);

// The ID allocation seen from the AR issue of amp_rdma: a requester is waiting when its
// splitter offers a burst and its order FIFO has room.
bind amp_rdma amp_rdma_id_chk #(
    .NumReq(NumReq),
    .MaxOut(MaxOut),
    .IdW   (IdW)
) u_amp_rdma_id_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (bst_valid & bst_room),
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

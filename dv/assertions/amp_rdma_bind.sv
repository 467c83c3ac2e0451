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

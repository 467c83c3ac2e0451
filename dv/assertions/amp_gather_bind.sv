// amp_gather_bind: binds the source-gather translator checker to amp_gather, by module name,
// on both of its amp_rd_if sides and on the order FIFO and entry-buffer state.

bind amp_gather amp_gather_chk #(
    .DataW   (DataW),
    .EntBeats(EntBeats)
) u_amp_gather_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .bypass      (bypass),
    .up_abort    (up.abort),
    .up_idle     (up.idle),
    .up_rsp_valid(up.rsp_valid),
    .up_rsp_ready(up.rsp_ready),
    .up_rsp_data (up.rsp_data),
    .up_rsp_bytes(up.rsp_bytes),
    .up_rsp_last (up.rsp_last),
    .up_rsp_err  (up.rsp_err),
    .dn_req_valid(dn.req_valid),
    .dn_req_ready(dn.req_ready),
    .dn_req_addr (dn.req_addr),
    .dn_req_len  (dn.req_len),
    .dn_rsp_valid(dn.rsp_valid),
    .ord_wr_valid(ord_wr_valid),
    .ord_wr_ready(ord_wr_ready),
    .ord_pop     (ord_pop),
    .ord_valid   (ord_valid),
    .ent_wr      (ent_wr),
    .ent_wr_ready(u_walk.ent_wr_ready),
    .committed   (u_walk.committed_q),
    .lbeats_out  (u_walk.lbeats_out_q)
);

// amp_wdma_bind: binds the staging checker to amp_wdma_stage, by module name, on its ports and
// its per-region counts.

bind amp_wdma_stage amp_wdma_stage_chk #(
    .NumReq     (NumReq),
    .RegionBeats(RegionBeats),
    .DataW      (DataW),
    .DataBytes  (DataBytes),
    .ReqIdxW    (ReqIdxW),
    .CntW       (CntW)
) u_amp_wdma_stage_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_data_i (in_data_i),
    .in_strb_i (in_strb_i),
    .room      (room),
    .rd_take_o (rd_take_o),
    .rd_req_i  (rd_req_i),
    .used_q    (used_q),
    .ready_q   (ready_q)
);

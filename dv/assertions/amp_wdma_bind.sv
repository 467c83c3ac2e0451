// amp_wdma_bind: binds the staging checker to amp_wdma_stage, by module name, on its ports and
// its per-region counts; and the requester-port checker (amp_wr_if_chk) to each module that
// holds one of the write DMA's requester ports, on that port: amp_qm (completion records and
// MSI), amp_seg_hold (a compression lane's output), amp_inf_lane, amp_seg_mover (output
// mover) and amp_dbg_ring (job trace ring). CmdCap is the write DMA's commands in flight per
// requester (amp_pkg::WrCmdsInFlight).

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

bind amp_qm amp_wr_if_chk #(
    .DataW (cmpl_wr.DataW),
    .CmdCap(amp_pkg::WrCmdsInFlight)
) u_amp_wr_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_valid(cmpl_wr.cmd_valid),
    .cmd_ready(cmpl_wr.cmd_ready),
    .cmd_addr(cmpl_wr.cmd_addr),
    .cmd_cap(cmpl_wr.cmd_cap),
    .dat_valid(cmpl_wr.dat_valid),
    .dat_ready(cmpl_wr.dat_ready),
    .dat_data(cmpl_wr.dat_data),
    .dat_bytes(cmpl_wr.dat_bytes),
    .dat_last(cmpl_wr.dat_last),
    .done_valid(cmpl_wr.done_valid),
    .done_ready(cmpl_wr.done_ready),
    .done_err(cmpl_wr.done_err),
    .done_bytes(cmpl_wr.done_bytes),
    .ack_beats(cmpl_wr.ack_beats),
    .ack_err(cmpl_wr.ack_err)
);

bind amp_seg_hold amp_wr_if_chk #(
    .DataW (dn.DataW),
    .CmdCap(amp_pkg::WrCmdsInFlight)
) u_amp_wr_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_valid(dn.cmd_valid),
    .cmd_ready(dn.cmd_ready),
    .cmd_addr(dn.cmd_addr),
    .cmd_cap(dn.cmd_cap),
    .dat_valid(dn.dat_valid),
    .dat_ready(dn.dat_ready),
    .dat_data(dn.dat_data),
    .dat_bytes(dn.dat_bytes),
    .dat_last(dn.dat_last),
    .done_valid(dn.done_valid),
    .done_ready(dn.done_ready),
    .done_err(dn.done_err),
    .done_bytes(dn.done_bytes),
    .ack_beats(dn.ack_beats),
    .ack_err(dn.ack_err)
);

bind amp_inf_lane amp_wr_if_chk #(
    .DataW (wr.DataW),
    .CmdCap(amp_pkg::WrCmdsInFlight)
) u_amp_wr_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_valid(wr.cmd_valid),
    .cmd_ready(wr.cmd_ready),
    .cmd_addr(wr.cmd_addr),
    .cmd_cap(wr.cmd_cap),
    .dat_valid(wr.dat_valid),
    .dat_ready(wr.dat_ready),
    .dat_data(wr.dat_data),
    .dat_bytes(wr.dat_bytes),
    .dat_last(wr.dat_last),
    .done_valid(wr.done_valid),
    .done_ready(wr.done_ready),
    .done_err(wr.done_err),
    .done_bytes(wr.done_bytes),
    .ack_beats(wr.ack_beats),
    .ack_err(wr.ack_err)
);

bind amp_seg_mover amp_wr_if_chk #(
    .DataW (wr.DataW),
    .CmdCap(amp_pkg::WrCmdsInFlight)
) u_amp_wr_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_valid(wr.cmd_valid),
    .cmd_ready(wr.cmd_ready),
    .cmd_addr(wr.cmd_addr),
    .cmd_cap(wr.cmd_cap),
    .dat_valid(wr.dat_valid),
    .dat_ready(wr.dat_ready),
    .dat_data(wr.dat_data),
    .dat_bytes(wr.dat_bytes),
    .dat_last(wr.dat_last),
    .done_valid(wr.done_valid),
    .done_ready(wr.done_ready),
    .done_err(wr.done_err),
    .done_bytes(wr.done_bytes),
    .ack_beats(wr.ack_beats),
    .ack_err(wr.ack_err)
);

bind amp_dbg_ring amp_wr_if_chk #(
    .DataW (ring_wr.DataW),
    .CmdCap(amp_pkg::WrCmdsInFlight)
) u_amp_wr_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cmd_valid(ring_wr.cmd_valid),
    .cmd_ready(ring_wr.cmd_ready),
    .cmd_addr(ring_wr.cmd_addr),
    .cmd_cap(ring_wr.cmd_cap),
    .dat_valid(ring_wr.dat_valid),
    .dat_ready(ring_wr.dat_ready),
    .dat_data(ring_wr.dat_data),
    .dat_bytes(ring_wr.dat_bytes),
    .dat_last(ring_wr.dat_last),
    .done_valid(ring_wr.done_valid),
    .done_ready(ring_wr.done_ready),
    .done_err(ring_wr.done_err),
    .done_bytes(ring_wr.done_bytes),
    .ack_beats(ring_wr.ack_beats),
    .ack_err(ring_wr.ack_err)
);

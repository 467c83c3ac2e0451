// amp_dbg_bind: binds amp_dbg_chk to amp_dbg, by module name, on its register port, its trace
// ring requester and its halt outputs; amp_dbg_win_chk to the debug window's requester and
// amp_dbg_halt_chk to the halt and step control.

bind amp_dbg amp_dbg_chk u_amp_dbg_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .csr_req_valid(csr.req_valid),
    .csr_rsp_valid(csr.rsp_valid),
    .cmd_valid    (ring_wr.cmd_valid),
    .cmd_ready    (ring_wr.cmd_ready),
    .cmd_addr     (ring_wr.cmd_addr),
    .dat_valid    (ring_wr.dat_valid),
    .dat_ready    (ring_wr.dat_ready),
    .dat_last     (ring_wr.dat_last),
    .halt_o       (halt_o),
    .blk_hold     (blk_hold),
    .halted_o     (halted_o)
);

bind amp_dbg_win amp_dbg_win_chk #(
    .NumPorts(NumPorts),
    .AddrW   (AddrW)
) u_amp_dbg_win_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_o(req_valid),
    .req_ready_i(req_ready),
    .req_addr_o (req_addr),
    .rsp_valid_i(rsp_valid)
);

bind amp_dbg_halt amp_dbg_halt_chk #(
    .NumLanes(NumLanes)
) u_amp_dbg_halt_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .halt_o    (halt_o),
    .step_o    (step_o),
    .blk_hold_o(blk_hold_o),
    .blk_step_o(blk_step_o),
    .blk_held_i(blk_held_i),
    .blk_busy_i(blk_busy_i),
    .halted_o  (halted_o)
);

// amp_dbg_bind: binds amp_dbg_chk to amp_dbg, by module name, on its register port, its trace
// ring requester and its halt outputs.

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
    .halted_o     (halted_o)
);

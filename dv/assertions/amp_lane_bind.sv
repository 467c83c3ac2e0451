// amp_lane_bind: binds the match-search lane's credit and debug-window checker to every
// amp_match_lane, by module name, with the table's signals taken through its instance. The
// bind directive sits at compilation-unit scope, so it applies whatever the top module.

bind amp_match_lane amp_lane_chk u_amp_lane_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_valid   (beat_valid),
    .fifo_wr_ready(fifo_wr_ready),
    .credit_take  (credit_take),
    .credit_avail (credit_avail),
    .win_req_valid(win_hash.req_valid),
    .win_req_ready(win_hash.req_ready),
    .win_req_addr (win_hash.req_addr),
    .win_rsp_valid(win_hash.rsp_valid),
    .dbg_issue    (u_table.dbg_issue),
    .bank_req     (|u_table.req_q),
    .bank_write   (|u_table.wr_pend),
    .sweep        (u_table.sweep_q)
);

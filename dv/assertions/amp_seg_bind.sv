// amp_seg_bind: binds the segment scheduler's checkers by module name: amp_seg_sched_chk to
// amp_seg_sched, amp_seg_job_chk to amp_seg_job (with the registers of its prepared-segment
// and placement instances, u_prep and u_place, named through them), amp_cksum_comb_chk to
// amp_cksum_comb, amp_seg_hold_chk to amp_seg_hold. The bind directives sit at
// compilation-unit scope, so they apply whatever the top module.

bind amp_seg_sched amp_seg_sched_chk #(
    .NumLanes  (NumLanes),
    .NumUnits  (NumUnits),
    .UnitFeeder(UnitFeeder),
    .UnitLane  (UnitLane)
) u_amp_seg_sched_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lane_take      (lane_take),
    .fork_q         (fork_q),
    .seg_ready      (seg_ready_i),
    .seg_q          (seg_q),
    .whole_ready    (job.req_class_ready[amp_pkg::JobWhole]),
    .job_whole_valid(job.req_valid && !multi_seg),
    .job_valid      (job.req_valid),
    .job_opcode     (job.req_desc.opcode),
    .job_ready      (job.req_ready),
    .lane_free      (lane_free),
    .seg_soon       (jb_seg_soon_any),
    .seg_fire       (jb_seg_fire),
    .seg_young      (jb_seg_fire && (seg_ent != ent_old_q)),
    .old_want       (jb_seg_want[ent_old_q]),
    .new_valid      ({jb_new_valid[1], jb_new_valid[0]}),
    .rel_take       (rel_valid_o & rel_ready_i),
    .lane_seg       (lane_job_q),
    .lane_ent       (lane_ent_q),
    .fd_err         (fd_err_i),
    .ent_stop       ({jb_stop[1], jb_stop[0]})
);

bind amp_seg_job amp_seg_job_chk #(
    .IdxW  (IdxW),
    .LanesW(LanesW),
    .AddrW (AddrW)
) u_amp_seg_job_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .run          (state_q == JbRun),
    .seg_fire     (seg_fire),
    .seg_dst_addr (seg_o.dst_addr),
    .seg_dst_cap  (seg_o.dst_cap),
    .dst          (dst_q),
    .cap          (cap_q),
    .mv_fire      (mv_cmd_valid_o && mv_cmd_ready_i),
    .mv_src       (mv_cmd_src_o),
    .mv_dst       (mv_cmd_dst_o),
    .mv_len       (mv_cmd_len_o),
    .mv_busy      (mv_busy),
    .mv_done      (mv_done_valid_i && mv_done_ready_o),
    .mv_done_own  (fin_wait_mv && !u_place.mv_fail_q),
    .mv_done_ok   (mv_done_err_i == amp_pkg::ErrNone),
    .mv_done_bytes(mv_done_bytes_i),
    .mv_own_len   (u_place.sl_bytes_q[u_place.fin_slot]),
    .plc_addr_ok  (u_place.plc_addr_q == dst_q + AddrW'(plc_off_q)),
    .plc_cur      (u_place.plc_cur_q),
    .rel_valid    (rel_valid_o),
    .place_first  (seg_fire && (active_q == '0) && !fin_wait_mv),
    .disp_in_place(disp_in_place),
    .pr_push      (u_prep.pr_push),
    .pr_idx       (u_prep.pr_idx_q),
    .lim_load     (lim_load),
    .active       (active_q),
    .lanes        (lanes_q),
    .disp_idx     (disp_idx_q),
    .fin_idx      (fin_idx_q),
    .plc_idx      (u_place.plc_idx_q),
    .comb_idx     (comb_idx_q),
    .count        (count),
    .res_valid    (res_valid_o),
    .res_ready    (res_ready_i),
    .new_fire     (new_fire),
    .stop         (stop_o)
);

bind amp_cksum_comb amp_cksum_comb_chk u_amp_cksum_comb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .res_valid_o(res_valid_o),
    .res_ready_i(res_ready_i),
    .res_crc_o  (res_crc_o),
    .res_adler_o(res_adler_o)
);

bind amp_seg_hold amp_seg_hold_chk #(
    .DataW (DataW),
    .Depth (Depth),
    .LevelW(LevelW),
    .AddrW (AddrW)
) u_amp_seg_hold_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .up_dat_valid(up.dat_valid),
    .up_dat_ready(up.dat_ready),
    .up_dat_last (up.dat_last),
    .up_dat_bytes(up.dat_bytes),
    .dn_cmd_valid(dn.cmd_valid),
    .dn_cmd_ready(dn.cmd_ready),
    .dn_cmd_addr (dn.cmd_addr),
    .dn_cmd_cap  (dn.cmd_cap),
    .dn_dat_valid(dn.dat_valid),
    .dn_dat_ready(dn.dat_ready),
    .dn_dat_data (dn.dat_data),
    .dn_dat_last (dn.dat_last),
    .rel_valid   (rel_valid_i),
    .rel_ready   (rel_ready_o),
    .held        (held_o),
    .issue       (state_q == StIssue),
    .fifo_level  (fifo_level)
);

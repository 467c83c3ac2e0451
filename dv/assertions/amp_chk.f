dv/assertions/amp_fifo_sync_chk.sv
dv/assertions/amp_fifo_ram_chk.sv
dv/assertions/amp_reg_slice_chk.sv
dv/assertions/amp_arb_rr_chk.sv
dv/assertions/amp_credit_cnt_chk.sv
dv/assertions/amp_sync_handshake_chk.sv
dv/assertions/amp_common_bind.sv
dv/assertions/amp_qm_cache_chk.sv
dv/assertions/amp_qm_fetch_chk.sv
dv/assertions/amp_qm_ring_chk.sv
dv/assertions/amp_job_if_chk.sv
dv/assertions/amp_qm_bind.sv
dv/assertions/amp_rdma_rob_chk.sv
dv/assertions/amp_rdma_id_chk.sv
dv/assertions/amp_rdma_list_chk.sv
dv/assertions/amp_rdma_ring_chk.sv
dv/assertions/amp_rdma_bind.sv
dv/assertions/amp_wdma_stage_chk.sv
dv/assertions/amp_wdma_bind.sv
dv/assertions/amp_wr_if_chk.sv
dv/assertions/amp_axi4_mgr_chk.sv
dv/assertions/amp_axil_sub_chk.sv
dv/assertions/amp_inf_fill_chk.sv
dv/assertions/amp_inf_dyn_hdr_chk.sv
dv/assertions/amp_inf_rdreq_chk.sv
dv/assertions/amp_inf_far_chk.sv
dv/assertions/amp_inf_decode_chk.sv
dv/assertions/amp_inf_push_chk.sv
dv/assertions/amp_copy_snap_chk.sv
dv/assertions/amp_inf_adv_chk.sv
dv/assertions/amp_inf_bind.sv
dv/assertions/amp_zstd_chk.sv
dv/assertions/amp_zstd_xxh64_chk.sv
dv/assertions/amp_zstd_far_chk.sv
dv/assertions/amp_zstd_fwd_chk.sv
dv/assertions/amp_zstd_wr_ck_chk.sv
dv/assertions/amp_zstd_bind.sv
dv/assertions/amp_lz4_chk.sv
dv/assertions/amp_lz4_bind.sv
dv/assertions/amp_top_bind.sv
dv/assertions/amp_huff_chk.sv
dv/assertions/amp_huff_out_chk.sv
dv/assertions/amp_huff_bind.sv
dv/assertions/amp_tok_buf_chk.sv
dv/assertions/amp_tok_tail_chk.sv
dv/assertions/amp_tok_buf_bind.sv
dv/assertions/amp_enc_chk.sv
dv/assertions/amp_enc_tab_chk.sv
dv/assertions/amp_enc_bind.sv
dv/assertions/amp_tok_row_chk.sv
dv/assertions/amp_tok_row_bind.sv
dv/assertions/amp_seg_sched_chk.sv
dv/assertions/amp_seg_job_chk.sv
dv/assertions/amp_seg_hold_chk.sv
dv/assertions/amp_cksum_comb_chk.sv
dv/assertions/amp_seg_bind.sv
dv/assertions/amp_dbg_chk.sv
dv/assertions/amp_dbg_win_chk.sv
dv/assertions/amp_dbg_halt_chk.sv
dv/assertions/amp_dbg_bind.sv
dv/assertions/amp_lane_chk.sv
dv/assertions/amp_lane_bind.sv
dv/assertions/amp_gather_chk.sv
dv/assertions/amp_gather_bind.sv
dv/assertions/amp_zstd_fse_tab_chk.sv
dv/assertions/amp_zstd_huf_tab_chk.sv
dv/assertions/amp_zstd_huf_pack_chk.sv
dv/assertions/amp_zstd_tab_bind.sv

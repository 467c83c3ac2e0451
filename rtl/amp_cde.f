rtl/pkg/amp_cfg_pkg.sv
rtl/pkg/amp_pkg.sv
rtl/enc/amp_enc_pkg.sv
rtl/inflate/amp_inf_pkg.sv
rtl/inflate/amp_zstd_pkg.sv
rtl/inflate/amp_zstd_blk_pkg.sv
rtl/gather/amp_gather_pkg.sv
rtl/if/amp_axi_rd_if.sv
rtl/if/amp_axi_wr_if.sv
rtl/if/amp_csr_if.sv
rtl/if/amp_dbg_blk_if.sv
rtl/if/amp_dbg_win_if.sv
rtl/if/amp_hist_if.sv
rtl/if/amp_htab_if.sv
rtl/if/amp_job_if.sv
rtl/if/amp_rd_if.sv
rtl/if/amp_seg_if.sv
rtl/if/amp_strm_if.sv
rtl/if/amp_tok_if.sv
rtl/if/amp_tok_row_if.sv
rtl/if/amp_wr_if.sv
rtl/common/amp_sync_2ff.sv
rtl/common/amp_rst_sync.sv
rtl/common/amp_rst_pipe.sv
rtl/common/amp_sync_handshake.sv
rtl/common/amp_ram_1p.sv
rtl/common/amp_ram_2p.sv
rtl/common/amp_fifo_sync.sv
rtl/common/amp_fifo_ram.sv
rtl/common/amp_reg_slice.sv
rtl/common/amp_arb_rr.sv
rtl/common/amp_credit_cnt.sv
rtl/common/amp_clk_gate.sv
rtl/huff/amp_huff_pkg.sv
rtl/dbg/amp_dbg_pkg.sv
rtl/huff/amp_huff_sort.sv
rtl/huff/amp_huff_merge.sv
rtl/huff/amp_huff_runsort.sv
rtl/huff/amp_huff_tree.sv
rtl/huff/amp_huff_limit.sv
rtl/huff/amp_huff_readout.sv
rtl/huff/amp_huff_lengths.sv
rtl/huff/amp_huff_rle.sv
rtl/huff/amp_huff_clbuild.sv
rtl/huff/amp_huff_codes.sv
rtl/huff/amp_huff_pack.sv
rtl/huff/amp_huff_out.sv
rtl/huff/amp_huff_builder.sv
rtl/cmp/amp_cmp_path.sv
rtl/inflate/amp_zstd_mul64.sv
rtl/inflate/amp_zstd_xxh_fin.sv
rtl/inflate/amp_zstd_xxh64.sv
rtl/inflate/amp_zstd_fwd.sv
rtl/inflate/amp_zstd_bwd.sv
rtl/inflate/amp_zstd_huf_pack.sv
rtl/inflate/amp_zstd_huf_dec.sv
rtl/inflate/amp_zstd_wdec.sv
rtl/inflate/amp_zstd_seq.sv
rtl/inflate/amp_zstd_resolve.sv
rtl/inflate/amp_zstd_exec.sv
rtl/inflate/amp_zstd_blk_ram.sv
rtl/inflate/amp_zstd_lit_hdr.sv
rtl/inflate/amp_zstd_blk_walk.sv
rtl/inflate/amp_zstd_seq_walk.sv
rtl/inflate/amp_zstd_blk.sv
rtl/inflate/amp_zstd_frame.sv
rtl/inflate/amp_lz4_len.sv
rtl/inflate/amp_lz4_far.sv
rtl/inflate/amp_lz4_dec.sv
rtl/inflate/amp_zstd_wr_ck.sv
rtl/inflate/amp_zstd_ncount.sv
rtl/inflate/amp_zstd_fse_spread.sv
rtl/inflate/amp_zstd_fse_tab.sv
rtl/inflate/amp_zstd_huf_tab.sv
rtl/copy/amp_copy_engine.sv
rtl/copy/amp_copy_cksum.sv
rtl/copy/amp_copy_pack.sv
rtl/enc/amp_enc_tab.sv
rtl/enc/amp_enc_rrd.sv
rtl/enc/amp_enc_code.sv
rtl/enc/amp_enc_merge.sv
rtl/enc/amp_enc_pack.sv
rtl/enc/amp_enc_seq.sv
rtl/enc/amp_enc_win.sv
rtl/enc/amp_encoder.sv
rtl/feed/amp_cksum.sv
rtl/feed/amp_cksum_comb.sv
rtl/feed/amp_feeder.sv
rtl/feed/amp_seg_split.sv
rtl/feed/amp_seg_mover.sv
rtl/feed/amp_seg_job_prep.sv
rtl/feed/amp_seg_job_place.sv
rtl/feed/amp_seg_job.sv
rtl/feed/amp_seg_sched.sv
rtl/feed/amp_seg_hold_fifo.sv
rtl/feed/amp_seg_hold.sv
rtl/inflate/amp_inf_bitbuf.sv
rtl/inflate/amp_inf_job_result.sv
rtl/inflate/amp_inf_save_point.sv
rtl/inflate/amp_inf_block_hold.sv
rtl/inflate/amp_inf_ctrl.sv
rtl/inflate/amp_inf_rdreq.sv
rtl/inflate/amp_inf_restore.sv
rtl/inflate/amp_inf_ctx.sv
rtl/inflate/amp_inf_decode.sv
rtl/inflate/amp_inf_cl_dec.sv
rtl/inflate/amp_inf_dyn_hdr.sv
rtl/inflate/amp_inf_fill.sv
rtl/inflate/amp_inf_hdr.sv
rtl/inflate/amp_inf_lane.sv
rtl/inflate/amp_inf_path.sv
rtl/lane/amp_lane_bank_arb.sv
rtl/lane/amp_lane_compare.sv
rtl/lane/amp_lane_hash.sv
rtl/lane/amp_lane_history.sv
rtl/lane/amp_lane_table.sv
rtl/lane/amp_match_lane.sv
rtl/lane/amp_match_sel.sv
rtl/lane/amp_match_sel_plan.sv
rtl/qm/amp_qm.sv
rtl/qm/amp_qm_cache.sv
rtl/qm/amp_qm_check.sv
rtl/qm/amp_qm_cmpl.sv
rtl/qm/amp_qm_msi.sv
rtl/qm/amp_qm_dispatch.sv
rtl/qm/amp_qm_fetch.sv
rtl/qm/amp_qm_regs.sv
rtl/qm/amp_qm_ring.sv
rtl/qm/amp_qm_sched.sv
rtl/rdma/amp_rdma.sv
rtl/rdma/amp_rdma_align.sv
rtl/rdma/amp_rdma_list.sv
rtl/rdma/amp_rdma_order.sv
rtl/rdma/amp_rdma_rob.sv
rtl/rdma/amp_rdma_split.sv
rtl/gather/amp_gather_walk.sv
rtl/gather/amp_gather_pack.sv
rtl/gather/amp_gather.sv
rtl/gather/amp_gather_jobs.sv
rtl/regs/amp_axil_sub.sv
rtl/regs/amp_csr_status.sv
rtl/regs/amp_reg_router.sv
rtl/regs/amp_regs.sv
rtl/regs/amp_regs_global.sv
rtl/tokbuf/amp_tok_hist_slot.sv
rtl/tokbuf/amp_tok_hist.sv
rtl/tokbuf/amp_tok_row_store.sv
rtl/tokbuf/amp_tok_tail.sv
rtl/tokbuf/amp_tok_buf.sv
rtl/wdma/amp_wdma.sv
rtl/wdma/amp_wdma_stage.sv
rtl/wdma/amp_wdma_pack.sv
rtl/wdma/amp_wdma_resp.sv
rtl/dbg/amp_dbg_win.sv
rtl/dbg/amp_dbg_halt.sv
rtl/dbg/amp_dbg_events.sv
rtl/dbg/amp_dbg_cnt.sv
rtl/dbg/amp_dbg_trace.sv
rtl/dbg/amp_dbg_ring.sv
rtl/dbg/amp_dbg.sv
rtl/top/amp_cde_top.sv
rtl/qm/amp_qm_flat.sv
rtl/rdma/amp_rdma_flat.sv
rtl/wdma/amp_wdma_flat.sv
rtl/lane/amp_match_lane_flat.sv
rtl/enc/amp_encoder_flat.sv
rtl/huff/amp_huff_builder_flat.sv
rtl/tokbuf/amp_tok_buf_flat.sv
rtl/copy/amp_copy_engine_flat.sv
rtl/inflate/amp_inf_lane_flat.sv
rtl/inflate/amp_zstd_blk_flat.sv
rtl/feed/amp_feeder_flat.sv
rtl/feed/amp_seg_sched_flat.sv
rtl/gather/amp_gather_flat.sv
rtl/gather/amp_gather_jobs_flat.sv
rtl/dbg/amp_dbg_flat.sv
rtl/regs/amp_regs_flat.sv

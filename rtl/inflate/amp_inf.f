rtl/inflate/amp_inf_pkg.sv
rtl/inflate/amp_zstd_pkg.sv
rtl/inflate/amp_zstd_blk_pkg.sv
rtl/inflate/amp_inf_bitbuf.sv
rtl/inflate/amp_inf_hdr.sv
rtl/inflate/amp_inf_cl_dec.sv
rtl/inflate/amp_inf_dyn_hdr.sv
rtl/inflate/amp_inf_fill.sv
rtl/inflate/amp_inf_decode.sv
rtl/inflate/amp_inf_rdreq.sv
rtl/inflate/amp_inf_restore.sv
rtl/inflate/amp_inf_job_result.sv
rtl/inflate/amp_inf_save_point.sv
rtl/inflate/amp_inf_block_hold.sv
rtl/inflate/amp_inf_ctrl.sv
rtl/inflate/amp_inf_ctx.sv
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
rtl/copy/amp_copy_cksum.sv
rtl/copy/amp_copy_pack.sv
rtl/copy/amp_copy_engine.sv
rtl/inflate/amp_inf_lane.sv
rtl/copy/amp_copy_engine_flat.sv
rtl/inflate/amp_inf_lane_flat.sv
rtl/inflate/amp_inf_path.sv

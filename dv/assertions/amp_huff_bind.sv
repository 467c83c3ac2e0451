// amp_huff_bind: binds amp_huff_chk to every amp_huff_builder, by module name. Internal
// signals of the stages are taken by hierarchical name from the bound instance.

bind amp_huff_builder amp_huff_chk #(
    .NumLanes(NumLanes),
    .K       (K)
) u_amp_huff_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hist_ready     (hist_ready),
    .htab_valid     (htab_valid),
    .htab_ready     (htab_ready),
    .out_kind       (out_kind),
    .out_choice     (out_choice),
    .out_cost       (out_cost),
    .out_hdr_bits   (out_hdr_bits),
    .out_hdr_nbits  (out_hdr_nbits),
    .out_last       (out_last),
    .out_code       ({out_code_rev, out_code_len}),
    .sort_out_valid (u_sort.out_valid_o),
    .sort_head_valid(u_sort.cell_valid_q[0]),
    .sort_head_seg  (u_sort.cell_seg_q[0]),
    .sort_open_seg  (u_sort.open_seg_q),
    .sort_ins_fire  (u_sort.ins_fire),
    .sort_drain_fire(u_sort.drain_fire),
    .sort_last_valid(u_sort.cell_valid_q[amp_huff_pkg::NumBins-1]),
    .tree_b_cnt     (32'(u_tree.b_cnt_q)),
    .tree_b_depth   (32'(amp_huff_pkg::LitBins / 2 + 1)),
    .fifo_wr_valid  ({u_out.beat_wr_valid, u_out.field_wr_valid}),
    .fifo_wr_ready  ({u_out.beat_wr_ready, u_out.field_wr_ready})
);

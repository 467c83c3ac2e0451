// amp_huff_bind: binds the table builder's checkers by module name: amp_huff_chk to every
// amp_huff_builder (internal signals of its stages by hierarchical name) and
// amp_huff_out_chk to every lane's amp_huff_out.

bind amp_huff_builder amp_huff_chk #(
    .NumLanes(NumLanes)
) u_amp_huff_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .hist_ready         (hist_ready),
    .code_rd_req        (code_rd_req),
    .code_rd_gnt        (code_rd_gnt),
    .hdr_rd_req         (hdr_rd_req),
    .hdr_rd_gnt         (hdr_rd_gnt),
    .pack_field_wr_valid(u_pack.field_wr_valid),
    .pack_field_wr_ready(u_pack.field_wr_ready),
    .sort_out_valid     (u_sort.u_runs.out_valid_o),
    .sort_head_valid    (u_sort.u_runs.cell_valid_q[0]),
    .sort_head_seg      (u_sort.u_runs.cell_seg_q[0]),
    .sort_open_seg      (u_sort.u_runs.open_seg_q),
    .sort_ins_fire      (u_sort.u_runs.ins_fire),
    .sort_drain_fire    (u_sort.u_runs.drain_fire),
    .sort_last_valid    (u_sort.u_runs.cell_valid_q[amp_huff_pkg::RunCells-1]),
    .tree_b_cnt         (32'(u_tree.b_cnt_q)),
    .tree_b_depth       (32'(amp_huff_pkg::LitBins / 2 + 1))
);

bind amp_huff_out amp_huff_out_chk #(
    .K(K)
) u_amp_huff_out_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .out_valid_o    (out_valid_o),
    .out_ready_i    (out_ready_i),
    .out_kind_o     (out_kind_o),
    .out_choice_o   (out_choice_o),
    .out_cost_o     (out_cost_o),
    .out_code_rev_o (out_code_rev_o),
    .out_code_len_o (out_code_len_o),
    .out_hdr_bits_o (out_hdr_bits_o),
    .out_hdr_nbits_o(out_hdr_nbits_o),
    .out_last_o     (out_last_o),
    .beat_wr_valid  (beat_wr_valid),
    .beat_wr_ready  (beat_wr_ready)
);

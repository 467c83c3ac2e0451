// amp_encoder: encoder and bit packer of one compression lane (doc/units/encoder.rst).
// Function: turns the token buffer's block records and token rows of a segment into the
//   segment's compressed bytes (doc/compressed_output.rst: fixed, dynamic and stored blocks,
//   the huff=auto choice of the builder, zlib and gzip header and trailer, empty stored block
//   at a segment end) and writes them through the lane's write-DMA requester. amp_enc_tab
//   loads the builder's code tables and header bits; amp_enc_seq issues one group of W slots
//   a cycle; amp_enc_code looks up codes and extra bits; log2(W) amp_enc_merge levels join
//   the slots; amp_enc_pack packs the bits into DataW-bit beats. amp_enc_rrd re-reads the
//   source of a block stored under huff=auto through the lane's second read requester.
// Latency: a token row reaches the write data port 8 + log2(W) cycles after it is taken.
// Throughput: one row of W tokens a cycle (fixed, dynamic), W bytes (stored segment) or one
//   read beat (stored under auto); output one DataW-bit beat a cycle.
// Handshakes: seg, rows (blk_* and row_*), htab, rd (amp_rd_if), wr (amp_wr_if) and done_* are
//   AXI-style; trl_valid_i is a level that stays high once the trailer values are final.
module amp_encoder #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W      = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW = $clog2(W + 1),
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config)
) (
    // Clock and synchronous active-low reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Segment command
           amp_seg_if.dst             seg,
    // Block records and token rows from the token buffer (amp_tok_row_if)
           amp_tok_row_if.dst         rows,
    // Code-table results of the Huffman table builder
           amp_htab_if.dst            htab,
    // Read-DMA requester of the source re-read
           amp_rd_if.requester        rd,
    // Trailer values: Adler-32 (zlib) or CRC-32 (gzip), source length modulo 2**32
    input  logic                      trl_valid_i,
    input  logic               [31:0] trl_checksum_i,
    input  logic               [31:0] trl_isize_i,
    // Write-DMA requester: command, data, completion
           amp_wr_if.requester        wr,
    // Segment result
    output logic                      done_valid_o,
    input  logic                      done_ready_i,
    output amp_pkg::amp_err_e         done_err_o,
    output logic               [31:0] done_bytes_o,
    // Status: a segment is taken; standing between blocks (amp_enc_seq, debug block hold)
    output logic                      busy_o,
    output logic                      blk_wait_o,
    // Code-table window (debug reads)
           amp_dbg_win_if.tgt         win
);

  import amp_enc_pkg::*;

  localparam int unsigned GrpW = W * SlotW;
  localparam int unsigned Levels = $clog2(W);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_encoder: unknown Config");
  end
  if ((1 << Levels) != W) begin : gen_check_w
    $fatal(1, "amp_encoder: lane width must be a power of two");
  end

  logic                                              adv;

  // Code tables, header rows and block codings
  logic                                              info_valid;
  logic                                              info_ready;
  amp_pkg::amp_huff_e                                info_choice;
  logic                                              hdr_valid;
  logic                                              hdr_ready;
  logic               [     W-1:0][      31:0]       hdr_bits;
  logic               [CountW-1:0]                   hdr_count;
  logic                                              hdr_end;
  logic               [       5:0]                   hdr_last_nbits;
  logic               [       1:0]                   set_full;
  logic                                              rel;
  logic                                              rel_set;
  logic                                              lit_rd_en;
  logic               [     W-1:0][       6:0]       lit_rd_addr;
  logic               [     W-1:0][      63:0]       lit_rd_row;
  logic                                              lit_row_used;
  logic                                              win_rd_en;
  logic               [       6:0]                   win_rd_addr;
  logic                                              ld_set;
  logic               [       1:0][HiSyms-1:0][15:0] hi_tab;
  logic               [       1:0][HiSyms-1:0][15:0] dist_tab;

  amp_enc_tab #(
      .Config(Config)
  ) u_tab (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .htab            (htab),
      .info_valid_o    (info_valid),
      .info_ready_i    (info_ready),
      .info_choice_o   (info_choice),
      .hdr_valid_o     (hdr_valid),
      .hdr_ready_i     (hdr_ready),
      .hdr_bits_o      (hdr_bits),
      .hdr_count_o     (hdr_count),
      .hdr_end_o       (hdr_end),
      .hdr_last_nbits_o(hdr_last_nbits),
      .set_full_o      (set_full),
      .rel_i           (rel),
      .rel_set_i       (rel_set),
      .lit_rd_en_i     (lit_rd_en),
      .lit_rd_addr_i   (lit_rd_addr),
      .lit_rd_row_o    (lit_rd_row),
      .win_rd_en_i     (win_rd_en),
      .win_rd_addr_i   (win_rd_addr),
      .ld_set_o        (ld_set),
      .hi_tab_o        (hi_tab),
      .dist_tab_o      (dist_tab)
  );

  // Source re-read of blocks stored under huff=auto
  logic                             rr_cmd_valid;
  logic                             rr_cmd_ready;
  logic [amp_cfg_pkg::AxiAddrW-1:0] rr_cmd_addr;
  logic [                     31:0] rr_cmd_len;
  logic                             unused_rd_idle;

  amp_enc_rrd u_rrd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(rr_cmd_valid),
      .cmd_ready_o(rr_cmd_ready),
      .cmd_addr_i (rr_cmd_addr),
      .cmd_len_i  (rr_cmd_len),
      .req_valid_o(rd.req_valid),
      .req_ready_i(rd.req_ready),
      .req_addr_o (rd.req_addr),
      .req_len_o  (rd.req_len)
  );

  // A re-read always runs to its end: the sequencer takes every piece it asked for, also when
  // the job is aborted (the segment then still ends at its last token row), so the requester
  // never cancels and needs no idle indication.
  assign rd.abort       = 1'b0;
  assign unused_rd_idle = rd.idle;

  // Sequencer
  logic                                                 grp_valid;
  amp_grp_kind_e                                        grp_kind;
  amp_pkg::amp_tok_t [W-1:0]                            grp_tok;
  logic              [W-1:0]                            grp_slot_en;
  logic              [W-1:0][                     31:0] grp_raw_val;
  logic              [W-1:0][amp_enc_pkg::SlotLenW-1:0] grp_raw_len;
  logic                                                 grp_set;
  logic                                                 grp_rel;
  logic                                                 grp_align;
  logic                                                 grp_flush;

  amp_enc_seq #(
      .Config(Config)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adv_i           (adv),
      .seg_valid_i     (seg.valid),
      .seg_ready_o     (seg.ready),
      .seg_i           (seg.seg),
      .blk_valid_i     (rows.blk_valid),
      .blk_ready_o     (rows.blk_ready),
      .blk_seg_end_i   (rows.blk_seg_end),
      .blk_bytes_i     (rows.blk_bytes),
      .row_valid_i     (rows.row_valid),
      .row_ready_o     (rows.row_ready),
      .row_tok_i       (rows.row_tok),
      .row_count_i     (rows.row_count),
      .row_blk_end_i   (rows.row_blk_end),
      .row_seg_end_i   (rows.row_seg_end),
      .info_valid_i    (info_valid),
      .info_ready_o    (info_ready),
      .info_choice_i   (info_choice),
      .hdr_valid_i     (hdr_valid),
      .hdr_ready_o     (hdr_ready),
      .hdr_bits_i      (hdr_bits),
      .hdr_count_i     (hdr_count),
      .hdr_end_i       (hdr_end),
      .hdr_last_nbits_i(hdr_last_nbits),
      .set_full_i      (set_full),
      .rr_cmd_valid_o  (rr_cmd_valid),
      .rr_cmd_ready_i  (rr_cmd_ready),
      .rr_cmd_addr_o   (rr_cmd_addr),
      .rr_cmd_len_o    (rr_cmd_len),
      .rr_rsp_valid_i  (rd.rsp_valid),
      .rr_rsp_ready_o  (rd.rsp_ready),
      .rr_rsp_data_i   (rd.rsp_data),
      .rr_rsp_bytes_i  (rd.rsp_bytes),
      .rr_rsp_last_i   (rd.rsp_last),
      .rr_rsp_err_i    (rd.rsp_err),
      .trl_valid_i     (trl_valid_i),
      .trl_checksum_i  (trl_checksum_i),
      .trl_isize_i     (trl_isize_i),
      .cmd_valid_o     (wr.cmd_valid),
      .cmd_ready_i     (wr.cmd_ready),
      .cmd_addr_o      (wr.cmd_addr),
      .cmd_cap_o       (wr.cmd_cap),
      .wdone_valid_i   (wr.done_valid),
      .wdone_ready_o   (wr.done_ready),
      .wdone_err_i     (wr.done_err),
      .wdone_bytes_i   (wr.done_bytes),
      .grp_valid_o     (grp_valid),
      .grp_kind_o      (grp_kind),
      .grp_tok_o       (grp_tok),
      .grp_slot_en_o   (grp_slot_en),
      .grp_raw_val_o   (grp_raw_val),
      .grp_raw_len_o   (grp_raw_len),
      .grp_set_o       (grp_set),
      .grp_rel_o       (grp_rel),
      .grp_align_o     (grp_align),
      .grp_flush_o     (grp_flush),
      .done_valid_o    (done_valid_o),
      .done_ready_i    (done_ready_i),
      .done_err_o      (done_err_o),
      .done_bytes_o    (done_bytes_o),
      .busy_o          (busy_o),
      .blk_wait_o      (blk_wait_o)
  );

  // Code look-up
  logic                                    code_valid;
  logic [W-1:0][                SlotW-1:0] code_field;
  logic [W-1:0][amp_enc_pkg::SlotLenW-1:0] code_len;
  logic                                    code_align;
  logic                                    code_flush;

  amp_enc_code #(
      .Slots(W)
  ) u_code (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .adv_i         (adv),
      .in_valid_i    (grp_valid),
      .in_kind_i     (grp_kind),
      .in_tok_i      (grp_tok),
      .in_slot_en_i  (grp_slot_en),
      .in_raw_val_i  (grp_raw_val),
      .in_raw_len_i  (grp_raw_len),
      .in_set_i      (grp_set),
      .in_rel_i      (grp_rel),
      .in_align_i    (grp_align),
      .in_flush_i    (grp_flush),
      .lit_rd_en_o   (lit_rd_en),
      .lit_rd_addr_o (lit_rd_addr),
      .lit_row_used_o(lit_row_used),
      .lit_rd_row_i  (lit_rd_row),
      .hi_tab_i      (hi_tab),
      .dist_tab_i    (dist_tab),
      .rel_o         (rel),
      .rel_set_o     (rel_set),
      .out_valid_o   (code_valid),
      .out_field_o   (code_field),
      .out_len_o     (code_len),
      .out_align_o   (code_align),
      .out_flush_o   (code_flush)
  );

  // Code-table window: debug reads of the set loaded last
  amp_enc_win u_win (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .win           (win),
      .lit_rd_en_i   (lit_rd_en),
      .lit_row_used_i(lit_row_used),
      .rd_en_o       (win_rd_en),
      .rd_addr_o     (win_rd_addr),
      .rd_row_i      (lit_rd_row[0]),
      .hi_tab_i      (hi_tab),
      .dist_tab_i    (dist_tab),
      .ld_set_i      (ld_set)
  );

  // Merge tree: level l holds W >> l fields of SlotW << l bits (GrpW bits in all).
  logic                         lvl_valid[Levels+1];
  logic [GrpW-1:0]              lvl_bits [Levels+1];
  logic [   W-1:0][GrpLenW-1:0] lvl_len  [Levels+1];
  logic                         lvl_align[Levels+1];
  logic                         lvl_flush[Levels+1];

  assign lvl_valid[0] = code_valid;
  assign lvl_bits[0]  = code_field;
  assign lvl_align[0] = code_align;
  assign lvl_flush[0] = code_flush;

  for (genvar s = 0; s < W; s++) begin : gen_len0
    assign lvl_len[0][s] = GrpLenW'(code_len[s]);
  end

  for (genvar l = 0; l < Levels; l++) begin : gen_level
    localparam int unsigned Num = W >> l;
    logic [Num/2-1:0][GrpLenW-1:0] out_len;

    amp_enc_merge #(
        .Num (Num),
        .InW (SlotW << l),
        .LenW(GrpLenW)
    ) u_merge (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .adv_i      (adv),
        .in_valid_i (lvl_valid[l]),
        .in_field_i (lvl_bits[l]),
        .in_len_i   (lvl_len[l][Num-1:0]),
        .in_align_i (lvl_align[l]),
        .in_flush_i (lvl_flush[l]),
        .out_valid_o(lvl_valid[l+1]),
        .out_field_o(lvl_bits[l+1]),
        .out_len_o  (out_len),
        .out_align_o(lvl_align[l+1]),
        .out_flush_o(lvl_flush[l+1])
    );

    assign lvl_len[l+1] = (W * GrpLenW)'(out_len);
  end

  // Bit accumulator and output beats
  amp_enc_pack #(
      .GrpW (GrpW),
      .DataW(DataW)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adv_o      (adv),
      .in_valid_i (lvl_valid[Levels]),
      .in_bits_i  (lvl_bits[Levels]),
      .in_len_i   (lvl_len[Levels][0]),
      .in_align_i (lvl_align[Levels]),
      .in_flush_i (lvl_flush[Levels]),
      .out_valid_o(wr.dat_valid),
      .out_ready_i(wr.dat_ready),
      .out_data_o (wr.dat_data),
      .out_bytes_o(wr.dat_bytes),
      .out_last_o (wr.dat_last)
  );

endmodule

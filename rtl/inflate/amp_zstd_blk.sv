// amp_zstd_blk: a Zstandard compressed block ("Zstandard Compression Format", section
//   "Compressed_Block"); doc/units/zstd_decoder.rst, "Compressed blocks".
// Function: the block decoder's sub-units and their connections. amp_zstd_blk_walk copies the
//   block into the block RAM (amp_zstd_blk_ram) and walks the literals section: tree
//   description (direct weights into amp_zstd_huf_tab, or FSE-coded weights through
//   amp_zstd_fse_tab and amp_zstd_wdec) or the frame's last table; jump table; one or four
//   Huffman streams (amp_zstd_huf_dec, side by side) into the literal RAM. amp_zstd_seq_walk
//   walks the sequences section header and the three tables; the sequence bitstream
//   (amp_zstd_seq) is executed by amp_zstd_exec as copy-engine commands (and far reads of
//   history past 32 KiB, passed through to the lane).
// Latency: the copy-in at 16 bytes a cycle, then the section walk (the unit page gives the
//   cycles of each part).
// Handshakes: start_i (one cycle, idle unit) with the block's size, offsets and limits;
//   frame_start_i at each frame header; clear_i at each job start. adv_o advances the bit
//   buffer during the copy-in. Commands only while cmd_room_i. done_o (out_bytes_o) or fail_o
//   (fail_code_o, fail_off_o: a bit offset in the source) is one cycle and ends the block.
module amp_zstd_blk
  import amp_inf_pkg::*;
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
#(
    parameter  int unsigned FarDataW  = 256,
    localparam int unsigned FarBytesW = $clog2(FarDataW / 8 + 1)
) (
    // Clock, synchronous active-low reset, job start
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    // Frame and block start
    input  logic                                frame_start_i,
    input  logic                                start_i,
    input  logic              [   BlkByteW-1:0] bsz_i,
    input  logic              [           31:0] hdr_abs_i,
    input  logic              [   BlkByteW-1:0] bmax_i,
    input  logic              [           23:0] window_i,
    input  logic              [           31:0] frame_bytes_i,
    input  logic              [           31:0] room_i,
    // Bit buffer (byte-aligned view at the pointer)
    input  logic              [          127:0] bytes_i,
    input  logic              [            7:0] nb_i,
    input  logic                                in_end_i,
    input  logic              [           31:0] abs_i,
    output logic              [            7:0] adv_o,
    // Commands to the copy engine
    output logic                                cmd_valid_o,
    output amp_copy_op_e                        cmd_op_o,
    output logic              [   CopyCntW-1:0] cmd_bytes_o,
    output logic              [CopyBytes*8-1:0] cmd_data_o,
    input  logic                                cmd_room_i,
    // Far history read back from the destination (amp_zstd_exec)
    input  logic                                far_ok_i,
    input  logic              [           31:0] produced_i,
    input  logic              [           31:0] acked_i,
    output logic                                far_mode_o,
    output logic                                far_valid_o,
    input  logic                                far_ready_i,
    output logic              [           31:0] far_off_o,
    output logic              [           31:0] far_len_o,
    input  logic                                far_dvalid_i,
    output logic                                far_dready_o,
    input  logic              [   FarDataW-1:0] far_data_i,
    input  logic              [  FarBytesW-1:0] far_bytes_i,
    input  logic                                far_last_i,
    input  logic              [            1:0] far_err_i,
    // End of the block
    output logic                                done_o,
    output logic              [   BlkByteW-1:0] out_bytes_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o,
    output logic              [           31:0] fail_off_o
);

  localparam int unsigned Streams = 4;
  localparam int unsigned Req = Streams + 2;  // backward windows, forward window, executor
  localparam int unsigned ReqFwd = Streams;
  localparam int unsigned ReqExec = Streams + 1;

  logic                                 srst_n;
  // Block RAM and its port
  logic                                 copy;
  logic                                 cap_we;
  logic              [    BlkWordW-1:0] cap_addr;
  logic              [    BlkDataW-1:0] bram_rdata;
  logic              [         Req-1:0] rq;
  logic              [    BlkWordW-1:0] rq_addr        [    Req];
  logic              [         Req-1:0] gnt;
  logic              [         Req-1:0] rvalid;
  // Literal RAM
  logic              [    BlkDataW-1:0] lram_rdata;
  logic              [     Streams-1:0] lw_req;
  logic              [    BlkWordW-1:0] lw_addr        [Streams];
  logic              [    BlkDataW-1:0] lw_data        [Streams];
  logic              [     Streams-1:0] lw_gnt;
  // Forward window: the block walk's and the sequences walk's requests
  logic                                 fwd_seek;
  logic              [    BlkByteW-1:0] fwd_seek_byte;
  logic                                 fwd_adv;
  logic              [             6:0] fwd_adv_n;
  logic                                 fwd_valid;
  logic              [            63:0] fwd_view;
  logic              [     BlkBitW-1:0] fwd_pos;
  logic                                 bk_seek;
  logic              [    BlkByteW-1:0] bk_seek_byte;
  logic                                 bk_adv;
  logic                                 sw_seek;
  logic              [    BlkByteW-1:0] sw_seek_byte;
  logic                                 sw_adv;
  // Backward windows
  logic              [     Streams-1:0] bw_load;
  logic              [    BlkByteW-1:0] bw_start       [Streams];
  logic              [    BlkByteW-1:0] bw_end         [Streams];
  logic              [     Streams-1:0] bk_bw_load;
  logic              [    BlkByteW-1:0] bk_bw_start    [Streams];
  logic              [    BlkByteW-1:0] bk_bw_end      [Streams];
  logic                                 sw_bw_load;
  logic              [    BlkByteW-1:0] sw_bw_start;
  logic              [    BlkByteW-1:0] sw_bw_end;
  logic              [     Streams-1:0] bw_ready;
  logic              [     Streams-1:0] bw_nopad;
  logic              [     Streams-1:0] bw_valid;
  logic              [            63:0] bw_win         [Streams];
  logic signed       [    BwdLeftW-1:0] bw_left        [Streams];
  logic              [     Streams-1:0] bw_take;
  logic              [             6:0] bw_take_n      [Streams];
  // Huffman stream decoders
  logic                                 hd_start;
  logic              [     Streams-1:0] hd_take;
  logic              [             6:0] hd_take_n      [Streams];
  logic              [     Streams-1:0] hd_done;
  logic              [     Streams-1:0] hd_err;
  logic              [    BlkByteW-1:0] hd_count       [Streams];
  // FSE table unit
  logic                                 huf_build;
  logic              [     BlkBitW-1:0] huf_lim;
  logic                                 ft_start;
  fse_kind_e                            ft_kind;
  fse_mode_e                            ft_mode;
  logic              [     FseSymW-1:0] ft_rle;
  fse_kind_e                            ft_kind_q;
  logic              [             5:0] ft_avail;
  logic              [             5:0] ft_adv;
  logic                                 ft_wr;
  logic              [    FseAddrW-1:0] ft_waddr;
  fse_entry_t                           ft_wentry;
  logic                                 ft_done;
  logic              [     FseLogW-1:0] ft_log;
  logic              [             7:0] ft_bytes;
  logic                                 ft_err;
  // Huffman table unit
  logic                                 ht_start;
  logic                                 ht_w_valid;
  logic                                 ht_w_ready;
  logic              [  HufWeightW-1:0] ht_w;
  logic                                 ht_w_last;
  logic                                 ht_wr;
  logic              [    HufAddrW-1:0] ht_waddr;
  huf_entry_t                           ht_wentry;
  logic                                 hw_wr;
  logic              [HufWordAddrW-1:0] hw_waddr;
  logic              [    HufWordW-1:0] hw_wword;
  logic                                 ht_done;
  logic              [             3:0] ht_maxb;
  logic                                 ht_err;
  logic              [             3:0] maxb;
  logic                                 dw_valid;
  logic                                 dw_last;
  logic              [  HufWeightW-1:0] dw_w;
  // Weights decoder
  logic                                 wd_start;
  logic                                 wd_take;
  logic              [             6:0] wd_take_n;
  logic                                 wd_w_valid;
  logic              [  HufWeightW-1:0] wd_w;
  logic                                 wd_w_last;
  logic                                 wd_done;
  logic                                 wd_err;
  logic                                 in_wdec;
  // Block parameters and literals section
  logic              [    BlkByteW-1:0] bsz;
  logic              [    BlkByteW-1:0] bmax;
  logic              [            23:0] window;
  logic              [            31:0] fbytes;
  logic              [            31:0] room;
  lit_src_e                             lsrc;
  logic                                 four;
  logic              [    BlkByteW-1:0] regen;
  logic              [    BlkByteW-1:0] lbase;
  logic              [             7:0] rle;
  // Sequences walk
  logic                                 sw_start;
  logic              [     BlkPosW-1:0] sw_pos;
  logic                                 sw_busy;
  logic                                 sw_done;
  logic                                 sw_fail;
  amp_pkg::amp_err_e                    sw_fail_code;
  logic              [     BlkPosW-1:0] sw_fail_at;
  logic                                 sw_fail_hdr;
  logic              [            16:0] nseq;
  logic              [     FseLogW-1:0] seq_log        [      3];
  logic                                 in_seq;
  // Sequences and execution
  logic                                 sq_start;
  logic                                 sq_take;
  logic              [             6:0] sq_take_n;
  logic                                 sq_tok_valid;
  logic                                 sq_tok_ready;
  seq_tok_t                             sq_tok;
  logic                                 sq_busy;
  logic                                 ex_start;
  logic                                 ex_end_tok;
  logic                                 ex_tok_valid;
  logic                                 ex_tok_ready;
  seq_tok_t                             ex_tok;
  logic                                 ex_blk_req;
  logic              [    BlkWordW-1:0] ex_blk_addr;
  logic                                 ex_lit_req;
  logic              [    BlkWordW-1:0] ex_lit_addr;
  logic                                 ex_done;
  logic                                 ex_fail;
  amp_pkg::amp_err_e                    ex_fail_code;
  logic                                 ex_fail_stream;

  // Sub-units restart at each job
  assign srst_n = rst_ni && !clear_i;

  // ---------------------------------------------------------------------------------------
  // Walks
  amp_zstd_blk_walk #(
      .Streams(Streams)
  ) u_blk_walk (
      .clk_i          (clk_i),
      .rst_ni         (srst_n),
      .frame_start_i  (frame_start_i),
      .start_i        (start_i),
      .bsz_i          (bsz_i),
      .hdr_abs_i      (hdr_abs_i),
      .bmax_i         (bmax_i),
      .window_i       (window_i),
      .frame_bytes_i  (frame_bytes_i),
      .room_i         (room_i),
      .nb_i           (nb_i),
      .in_end_i       (in_end_i),
      .abs_i          (abs_i),
      .adv_o          (adv_o),
      .copy_o         (copy),
      .cap_we_o       (cap_we),
      .cap_addr_o     (cap_addr),
      .fwd_valid_i    (fwd_valid),
      .fwd_view_i     (fwd_view),
      .fwd_seek_o     (bk_seek),
      .fwd_seek_byte_o(bk_seek_byte),
      .fwd_adv_o      (bk_adv),
      .fwd_adv_n_o    (fwd_adv_n),
      .huf_build_o    (huf_build),
      .huf_lim_o      (huf_lim),
      .ft_adv_i       (ft_adv),
      .ft_done_i      (ft_done),
      .ft_bytes_i     (ft_bytes),
      .ft_err_i       (ft_err),
      .ht_start_o     (ht_start),
      .dw_valid_o     (dw_valid),
      .dw_last_o      (dw_last),
      .dw_w_o         (dw_w),
      .ht_w_ready_i   (ht_w_ready),
      .ht_done_i      (ht_done),
      .ht_maxb_i      (ht_maxb),
      .ht_err_i       (ht_err),
      .maxb_o         (maxb),
      .wd_start_o     (wd_start),
      .in_wdec_o      (in_wdec),
      .wd_err_i       (wd_err),
      .bw_load_o      (bk_bw_load),
      .bw_start_o     (bk_bw_start),
      .bw_end_o       (bk_bw_end),
      .hd_start_o     (hd_start),
      .hd_count_o     (hd_count),
      .hd_done_i      (hd_done),
      .hd_err_i       (hd_err),
      .bsz_o          (bsz),
      .bmax_o         (bmax),
      .window_o       (window),
      .frame_bytes_o  (fbytes),
      .room_o         (room),
      .lit_src_o      (lsrc),
      .lit_four_o     (four),
      .lit_total_o    (regen),
      .lit_base_o     (lbase),
      .rle_byte_o     (rle),
      .seq_start_o    (sw_start),
      .seq_pos_o      (sw_pos),
      .seq_done_i     (sw_done),
      .seq_fail_i     (sw_fail),
      .seq_fail_code_i(sw_fail_code),
      .seq_fail_at_i  (sw_fail_at),
      .seq_fail_hdr_i (sw_fail_hdr),
      .done_o         (done_o),
      .fail_o         (fail_o),
      .fail_code_o    (fail_code_o),
      .fail_off_o     (fail_off_o)
  );

  amp_zstd_seq_walk u_seq_walk (
      .clk_i           (clk_i),
      .rst_ni          (srst_n),
      .block_start_i   (start_i),
      .frame_start_i   (frame_start_i),
      .bsz_i           (bsz),
      .start_i         (sw_start),
      .pos_i           (sw_pos),
      .fwd_valid_i     (fwd_valid),
      .fwd_view_i      (fwd_view),
      .fwd_pos_i       (fwd_pos),
      .fwd_seek_o      (sw_seek),
      .fwd_seek_byte_o (sw_seek_byte),
      .fwd_adv_o       (sw_adv),
      .huf_build_i     (huf_build),
      .huf_lim_i       (huf_lim),
      .ft_start_o      (ft_start),
      .ft_kind_o       (ft_kind),
      .ft_mode_o       (ft_mode),
      .ft_rle_o        (ft_rle),
      .ft_kind_q_o     (ft_kind_q),
      .ft_avail_o      (ft_avail),
      .ft_adv_i        (ft_adv),
      .ft_done_i       (ft_done),
      .ft_log_i        (ft_log),
      .ft_bytes_i      (ft_bytes),
      .ft_err_i        (ft_err),
      .busy_o          (sw_busy),
      .bw_load_o       (sw_bw_load),
      .bw_start_o      (sw_bw_start),
      .bw_end_o        (sw_bw_end),
      .sq_start_o      (sq_start),
      .nseq_o          (nseq),
      .log_o           (seq_log),
      .in_seq_o        (in_seq),
      .ex_start_o      (ex_start),
      .ex_end_tok_o    (ex_end_tok),
      .ex_done_i       (ex_done),
      .ex_fail_i       (ex_fail),
      .ex_fail_code_i  (ex_fail_code),
      .ex_fail_stream_i(ex_fail_stream),
      .done_o          (sw_done),
      .fail_o          (sw_fail),
      .fail_code_o     (sw_fail_code),
      .fail_at_o       (sw_fail_at),
      .fail_hdr_o      (sw_fail_hdr)
  );

  // The forward window: the sequences walk's requests while it runs, else the block walk's
  always_comb begin
    fwd_seek      = bk_seek || sw_seek;
    fwd_seek_byte = sw_busy ? sw_seek_byte : bk_seek_byte;
    fwd_adv       = bk_adv || sw_adv;
  end

  // Backward window 0 also reads the sequence bitstream: its bounds in the cycle of its load
  always_comb begin
    bw_load  = bk_bw_load | Streams'(sw_bw_load);
    bw_start = bk_bw_start;
    bw_end   = bk_bw_end;
    if (sw_bw_load) begin
      bw_start[0] = sw_bw_start;
      bw_end[0]   = sw_bw_end;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block RAM and literal RAM
  amp_zstd_blk_ram #(
      .Req    (Req),
      .Streams(Streams)
  ) u_ram (
      .clk_i        (clk_i),
      .rst_ni       (srst_n),
      .copy_i       (copy),
      .cap_we_i     (cap_we),
      .cap_addr_i   (cap_addr),
      .cap_data_i   (bytes_i),
      .rd_req_i     (rq),
      .rd_addr_i    (rq_addr),
      .rd_gnt_o     (gnt),
      .rd_rvalid_o  (rvalid),
      .blk_rdata_o  (bram_rdata),
      .lit_wr_req_i (lw_req),
      .lit_wr_addr_i(lw_addr),
      .lit_wr_data_i(lw_data),
      .lit_wr_gnt_o (lw_gnt),
      .lit_rd_req_i (ex_lit_req),
      .lit_rd_addr_i(ex_lit_addr),
      .lit_rdata_o  (lram_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Windows
  amp_zstd_fwd u_fwd (
      .clk_i       (clk_i),
      .rst_ni      (srst_n),
      .seek_i      (fwd_seek),
      .seek_byte_i (fwd_seek_byte),
      .adv_i       (fwd_adv),
      .adv_n_i     (fwd_adv_n),
      .ram_req_o   (rq[ReqFwd]),
      .ram_addr_o  (rq_addr[ReqFwd]),
      .ram_gnt_i   (gnt[ReqFwd]),
      .ram_rvalid_i(rvalid[ReqFwd]),
      .ram_rdata_i (bram_rdata),
      .valid_o     (fwd_valid),
      .view_o      (fwd_view),
      .pos_o       (fwd_pos)
  );

  for (genvar s = 0; s < Streams; s++) begin : gen_stream
    amp_zstd_bwd u_bwd (
        .clk_i       (clk_i),
        .rst_ni      (srst_n),
        .load_i      (bw_load[s]),
        .start_i     (bw_start[s]),
        .end_i       (bw_end[s]),
        .ram_req_o   (rq[s]),
        .ram_addr_o  (rq_addr[s]),
        .ram_gnt_i   (gnt[s]),
        .ram_rvalid_i(rvalid[s]),
        .ram_rdata_i (bram_rdata),
        .ready_o     (bw_ready[s]),
        .nopad_o     (bw_nopad[s]),
        .win_valid_o (bw_valid[s]),
        .win_o       (bw_win[s]),
        .left_o      (bw_left[s]),
        .take_i      (bw_take[s]),
        .take_n_i    (bw_take_n[s])
    );

    amp_zstd_huf_dec u_huf_dec (
        .clk_i      (clk_i),
        .rst_ni     (srst_n),
        .tab_we_i   (hw_wr),
        .tab_addr_i (hw_waddr),
        .tab_word_i (hw_wword),
        .max_bits_i (maxb),
        .start_i    (hd_start && (s == 0 || four)),
        .count_i    (hd_count[s]),
        .base_word_i(BlkWordW'(s) << LitStreamWordW),
        .bwd_ready_i(bw_ready[s]),
        .bwd_nopad_i(bw_nopad[s]),
        .win_valid_i(bw_valid[s]),
        .win_i      (bw_win[s]),
        .left_i     (bw_left[s]),
        .take_o     (hd_take[s]),
        .take_n_o   (hd_take_n[s]),
        .wr_req_o   (lw_req[s]),
        .wr_addr_o  (lw_addr[s]),
        .wr_data_o  (lw_data[s]),
        .wr_gnt_i   (lw_gnt[s]),
        .done_o     (hd_done[s]),
        .err_o      (hd_err[s])
    );
  end

  // Window 0 serves the weights stream and the sequence bitstream too
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      bw_take[s]   = hd_take[s];
      bw_take_n[s] = hd_take_n[s];
    end
    if (in_wdec) begin
      bw_take[0]   = wd_take;
      bw_take_n[0] = wd_take_n;
    end else if (in_seq) begin
      bw_take[0]   = sq_take;
      bw_take_n[0] = sq_take_n;
    end
  end

  // ---------------------------------------------------------------------------------------
  amp_zstd_fse_tab u_fse_tab (
      .clk_i       (clk_i),
      .rst_ni      (srst_n),
      .start_i     (ft_start),
      .kind_i      (ft_kind),
      .mode_i      (ft_mode),
      .rle_sym_i   (ft_rle),
      .win_i       (fwd_view[31:0]),
      .win_valid_i (fwd_valid),
      .win_avail_i (ft_avail),
      .adv_o       (ft_adv),
      .wr_valid_o  (ft_wr),
      .wr_addr_o   (ft_waddr),
      .wr_entry_o  (ft_wentry),
      .done_o      (ft_done),
      .log_o       (ft_log),
      .desc_bytes_o(ft_bytes),
      .err_o       (ft_err)
  );


  amp_zstd_huf_tab u_huf_tab (
      .clk_i     (clk_i),
      .rst_ni    (srst_n),
      .start_i   (ht_start),
      .w_valid_i (ht_w_valid),
      .w_ready_o (ht_w_ready),
      .w_i       (ht_w),
      .w_last_i  (ht_w_last),
      .wr_valid_o(ht_wr),
      .wr_addr_o (ht_waddr),
      .wr_entry_o(ht_wentry),
      .done_o    (ht_done),
      .max_bits_o(ht_maxb),
      .err_o     (ht_err)
  );

  // The table's entries packed four a word for the stream decoders' copies
  amp_zstd_huf_pack u_huf_pack (
      .clk_i     (clk_i),
      .rst_ni    (srst_n),
      .clear_i   (ht_start),
      .in_valid_i(ht_wr),
      .in_addr_i (ht_waddr),
      .in_entry_i(ht_wentry),
      .wr_valid_o(hw_wr),
      .wr_addr_o (hw_waddr),
      .wr_word_o (hw_wword)
  );

  always_comb begin
    ht_w_valid = in_wdec ? wd_w_valid : dw_valid;
    ht_w       = in_wdec ? wd_w : dw_w;
    ht_w_last  = in_wdec ? wd_w_last : dw_last;
  end

  amp_zstd_wdec u_wdec (
      .clk_i      (clk_i),
      .rst_ni     (srst_n),
      .tab_we_i   (ft_wr && ft_kind_q == FSE_HUF),
      .tab_addr_i (ft_waddr[5:0]),
      .tab_entry_i(ft_wentry),
      .log_i      (ft_log),
      .start_i    (wd_start),
      .bwd_ready_i(bw_ready[0]),
      .bwd_nopad_i(bw_nopad[0]),
      .win_valid_i(bw_valid[0]),
      .win_i      (bw_win[0]),
      .left_i     (bw_left[0]),
      .take_o     (wd_take),
      .take_n_o   (wd_take_n),
      .w_valid_o  (wd_w_valid),
      .w_ready_i  (ht_w_ready && in_wdec),
      .w_o        (wd_w),
      .w_last_o   (wd_w_last),
      .done_o     (wd_done),
      .err_o      (wd_err)
  );

  amp_zstd_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (srst_n),
      .tab_we_i   (ft_wr && ft_kind_q != FSE_HUF),
      .tab_kind_i (ft_kind_q),
      .tab_addr_i (ft_waddr),
      .tab_entry_i(ft_wentry),
      .ll_log_i   (seq_log[0]),
      .of_log_i   (seq_log[1]),
      .ml_log_i   (seq_log[2]),
      .start_i    (sq_start),
      .count_i    (nseq),
      .bwd_ready_i(bw_ready[0]),
      .bwd_nopad_i(bw_nopad[0]),
      .win_valid_i(bw_valid[0]),
      .win_i      (bw_win[0]),
      .left_i     (bw_left[0]),
      .take_o     (sq_take),
      .take_n_o   (sq_take_n),
      .tok_valid_o(sq_tok_valid),
      .tok_ready_i(sq_tok_ready),
      .tok_o      (sq_tok),
      .busy_o     (sq_busy)
  );

  // The executor's tokens: the sequences', or the end of a block without sequences
  always_comb begin
    ex_tok_valid = sq_tok_valid || ex_end_tok;
    ex_tok       = sq_tok;
    sq_tok_ready = ex_tok_ready;
    if (ex_end_tok) begin
      ex_tok      = '0;
      ex_tok.kind = TokEnd;
    end
  end

  amp_zstd_exec #(
      .FarDataW(FarDataW)
  ) u_exec (
      .clk_i           (clk_i),
      .rst_ni          (srst_n),
      .frame_start_i   (frame_start_i),
      .start_i         (ex_start),
      .lit_src_i       (lsrc),
      .lit_four_i      (four && lsrc == LitSrcRam),
      .lit_total_i     (regen),
      .lit_each_i      (hd_count[0]),
      .lit_base_i      (lbase),
      .rle_byte_i      (rle),
      .block_max_i     (bmax),
      .window_i        (window),
      .frame_bytes_i   (fbytes),
      .room_i          (room),
      .tok_valid_i     (ex_tok_valid),
      .tok_ready_o     (ex_tok_ready),
      .tok_i           (ex_tok),
      .blk_req_o       (ex_blk_req),
      .blk_addr_o      (ex_blk_addr),
      .blk_gnt_i       (gnt[ReqExec]),
      .blk_rdata_i     (bram_rdata),
      .lit_req_o       (ex_lit_req),
      .lit_addr_o      (ex_lit_addr),
      .lit_rdata_i     (lram_rdata),
      .cmd_valid_o     (cmd_valid_o),
      .cmd_op_o        (cmd_op_o),
      .cmd_bytes_o     (cmd_bytes_o),
      .cmd_data_o      (cmd_data_o),
      .cmd_room_i      (cmd_room_i),
      .far_ok_i        (far_ok_i),
      .produced_i      (produced_i),
      .acked_i         (acked_i),
      .far_mode_o      (far_mode_o),
      .far_valid_o     (far_valid_o),
      .far_ready_i     (far_ready_i),
      .far_off_o       (far_off_o),
      .far_len_o       (far_len_o),
      .far_dvalid_i    (far_dvalid_i),
      .far_dready_o    (far_dready_o),
      .far_data_i      (far_data_i),
      .far_bytes_i     (far_bytes_i),
      .far_last_i      (far_last_i),
      .far_err_i       (far_err_i),
      .done_o          (ex_done),
      .out_bytes_o     (out_bytes_o),
      .fail_o          (ex_fail),
      .fail_code_o     (ex_fail_code),
      .fail_at_stream_o(ex_fail_stream)
  );

  assign rq[ReqExec]      = ex_blk_req;
  assign rq_addr[ReqExec] = ex_blk_addr;


  // Not used: the weights decoder's end (the table unit's end follows it), the sequence
  // decoder's busy (the executor's end follows its last token)
  logic unused_blk;
  assign unused_blk = ^{wd_done, sq_busy};

endmodule

// amp_zstd_blk: a Zstandard compressed block ("Zstandard Compression Format", section
//   "Compressed_Block"); doc/units/zstd_decoder.rst, "Compressed blocks".
// Function: copies the block from the bit buffer into the block RAM, then walks it: literals
//   section header; tree description (direct weights into amp_zstd_huf_tab, or FSE-coded
//   weights through amp_zstd_fse_tab and amp_zstd_wdec) or the frame's last table; jump table;
//   one or four Huffman streams (amp_zstd_huf_dec, side by side) into the literal RAM;
//   sequences section header and the three tables; the sequence bitstream (amp_zstd_seq)
//   executed by amp_zstd_exec as copy-engine commands. Keeps the frame's table state.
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
(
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
  localparam int unsigned PosW = BlkByteW + 2;

  typedef enum logic [4:0] {
    BkIdle,
    BkCopy,
    BkLitHdr,
    BkTree,
    BkDirect,
    BkFseW,
    BkHufWait,
    BkJump,
    BkStreams,
    BkSeqHdr,
    BkTabNext,
    BkTabGo,
    BkTabWait,
    BkSeqGo,
    BkExec
  } bk_state_e;

  logic                               srst_n;
  bk_state_e                          state_q;
  bk_state_e                          state_d;
  // Block
  logic              [  BlkByteW-1:0] bsz_q;
  logic              [          31:0] hdr_abs_q;
  logic              [  BlkByteW-1:0] bmax_q;
  logic              [          23:0] window_q;
  logic              [          31:0] fbytes_q;
  logic              [          31:0] room_q;
  logic              [  BlkByteW-1:0] rem_q;
  logic              [  BlkByteW-1:0] rem_d;
  logic              [  BlkWordW-1:0] cap_q;
  logic                               cap_we;
  // Literals section
  logic                               lit_en;
  lit_src_e                           lsrc_q;
  lit_src_e                           lsrc_d;
  logic                               four_q;
  logic                               four_d;
  logic              [  BlkByteW-1:0] regen_q;
  logic              [  BlkByteW-1:0] regen_d;
  logic              [  BlkByteW-1:0] lbase_q;
  logic              [  BlkByteW-1:0] lbase_d;
  logic              [           7:0] rle_q;
  logic              [           7:0] rle_d;
  logic              [      PosW-1:0] send_q;
  logic              [      PosW-1:0] send_d;
  // Walk position (bytes of the block), tree start, tree end
  logic              [      PosW-1:0] pos_q;
  logic              [      PosW-1:0] pos_d;
  logic              [      PosW-1:0] tree_q;
  logic              [      PosW-1:0] tree_d;
  logic              [      PosW-1:0] tend_q;
  logic              [      PosW-1:0] tend_d;
  logic                               pos_en;
  // Direct weights
  logic              [           7:0] wcnt_q;
  logic              [           7:0] wcnt_d;
  logic              [           7:0] widx_q;
  logic              [           7:0] widx_d;
  // Stream bounds
  logic              [  BlkByteW-1:0] sb_q           [Streams+1];
  logic              [  BlkByteW-1:0] sb_d           [Streams+1];
  logic                               sb_en;
  // Sequences
  logic              [          16:0] nseq_q;
  logic              [          16:0] nseq_d;
  logic              [           1:0] mode_q         [        3];
  logic              [           1:0] mode_d         [        3];
  logic              [           1:0] kidx_q;
  logic              [           1:0] kidx_d;
  logic                               seq_en;
  // Frame state: a Huffman table, the three sequence tables, their logs
  logic                               huf_ok_q;
  logic              [           3:0] maxb_q;
  logic              [           2:0] tab_ok_q;
  logic              [   FseLogW-1:0] log_q          [        3];
  logic                               huf_done_en;
  logic                               tab_done_en;
  // Block RAM and its port
  logic                               bram_req;
  logic              [  BlkWordW-1:0] bram_addr;
  logic              [  BlkDataW-1:0] bram_rdata;
  logic              [       Req-1:0] rq;
  logic              [  BlkWordW-1:0] rq_addr        [      Req];
  logic              [       Req-1:0] gnt;
  logic              [       Req-1:0] rvalid_q;
  // Literal RAM
  logic                               lram_req;
  logic                               lram_we;
  logic              [  BlkWordW-1:0] lram_addr;
  logic              [  BlkDataW-1:0] lram_wdata;
  logic              [  BlkDataW-1:0] lram_rdata;
  logic              [   Streams-1:0] lw_req;
  logic              [  BlkWordW-1:0] lw_addr        [  Streams];
  logic              [  BlkDataW-1:0] lw_data        [  Streams];
  logic              [   Streams-1:0] lw_gnt;
  // Forward window
  logic                               fwd_seek;
  logic              [  BlkByteW-1:0] fwd_seek_byte;
  logic                               fwd_adv;
  logic              [           6:0] fwd_adv_n;
  logic                               fwd_valid;
  logic              [          63:0] fwd_view;
  logic              [   BlkBitW-1:0] fwd_pos;
  // Backward windows
  logic              [   Streams-1:0] bw_load;
  logic              [  BlkByteW-1:0] bw_start       [  Streams];
  logic              [  BlkByteW-1:0] bw_end         [  Streams];
  logic              [   Streams-1:0] bw_ready;
  logic              [   Streams-1:0] bw_nopad;
  logic              [   Streams-1:0] bw_valid;
  logic              [          63:0] bw_win         [  Streams];
  logic signed       [  BwdLeftW-1:0] bw_left        [  Streams];
  logic              [   Streams-1:0] bw_take;
  logic              [           6:0] bw_take_n      [  Streams];
  // Huffman stream decoders
  logic                               hd_start;
  logic              [   Streams-1:0] hd_take;
  logic              [           6:0] hd_take_n      [  Streams];
  logic              [   Streams-1:0] hd_done;
  logic              [   Streams-1:0] hd_err;
  logic              [  BlkByteW-1:0] hd_count       [  Streams];
  // Table units
  logic                               ft_start;
  fse_kind_e                          ft_kind_q;
  fse_kind_e                          ft_kind_d;
  fse_mode_e                          ft_mode_q;
  fse_mode_e                          ft_mode_d;
  logic              [   FseSymW-1:0] ft_rle_q;
  logic              [   FseSymW-1:0] ft_rle_d;
  logic                               ft_en;
  logic              [   BlkBitW-1:0] ft_lim_q;
  logic              [   BlkBitW-1:0] ft_lim_d;
  logic              [           5:0] ft_avail;
  logic              [           5:0] ft_adv;
  logic                               ft_wr;
  logic              [  FseAddrW-1:0] ft_waddr;
  fse_entry_t                         ft_wentry;
  logic                               ft_done;
  logic              [   FseLogW-1:0] ft_log;
  logic              [           7:0] ft_bytes;
  logic                               ft_err;
  logic                               ht_start;
  logic                               ht_w_valid;
  logic                               ht_w_ready;
  logic              [HufWeightW-1:0] ht_w;
  logic                               ht_w_last;
  logic                               ht_wr;
  logic              [  HufAddrW-1:0] ht_waddr;
  huf_entry_t                         ht_wentry;
  logic                               ht_done;
  logic              [           3:0] ht_maxb;
  logic                               ht_err;
  // Weights decoder
  logic                               wd_start;
  logic                               wd_take;
  logic              [           6:0] wd_take_n;
  logic                               wd_w_valid;
  logic              [HufWeightW-1:0] wd_w;
  logic                               wd_w_last;
  logic                               wd_done;
  logic                               wd_err;
  logic                               dw_valid;
  logic                               dw_last;
  logic              [HufWeightW-1:0] dw_w;
  logic                               in_wdec_q;
  // Sequences and execution
  logic                               sq_start;
  logic                               sq_take;
  logic              [           6:0] sq_take_n;
  logic                               sq_tok_valid;
  logic                               sq_tok_ready;
  seq_tok_t                           sq_tok;
  logic                               sq_busy;
  logic                               ex_start;
  logic                               ex_end_tok;
  logic                               ex_tok_valid;
  logic                               ex_tok_ready;
  seq_tok_t                           ex_tok;
  logic                               ex_blk_req;
  logic              [  BlkWordW-1:0] ex_blk_addr;
  logic                               ex_lit_req;
  logic              [  BlkWordW-1:0] ex_lit_addr;
  logic                               ex_done;
  logic                               ex_fail;
  amp_pkg::amp_err_e                  ex_fail_code;
  logic                               ex_fail_stream;
  logic                               in_seq_q;
  logic                               ex_start_q;
  logic                               hd_start_q;
  fse_kind_e                          ft_kind;
  fse_mode_e                          ft_mode;
  logic              [   FseSymW-1:0] ft_rle;
  // Errors
  logic                               fail;
  amp_pkg::amp_err_e                  fcode;
  logic              [      PosW-1:0] fat;
  logic                               fat_hdr;
  logic                               fat_src_end;
  // Header fields (forward view at the walk position)
  logic              [           7:0] v_b0;
  logic              [           1:0] l_type;
  logic              [           1:0] l_sf;
  logic              [      PosW-1:0] l_hb;
  logic              [      PosW-1:0] l_regen;
  logic              [      PosW-1:0] l_csize;
  logic              [      PosW-1:0] sum3;
  logic              [      PosW-1:0] first;

  // Sub-units restart at each job
  assign srst_n = rst_ni && !clear_i;

  // ---------------------------------------------------------------------------------------
  // Block RAM: the copy-in writes; reads by fixed priority (backward windows, forward window,
  // executor), the data to the granted requester in the next cycle
  always_comb begin
    gnt = '0;
    for (int i = 0; i < Req; i++) begin
      if (rq[i] && gnt == '0 && state_q != BkCopy) gnt[i] = 1'b1;
    end
    bram_addr = cap_q;
    for (int i = 0; i < Req; i++) begin
      if (gnt[i]) bram_addr = rq_addr[i];
    end
    bram_req = cap_we || (gnt != '0);
  end

  amp_ram_1p #(
      .Words(BlkWords),
      .DataW(BlkDataW)
  ) u_block_ram (
      .clk_i  (clk_i),
      .req_i  (bram_req),
      .we_i   (cap_we),
      .addr_i (bram_addr),
      .wdata_i(bytes_i),
      .rdata_o(bram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (!srst_n) begin
      rvalid_q <= '0;
    end else begin
      rvalid_q <= gnt;
    end
  end

  // Literal RAM: stream decoders' writes by fixed priority, else the executor's reads
  always_comb begin
    lw_gnt = '0;
    for (int i = 0; i < Streams; i++) begin
      if (lw_req[i] && lw_gnt == '0) lw_gnt[i] = 1'b1;
    end
    lram_we    = (lw_gnt != '0);
    lram_addr  = ex_lit_addr;
    lram_wdata = lw_data[0];
    for (int i = 0; i < Streams; i++) begin
      if (lw_gnt[i]) begin
        lram_addr  = lw_addr[i];
        lram_wdata = lw_data[i];
      end
    end
    lram_req = lram_we || ex_lit_req;
  end

  amp_ram_1p #(
      .Words(BlkWords),
      .DataW(BlkDataW)
  ) u_lit_ram (
      .clk_i  (clk_i),
      .req_i  (lram_req),
      .we_i   (lram_we),
      .addr_i (lram_addr),
      .wdata_i(lram_wdata),
      .rdata_o(lram_rdata)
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
      .ram_rvalid_i(rvalid_q[ReqFwd]),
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
        .ram_rvalid_i(rvalid_q[s]),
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
        .tab_we_i   (ht_wr),
        .tab_addr_i (ht_waddr),
        .tab_entry_i(ht_wentry),
        .max_bits_i (maxb_q),
        .start_i    (hd_start && (s == 0 || four_q)),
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
    if (in_wdec_q) begin
      bw_take[0]   = wd_take;
      bw_take_n[0] = wd_take_n;
    end else if (in_seq_q) begin
      bw_take[0]   = sq_take;
      bw_take_n[0] = sq_take_n;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Table units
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

  // The build's kind, mode and symbol, valid from its start_i
  always_comb begin
    ft_kind = ft_en ? ft_kind_d : ft_kind_q;
    ft_mode = ft_en ? ft_mode_d : ft_mode_q;
    ft_rle  = ft_en ? ft_rle_d : ft_rle_q;
  end

  always_comb begin
    logic [BlkBitW-1:0] left;
    left     = ft_lim_q - fwd_pos;
    ft_avail = (ft_lim_q <= fwd_pos) ? 6'd0 : ((left >= BlkBitW'(32)) ? 6'd32 : 6'(left));
  end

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

  always_comb begin
    ht_w_valid = in_wdec_q ? wd_w_valid : dw_valid;
    ht_w       = in_wdec_q ? wd_w : dw_w;
    ht_w_last  = in_wdec_q ? wd_w_last : dw_last;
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
      .w_ready_i  (ht_w_ready && in_wdec_q),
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
      .ll_log_i   (log_q[0]),
      .of_log_i   (log_q[1]),
      .ml_log_i   (log_q[2]),
      .start_i    (sq_start),
      .count_i    (nseq_q),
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

  amp_zstd_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (srst_n),
      .frame_start_i   (frame_start_i),
      .start_i         (ex_start),
      .lit_src_i       (lsrc_q),
      .lit_four_i      (four_q && lsrc_q == LitSrcRam),
      .lit_total_i     (regen_q),
      .lit_each_i      (hd_count[0]),
      .lit_base_i      (lbase_q),
      .rle_byte_i      (rle_q),
      .block_max_i     (bmax_q),
      .window_i        (window_q),
      .frame_bytes_i   (fbytes_q),
      .room_i          (room_q),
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
      .done_o          (ex_done),
      .out_bytes_o     (out_bytes_o),
      .fail_o          (ex_fail),
      .fail_code_o     (ex_fail_code),
      .fail_at_stream_o(ex_fail_stream)
  );

  assign rq[ReqExec]      = ex_blk_req;
  assign rq_addr[ReqExec] = ex_blk_addr;

  // ---------------------------------------------------------------------------------------
  // Stream sizes: one stream of regen, or four of ceil(regen / 4) with the rest in the last
  always_comb begin
    logic [BlkByteW-1:0] each;
    each = BlkByteW'((PosW'(regen_q) + PosW'(3)) >> 2);
    if (four_q) begin
      hd_count[0] = each;
      hd_count[1] = each;
      hd_count[2] = each;
      hd_count[3] = regen_q - each - each - each;
    end else begin
      hd_count[0] = regen_q;
      hd_count[1] = '0;
      hd_count[2] = '0;
      hd_count[3] = '0;
    end
    for (int s = 0; s < Streams; s++) begin
      // The bounds are registered in the cycle of the loads: taken from their next value
      bw_start[s] = sb_en ? sb_d[s] : sb_q[s];
      bw_end[s]   = sb_en ? sb_d[s+1] : sb_q[s+1];
    end
    if (state_q == BkFseW) begin
      bw_start[0] = BlkByteW'(tree_q + PosW'(1) + PosW'(ft_bytes));
      bw_end[0]   = BlkByteW'(tend_q);
    end else if (state_q == BkSeqGo) begin
      bw_start[0] = BlkByteW'(pos_q);
      bw_end[0]   = bsz_q;
    end
  end

  // Literals section header fields at the view
  always_comb begin
    logic [39:3] val;
    v_b0   = fwd_view[7:0];
    l_type = v_b0[1:0];
    l_sf   = v_b0[3:2];
    val    = fwd_view[39:3];
    if (l_type == 2'd0 || l_type == 2'd1) begin
      l_csize = '0;
      unique case (l_sf)
        2'd1: begin
          l_hb    = PosW'(2);
          l_regen = PosW'(val[15:4]);
        end
        2'd3: begin
          l_hb    = PosW'(3);
          l_regen = PosW'(val[23:4]);
        end
        default: begin
          l_hb    = PosW'(1);
          l_regen = PosW'(val[7:3]);
        end
      endcase
    end else begin
      unique case (l_sf)
        2'd2: begin
          l_hb    = PosW'(4);
          l_regen = PosW'(val[17:4]);
          l_csize = PosW'(val[31:18]);
        end
        2'd3: begin
          l_hb    = PosW'(5);
          l_regen = PosW'(val[21:4]);
          l_csize = PosW'(val[39:22]);
        end
        default: begin
          l_hb    = PosW'(3);
          l_regen = PosW'(val[13:4]);
          l_csize = PosW'(val[23:14]);
        end
      endcase
    end
    sum3  = PosW'(fwd_view[15:0]) + PosW'(fwd_view[31:16]) + PosW'(fwd_view[47:32]);
    first = pos_q + PosW'(6);
  end

  // ---------------------------------------------------------------------------------------
  // The block walk
  always_comb begin
    logic [PosW-1:0] cnt_bytes;
    logic [     7:0] b1;
    logic [     7:0] b2;
    state_d       = state_q;
    adv_o         = 8'd0;
    cap_we        = 1'b0;
    rem_d         = rem_q;
    fail          = 1'b0;
    fcode         = amp_pkg::ErrZstdLiterals;
    fat           = '0;
    fat_hdr       = 1'b0;
    fat_src_end   = 1'b0;
    fwd_seek      = 1'b0;
    fwd_seek_byte = BlkByteW'(pos_q);
    fwd_adv       = 1'b0;
    fwd_adv_n     = 7'(ft_adv);
    lit_en        = 1'b0;
    lsrc_d        = lsrc_q;
    four_d        = four_q;
    regen_d       = regen_q;
    lbase_d       = lbase_q;
    rle_d         = rle_q;
    send_d        = send_q;
    pos_en        = 1'b0;
    pos_d         = pos_q;
    tree_d        = tree_q;
    tend_d        = tend_q;
    wcnt_d        = wcnt_q;
    widx_d        = widx_q;
    sb_en         = 1'b0;
    sb_d          = sb_q;
    seq_en        = 1'b0;
    nseq_d        = nseq_q;
    mode_d        = mode_q;
    kidx_d        = kidx_q;
    ft_start      = 1'b0;
    ft_en         = 1'b0;
    ft_kind_d     = ft_kind_q;
    ft_mode_d     = ft_mode_q;
    ft_rle_d      = ft_rle_q;
    ft_lim_d      = ft_lim_q;
    ht_start      = 1'b0;
    dw_valid      = 1'b0;
    dw_last       = 1'b0;
    dw_w          = widx_q[0] ? fwd_view[3:0] : fwd_view[7:4];
    wd_start      = 1'b0;
    bw_load       = '0;
    hd_start      = 1'b0;
    sq_start      = 1'b0;
    ex_start      = 1'b0;
    ex_end_tok    = 1'b0;
    huf_done_en   = 1'b0;
    tab_done_en   = 1'b0;
    done_o        = 1'b0;
    b1            = fwd_view[15:8];
    b2            = fwd_view[23:16];
    cnt_bytes     = '0;
    unique case (state_q)
      BkIdle:  ;
      // The block's bytes into the block RAM, a word a cycle
      BkCopy: begin
        if (rem_q == '0) begin
          fwd_seek = 1'b1;
          fwd_seek_byte = '0;
          pos_en   = 1'b1;
          pos_d    = '0;
          state_d  = BkLitHdr;
        end else if (nb_i >= 8'((rem_q > BlkByteW'(16)) ? 16 : rem_q)) begin
          cap_we = 1'b1;
          adv_o  = (rem_q > BlkByteW'(16)) ? 8'd128 : 8'({rem_q[4:0], 3'b000});
          rem_d  = (rem_q > BlkByteW'(16)) ? rem_q - BlkByteW'(16) : '0;
        end else if (in_end_i) begin
          fail        = 1'b1;
          fcode       = amp_pkg::ErrInputEnd;
          fat_src_end = 1'b1;
        end
      end
      // Literals_Section_Header
      BkLitHdr: begin
        if (bsz_q == '0) begin
          fail = 1'b1;
        end else if (fwd_valid) begin
          if (l_hb > PosW'(bsz_q) || l_regen > PosW'(bmax_q)) begin
            fail = 1'b1;
          end else if (l_type == 2'd0 && l_hb + l_regen > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (l_type == 2'd1 && l_hb + PosW'(1) > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (l_type[1] && l_hb + l_csize > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (l_type[1] && l_sf != 2'd0 && l_regen < PosW'(6)) begin
            fail = 1'b1;
          end else if (l_type == 2'd3 && !huf_ok_q) begin
            fail  = 1'b1;
            fcode = amp_pkg::ErrZstdTreeless;
          end else begin
            lit_en  = 1'b1;
            regen_d = BlkByteW'(l_regen);
            lbase_d = BlkByteW'(l_hb);
            four_d  = l_type[1] && (l_sf != 2'd0);
            rle_d   = 8'(fwd_view >> {l_hb[2:0], 3'b000});
            send_d  = l_hb + l_csize;
            pos_en  = 1'b1;
            unique case (l_type)
              2'd0: begin
                lsrc_d  = LitSrcBlk;
                pos_d   = l_hb + l_regen;
                state_d = BkSeqHdr;
              end
              2'd1: begin
                lsrc_d  = LitSrcRle;
                pos_d   = l_hb + PosW'(1);
                state_d = BkSeqHdr;
              end
              2'd2: begin
                lsrc_d  = LitSrcRam;
                pos_d   = l_hb;
                tree_d  = l_hb;
                state_d = BkTree;
              end
              default: begin
                lsrc_d  = LitSrcRam;
                pos_d   = l_hb;
                state_d = BkJump;
              end
            endcase
            fwd_seek      = 1'b1;
            fwd_seek_byte = BlkByteW'(pos_d);
          end
        end
      end
      // Huffman_Tree_Description header
      BkTree: begin
        fat   = tree_q;
        fcode = amp_pkg::ErrZstdHufTree;
        if (tree_q >= send_q) begin
          fail = 1'b1;
        end else if (fwd_valid) begin
          if (v_b0[7]) begin
            // Direct: (header - 127) weights, two a byte
            wcnt_d = v_b0 - 8'd127;
            widx_d = '0;
            tend_d = tree_q + PosW'(1) + (PosW'(9'(v_b0 - 8'd127) + 9'd1) >> 1);
            if (tree_q + PosW'(1) + (PosW'(9'(v_b0 - 8'd127) + 9'd1) >> 1) > send_q) begin
              fail = 1'b1;
            end else begin
              fwd_adv   = 1'b1;
              fwd_adv_n = 7'd8;
              ht_start  = 1'b1;
              state_d   = BkDirect;
            end
          end else begin
            tend_d = tree_q + PosW'(1) + PosW'(v_b0);
            if (tree_q + PosW'(1) + PosW'(v_b0) > send_q || v_b0 == 8'd0) begin
              fail = 1'b1;
            end else begin
              fwd_adv   = 1'b1;
              fwd_adv_n = 7'd8;
              ft_start  = 1'b1;
              ft_en     = 1'b1;
              ft_kind_d = FSE_HUF;
              ft_mode_d = FSE_COMPRESSED;
              ft_lim_d  = BlkBitW'({tree_q + PosW'(1) + PosW'(v_b0), 3'b000});
              state_d   = BkFseW;
            end
          end
        end
      end
      // Direct weights, one a cycle, high nibble first
      BkDirect: begin
        if (fwd_valid) begin
          dw_valid = 1'b1;
          dw_last  = (widx_q + 8'd1 == wcnt_q);
          if (ht_w_ready) begin
            widx_d = widx_q + 8'd1;
            if (widx_q[0]) begin
              fwd_adv   = 1'b1;
              fwd_adv_n = 7'd8;
            end
            if (dw_last) state_d = BkHufWait;
          end
        end
      end
      // The weights' FSE table, then their stream
      BkFseW: begin
        fwd_adv = (ft_adv != '0);
        fat     = tree_q + PosW'(1);
        fcode   = amp_pkg::ErrZstdFseTable;
        if (ft_err) begin
          fail = 1'b1;
        end else if (ft_done) begin
          bw_load[0] = 1'b1;
          wd_start   = 1'b1;
          ht_start   = 1'b1;
          state_d    = BkHufWait;
        end
      end
      // The Huffman table
      BkHufWait: begin
        fat   = tree_q;
        fcode = amp_pkg::ErrZstdHufTree;
        if (ht_err || (in_wdec_q && wd_err)) begin
          fail = 1'b1;
        end else if (ht_done) begin
          huf_done_en   = 1'b1;
          pos_en        = 1'b1;
          pos_d         = tend_q;
          fwd_seek      = 1'b1;
          fwd_seek_byte = BlkByteW'(tend_q);
          state_d       = BkJump;
        end
      end
      // The jump table of four streams, or the one stream's bounds
      BkJump: begin
        sb_d[0] = BlkByteW'(pos_q);
        sb_d[1] = BlkByteW'(send_q);
        if (!four_q) begin
          sb_en      = 1'b1;
          hd_start   = 1'b1;
          bw_load[0] = 1'b1;
          state_d    = BkStreams;
        end else if (first > send_q) begin
          fail = 1'b1;
        end else if (fwd_valid) begin
          sb_d[0] = BlkByteW'(first);
          sb_d[1] = BlkByteW'(first + PosW'(fwd_view[15:0]));
          sb_d[2] = BlkByteW'(first + PosW'(fwd_view[15:0]) + PosW'(fwd_view[31:16]));
          sb_d[3] = BlkByteW'(first + sum3);
          sb_d[4] = BlkByteW'(send_q);
          if (first + sum3 + PosW'(1) > send_q) begin
            fail = 1'b1;
          end else begin
            sb_en    = 1'b1;
            hd_start = 1'b1;
            bw_load  = '1;
            state_d  = BkStreams;
          end
        end
      end
      // The streams side by side; the lowest failing stream is reported
      BkStreams: begin
        fcode = amp_pkg::ErrZstdHufStream;
        if (((hd_done | hd_err) | (four_q ? 4'b0000 : 4'b1110)) == 4'b1111 && !hd_start_q) begin
          if (hd_err != '0) begin
            fail = 1'b1;
            for (int s = Streams - 1; s >= 0; s--) begin
              if (hd_err[s]) fat = PosW'(sb_q[s]);
            end
          end else begin
            pos_en        = 1'b1;
            pos_d         = send_q;
            fwd_seek      = 1'b1;
            fwd_seek_byte = BlkByteW'(send_q);
            state_d       = BkSeqHdr;
          end
        end
      end
      // Sequences_Section_Header: the count, the modes
      BkSeqHdr: begin
        fcode   = amp_pkg::ErrZstdBlockSize;
        fat_hdr = 1'b1;
        if (pos_q >= PosW'(bsz_q)) begin
          fail = 1'b1;
        end else if (fwd_valid) begin
          if (!v_b0[7]) begin
            cnt_bytes = PosW'(1);
            nseq_d    = 17'(v_b0);
          end else if (v_b0 != 8'hFF) begin
            cnt_bytes = PosW'(2);
            nseq_d    = {2'b00, v_b0[6:0], b1};
          end else begin
            cnt_bytes = PosW'(3);
            nseq_d    = 17'({b2, b1}) + 17'h7F00;
          end
          seq_en = 1'b1;
          mode_d[0] = fwd_view[6'({cnt_bytes[1:0], 3'b110})+:2];
          mode_d[1] = fwd_view[6'({cnt_bytes[1:0], 3'b100})+:2];
          mode_d[2] = fwd_view[6'({cnt_bytes[1:0], 3'b010})+:2];
          if (pos_q + cnt_bytes > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (nseq_d == '0) begin
            ex_start = 1'b1;
            state_d  = BkExec;
          end else if (pos_q + cnt_bytes >= PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (fwd_view[6'({cnt_bytes[1:0], 3'b000})+:2] != 2'b00 ||
                       (mode_d[0] == 2'd3 && !tab_ok_q[0]) ||
                       (mode_d[1] == 2'd3 && !tab_ok_q[1]) ||
                       (mode_d[2] == 2'd3 && !tab_ok_q[2])) begin
            fcode   = amp_pkg::ErrZstdSeqHeader;
            fat_hdr = 1'b0;
            fat     = pos_q;
            fail    = 1'b1;
          end else begin
            pos_en  = 1'b1;
            pos_d   = pos_q + cnt_bytes + PosW'(1);
            kidx_d  = '0;
            state_d = BkTabNext;
          end
        end
      end
      // The next table: literal lengths, offsets, match lengths
      BkTabNext: begin
        if (kidx_q == 2'd3) begin
          state_d = BkSeqGo;
        end else if (mode_q[kidx_q] == 2'd3) begin
          kidx_d = kidx_q + 2'd1;
        end else begin
          fwd_seek = 1'b1;
          fwd_seek_byte = BlkByteW'(pos_q);
          ft_en = 1'b1;
          ft_kind_d = (kidx_q == 2'd0) ? FSE_LL : ((kidx_q == 2'd1) ? FSE_OF : FSE_ML);
          ft_mode_d     = (mode_q[kidx_q] == 2'd0) ? FSE_PREDEF :
                          ((mode_q[kidx_q] == 2'd1) ? FSE_RLE : FSE_COMPRESSED);
          ft_lim_d = BlkBitW'({bsz_q, 3'b000});
          state_d = BkTabGo;
        end
      end
      // Its description: predefined, RLE (the symbol byte) or FSE
      BkTabGo: begin
        fcode = amp_pkg::ErrZstdFseTable;
        fat   = pos_q;
        if (ft_mode_q == FSE_PREDEF) begin
          ft_start = 1'b1;
          state_d  = BkTabWait;
        end else if (ft_mode_q == FSE_RLE && pos_q >= PosW'(bsz_q)) begin
          fail = 1'b1;
        end else if (fwd_valid) begin
          if (ft_mode_q == FSE_RLE) begin
            ft_en    = 1'b1;
            ft_rle_d = FseSymW'(v_b0);
            if (v_b0 > ((ft_kind_q == FSE_LL) ? 8'(FseLlMaxSym) :
                        ((ft_kind_q == FSE_OF) ? 8'(FseOfMaxSym) : 8'(FseMlMaxSym)))) begin
              fail = 1'b1;
            end else begin
              pos_en   = 1'b1;
              pos_d    = pos_q + PosW'(1);
              ft_start = 1'b1;
              state_d  = BkTabWait;
            end
          end else begin
            ft_start = 1'b1;
            state_d  = BkTabWait;
          end
        end
      end
      BkTabWait: begin
        fcode   = amp_pkg::ErrZstdFseTable;
        fat     = pos_q;
        fwd_adv = (ft_adv != '0);
        if (ft_err) begin
          fail = 1'b1;
        end else if (ft_done) begin
          tab_done_en = 1'b1;
          pos_en      = 1'b1;
          pos_d       = pos_q + PosW'(ft_bytes);
          kidx_d      = kidx_q + 2'd1;
          state_d     = BkTabNext;
        end
      end
      // The sequence bitstream and the execution
      BkSeqGo: begin
        bw_load[0] = 1'b1;
        sq_start   = 1'b1;
        ex_start   = 1'b1;
        state_d    = BkExec;
      end
      BkExec: begin
        ex_end_tok = ex_start_q;
        if (ex_fail) begin
          fail    = 1'b1;
          fcode   = ex_fail_code;
          fat     = ex_fail_stream ? pos_q : '0;
          fat_hdr = !ex_fail_stream;
        end else if (ex_done) begin
          done_o  = 1'b1;
          state_d = BkIdle;
        end
      end
      default: state_d = BkIdle;
    endcase
    if (fail) state_d = BkIdle;
  end

  // A block without sequences: its end token one cycle after the executor's start
  always_ff @(posedge clk_i) begin
    if (!srst_n) begin
      ex_start_q <= 1'b0;
      hd_start_q <= 1'b0;
    end else begin
      ex_start_q <= ex_start && (state_q == BkSeqHdr);
      hd_start_q <= hd_start;
    end
  end

  assign fail_o      = fail;
  assign fail_code_o = fcode;
  always_comb begin
    if (fat_src_end) begin
      fail_off_o = abs_i + {21'b0, nb_i, 3'b000};
    end else if (fat_hdr) begin
      fail_off_o = hdr_abs_q;
    end else begin
      fail_off_o = hdr_abs_q + 32'd24 + {9'b0, fat, 3'b000};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  always_ff @(posedge clk_i) begin
    if (!srst_n) begin
      state_q <= BkIdle;
    end else if (start_i) begin
      state_q <= BkCopy;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bsz_q     <= bsz_i;
      hdr_abs_q <= hdr_abs_i;
      bmax_q    <= bmax_i;
      window_q  <= window_i;
      fbytes_q  <= frame_bytes_i;
      room_q    <= room_i;
      rem_q     <= bsz_i;
    end else begin
      rem_q <= rem_d;
    end
    if (start_i) begin
      cap_q <= '0;
    end else if (cap_we) begin
      cap_q <= cap_q + BlkWordW'(1);
    end
    if (lit_en) begin
      lsrc_q  <= lsrc_d;
      four_q  <= four_d;
      regen_q <= regen_d;
      lbase_q <= lbase_d;
      rle_q   <= rle_d;
      send_q  <= send_d;
      tree_q  <= tree_d;
    end
    if (pos_en) pos_q <= pos_d;
    tend_q <= tend_d;
    wcnt_q <= wcnt_d;
    widx_q <= widx_d;
    if (sb_en) sb_q <= sb_d;
    if (seq_en) begin
      nseq_q <= nseq_d;
      mode_q <= mode_d;
    end
    kidx_q <= kidx_d;
    if (ft_en) begin
      ft_kind_q <= ft_kind_d;
      ft_mode_q <= ft_mode_d;
      ft_rle_q  <= ft_rle_d;
      ft_lim_q  <= ft_lim_d;
    end
  end

  // Window 0's user
  always_ff @(posedge clk_i) begin
    if (!srst_n) begin
      in_wdec_q <= 1'b0;
      in_seq_q  <= 1'b0;
    end else begin
      if (wd_start) in_wdec_q <= 1'b1;
      if (huf_done_en || fail) in_wdec_q <= 1'b0;
      if (state_q == BkTree && state_d == BkDirect) in_wdec_q <= 1'b0;
      if (sq_start) in_seq_q <= 1'b1;
      if (done_o || fail || start_i) in_seq_q <= 1'b0;
    end
  end

  // Frame state: the Huffman table and the sequence tables kept for the frame's later blocks
  always_ff @(posedge clk_i) begin
    if (!srst_n || frame_start_i) begin
      huf_ok_q <= 1'b0;
      tab_ok_q <= '0;
    end else begin
      if (huf_done_en) huf_ok_q <= 1'b1;
      if (tab_done_en) tab_ok_q[kidx_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (huf_done_en) maxb_q <= ht_maxb;
    if (tab_done_en) log_q[kidx_q] <= ft_log;
  end

  // Not used: the weights decoder's end (the table unit's end follows it), the sequence
  // decoder's busy (the executor's end follows its last token)
  logic unused_blk;
  assign unused_blk = ^{wd_done, sq_busy};

endmodule

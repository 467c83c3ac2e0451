// amp_tok_hist: block histograms of the token buffer and their read-out to the table builder.
// Function: counts the literal/length and distance symbols of the rows of dynamic and auto
//   blocks, W tokens a cycle from the buffer's write register: literal/length in W
//   sub-histograms (amp_tok_hist_slot, one per row position, two sets: block k in set k mod 2),
//   distance in one flop counting set with same-bin collisions of a row merged, copied into a
//   snapshot when the block closes. Sums each block's token lengths (its source bytes). A
//   closed block is locked (close_i) until the last beat of its histogram has been taken; its
//   read-out takes cycles from the writer (take_o), one word index a cycle against the output
//   FIFO's credits, reads word {set, index} of all sub-histograms and clears it (or keeps it,
//   close_keep_i, then the set is dirty until clean_i), sums them in a pipelined adder tree,
//   adds the distance snapshot and bin 256 = 1, and offers the beat on hist. The debug window
//   reads one bin of the last closed block down the same path (doc/units/token_buffer.rst).
// Latency: row in the write register in cycle n+1 (chosen in n): sub-histogram read n+2,
//   update n+3, write n+4. Read-out word or window read issued in cycle n: beat offered, or
//   window response, in n+4+Levels (log2 W adder levels). After reset 2**AddrW cycles of RAM
//   clearing (ready_o low), after clean_i 2**BeatW cycles.
// Handshakes: hist is AXI-style; take_o depends on registers only; close_i only while lock_o
//   is low; win per amp_dbg_win_if, accepted only with win_ok_i (the writer chooses no row).
module amp_tok_hist #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W      = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW = $clog2(W + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Segment start: clears the distance counters and the byte count
    input  logic                                          seg_start_i,
    // Close of a dynamic or auto block: its last row is chosen for writing this cycle;
    // close_keep_i: keep its literal/length counts after the read-out (block hold)
    input  logic                                          close_i,
    input  logic                                          close_set_i,
    input  logic                                          close_first_i,
    input  amp_pkg::amp_huff_e                            close_mode_i,
    input  logic                                          close_keep_i,
    // Clearing of a set whose counts were kept, before a block counts into it
    input  logic                                          clean_i,
    input  logic                                          clean_set_i,
    output logic               [                     1:0] dirty_o,
    // Row in the buffer's write register
    input  logic                                          row_valid_i,
    input  amp_pkg::amp_tok_t  [                   W-1:0] row_tok_i,
    input  logic               [              CountW-1:0] row_count_i,
    input  logic                                          row_set_i,
    input  logic                                          row_blk_end_i,
    input  logic                                          row_count_en_i,
    input  logic                                          row_bytes_en_i,
    // The read-out or the reset clearing takes this cycle: no row may be chosen in it
    output logic                                          take_o,
    // Status: RAMs cleared after reset; a block is locked
    output logic                                          ready_o,
    output logic                                          lock_o,
    // Byte count of a closed block, for its record
    output logic                                          bytes_valid_o,
    output logic               [amp_pkg::BlockBytesW-1:0] bytes_o,
    // Histogram read-out to the Huffman table builder
           amp_hist_if.src                                hist,
    // Debug window on the histograms of the last closed block; win_ok_i: the writer chooses no
    // row in this cycle (idle, or held at a block boundary)
    input  logic                                          win_ok_i,
           amp_dbg_win_if.tgt                             win
);

  import amp_pkg::*;

  localparam int unsigned K = amp_cfg_pkg::hist_bins_per_beat(Config);
  localparam int unsigned Rows = amp_cfg_pkg::tok_buf_tokens(Config) / W;
  localparam int unsigned LitLenBins = 286;
  localparam int unsigned DistBins = 30;
  localparam int unsigned EobSym = 256;
  localparam int unsigned NumBins = LitLenBins + DistBins;
  localparam int unsigned NumBeats = (NumBins + K - 1) / K;
  localparam int unsigned BinW = $clog2(K);
  localparam int unsigned BeatW = $clog2(NumBeats);
  localparam int unsigned AddrW = BeatW + 1;
  localparam int unsigned SubW = $clog2(Rows + 1);
  localparam int unsigned WordW = K * SubW;
  localparam int unsigned Levels = $clog2(W);
  localparam int unsigned IncW = $clog2(W + 1);
  localparam int unsigned LenW = 9;
  localparam int unsigned RowBytesW = $clog2(W * MatchLenMax + 1);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CredW = $clog2(FifoDepth + 1);
  localparam int unsigned BeatBits = K * HistFreqW + 1;
  localparam int unsigned WinAddrW = amp_pkg::DbgWinAddrW;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_tok_hist: unknown Config");
  end
  if (W < 2 || (1 << Levels) != W) begin : gen_check_w
    $fatal(1, "amp_tok_hist: W must be a power of two of at least 2");
  end
  if (K < 2 || (1 << BinW) != K) begin : gen_check_k
    $fatal(1, "amp_tok_hist: K must be a power of two of at least 2");
  end
  if (Rows * W + 2 > (1 << HistFreqW) || Rows >= (1 << SubW)) begin : gen_check_counts
    $fatal(1, "amp_tok_hist: counts do not fit HistFreqW");
  end

  // Literal/length symbol of a token, and distance symbol of a match.
  function automatic logic [8:0] litlen_sym(input logic is_match, input logic [8:0] len_lit);
    logic [7:0] u;
    int unsigned m;
    if (!is_match) return {1'b0, len_lit[7:0]};
    if (len_lit == 9'(MatchLenMax)) return 9'd285;
    u = 8'(len_lit - 9'd3);
    if (u < 8'd8) return 9'd257 + 9'(u);
    m = 0;
    for (int unsigned k = 0; k < 8; k++) if (u[k]) m = k;
    return 9'd257 + 9'(4 * (m - 2) + 4) + 9'({u[m-1], u[m-2]});
  endfunction

  function automatic logic [4:0] dist_sym(input logic [15:0] distance);
    logic [14:0] u;
    int unsigned m;
    u = 15'(distance - 16'd1);
    if (u < 15'd4) return 5'(u);
    m = 0;
    for (int unsigned k = 0; k < 15; k++) if (u[k]) m = k;
    return 5'(2 * (m - 1) + 2) + 5'(u[m-1]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Lock, read-out issue and reset clearing.
  //
  // The lock is taken when a block's last row is chosen (cycle n) and released at the handshake
  // of its last beat; the writer lets no further dynamic or auto block close meanwhile, so the
  // request fields, the distance snapshot and the locked set change only for this block. The
  // read-out issues from n+1, one word a cycle while a credit is left; its first operation
  // follows the block's last row down the slot pipeline, whose forwarding gives it that row's
  // update. A credit is one entry of the output FIFO, taken at the issue and returned when the
  // builder takes a beat, so an issued word always finds room.
  // ---------------------------------------------------------------------------------------------
  logic                        lock_q;
  logic                        req_set_q;
  logic                        req_first_q;
  amp_huff_e                   req_mode_q;
  logic      [BlockBytesW-1:0] req_bytes_q;
  logic                        offered_q;
  logic                        rdo_busy_q;
  logic      [      BeatW-1:0] rdo_beat_q;
  logic      [      CredW-1:0] cred_q;
  logic                        clr_busy_q;
  logic                        clr_all_q;
  logic      [      AddrW-1:0] clr_addr_q;
  logic                        clr_end;
  logic                        clean_start;
  logic                        keep_q;
  logic      [            1:0] dirty_q;
  logic                        snap_valid_q;
  logic                        win_issue;
  logic                        op_load;
  logic                        rdo_issue;
  logic                        hist_pop;
  logic                        release_lock;
  logic                        fifo_rd_last;

  always_comb begin
    rdo_issue    = rdo_busy_q && (cred_q != '0);
    hist_pop     = hist.valid && hist.ready;
    release_lock = hist_pop && fifo_rd_last;
    take_o       = rdo_issue || clr_busy_q;
    ready_o      = !clr_busy_q;
    lock_o       = lock_q;
    dirty_o      = dirty_q;
    op_load      = take_o || win_issue;
    // Set clearing: 2**BeatW words of one set; after reset all 2**AddrW words.
    clr_end      = (clr_addr_q[BeatW-1:0] == '1) && (!clr_all_q || clr_addr_q[AddrW-1]);
    clean_start  = clean_i && !clr_busy_q && !lock_q && dirty_q[clean_set_i];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_q       <= 1'b0;
      offered_q    <= 1'b0;
      rdo_busy_q   <= 1'b0;
      rdo_beat_q   <= '0;
      cred_q       <= CredW'(FifoDepth);
      clr_busy_q   <= 1'b1;
      clr_all_q    <= 1'b1;
      clr_addr_q   <= '0;
      dirty_q      <= '0;
      snap_valid_q <= 1'b0;
    end else begin
      if (close_i) begin
        lock_q     <= 1'b1;
        rdo_busy_q <= 1'b1;
        rdo_beat_q <= '0;
      end else begin
        if (release_lock) lock_q <= 1'b0;
        if (rdo_issue) begin
          rdo_beat_q <= rdo_beat_q + 1'b1;
          if (rdo_beat_q == BeatW'(NumBeats - 1)) rdo_busy_q <= 1'b0;
        end
      end
      if (release_lock) begin
        offered_q <= 1'b0;
      end else if (hist.valid) begin
        offered_q <= 1'b1;
      end
      cred_q <= cred_q - CredW'(rdo_issue) + CredW'(hist_pop);
      if (clr_busy_q) begin
        clr_addr_q <= clr_addr_q + 1'b1;
        if (clr_end) clr_busy_q <= 1'b0;
      end else if (clean_start) begin
        clr_busy_q <= 1'b1;
        clr_all_q  <= 1'b0;
        clr_addr_q <= {clean_set_i, BeatW'(0)};
      end
      // A set whose counts a read-out keeps is dirty until cleared; one that the read-out
      // clears is clean again at the release.
      if (close_i) begin
        dirty_q[close_set_i] <= close_keep_i;
        snap_valid_q         <= 1'b1;
      end else if (clean_start) begin
        dirty_q[clean_set_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_i) begin
      req_set_q   <= close_set_i;
      req_first_q <= close_first_i;
      req_mode_q  <= close_mode_i;
      keep_q      <= close_keep_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Debug window: word a < 316 is bin a of the last closed dynamic or auto block (as its
  // read-out gave it to the builder); a window read goes down the read-out path as one word of
  // the block's set that is written back unchanged. It is issued only in a cycle in which the
  // writer chooses no row and neither the read-out nor a clearing runs, so it has the slot
  // pipeline to itself, and one read is outstanding at a time. Past the last bin: rsp_err.
  // ---------------------------------------------------------------------------------------------
  logic            win_busy_q;
  logic            win_err_q;
  logic [BinW-1:0] win_bin_q;
  logic            win_fire;
  logic            win_in_range;
  logic            win_done;
  logic [    31:0] win_data_q;
  logic            win_rsp_q;

  always_comb begin
    win.req_ready = win_ok_i && !win_busy_q && !lock_q && !rdo_busy_q && !clr_busy_q;
    win_fire      = win.req_valid && win.req_ready;
    win_in_range  = (win.req_addr < WinAddrW'(NumBins));
    win_issue     = win_fire && win_in_range;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_busy_q <= 1'b0;
      win_rsp_q  <= 1'b0;
      win_err_q  <= 1'b0;
    end else begin
      win_rsp_q <= win_done || (win_fire && !win_in_range);
      win_err_q <= win_fire && !win_in_range;
      // Busy from the acceptance through the response cycle: one read outstanding.
      if (win_fire) begin
        win_busy_q <= 1'b1;
      end else if (win_rsp_q) begin
        win_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_issue) begin
      win_bin_q <= BinW'(win.req_addr);
    end
  end

  always_comb begin
    win.rsp_valid = win_rsp_q;
    win.rsp_err   = win_err_q;
    win.rsp_data  = win_data_q;
  end

  // Operation register: the word issued in the previous cycle (read-out, window read or
  // clearing). Its cycle carries no row, so it has the slot pipeline to itself.
  logic             op_valid_q;
  logic             op_rdo_q;
  logic             op_win_q;
  logic             op_keep_q;
  logic [AddrW-1:0] op_addr_q;
  logic             op_last_q;
  logic [BeatW-1:0] op_beat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= op_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_load) begin
      op_rdo_q <= rdo_issue;
      op_win_q <= win_issue;
      op_keep_q <= win_issue || (rdo_issue && keep_q);
      op_addr_q <= rdo_issue ? {req_set_q, rdo_beat_q} :
          win_issue ? {req_set_q, BeatW'(win.req_addr >> BinW)} : clr_addr_q;
      op_beat_q <= win_issue ? BeatW'(win.req_addr >> BinW) : rdo_beat_q;
      op_last_q <= (rdo_beat_q == BeatW'(NumBeats - 1));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Literal/length sub-histograms (cycle n+1: symbols into the slots' operation registers).
  // ---------------------------------------------------------------------------------------------
  logic [W-1:0]            tok_en;
  logic [W-1:0][      8:0] lsym;
  logic [W-1:0]            slot_valid;
  logic [W-1:0][AddrW-1:0] slot_addr;
  logic [W-1:0][ BinW-1:0] slot_bin;
  logic [W-1:0]            word_valid;
  logic [W-1:0][WordW-1:0] word;

  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      tok_en[i]     = row_valid_i && (CountW'(i) < row_count_i);
      lsym[i]       = litlen_sym(row_tok_i[i].is_match, row_tok_i[i].len_lit);
      slot_valid[i] = op_valid_q || (tok_en[i] && row_count_en_i);
      slot_addr[i]  = op_valid_q ? op_addr_q : {row_set_i, BeatW'(lsym[i] >> BinW)};
      slot_bin[i]   = BinW'(lsym[i]);
    end
  end

  for (genvar i = 0; i < W; i++) begin : gen_slot
    amp_tok_hist_slot #(
        .K    (K),
        .SubW (SubW),
        .AddrW(AddrW)
    ) u_slot (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .op_valid_i  (slot_valid[i]),
        .op_inc_i    (!op_valid_q),
        .op_keep_i   (op_keep_q),
        .op_addr_i   (slot_addr[i]),
        .op_bin_i    (slot_bin[i]),
        .word_valid_o(word_valid[i]),
        .word_o      (word[i])
    );
  end

  // The read-out word of the operation register reaches the slots' M stage two cycles later.
  logic             cap_a_valid_q;
  logic             cap_m_valid_q;
  logic             cap_a_win_q;
  logic             cap_m_win_q;
  logic [BeatW-1:0] cap_a_beat_q;
  logic [BeatW-1:0] cap_m_beat_q;
  logic             cap_a_last_q;
  logic             cap_m_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cap_a_valid_q <= 1'b0;
      cap_m_valid_q <= 1'b0;
    end else begin
      cap_a_valid_q <= op_valid_q && (op_rdo_q || op_win_q);
      cap_m_valid_q <= cap_a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_q) begin
      cap_a_beat_q <= op_beat_q;
      cap_a_last_q <= op_last_q;
      cap_a_win_q  <= op_win_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cap_a_valid_q) begin
      cap_m_beat_q <= cap_a_beat_q;
      cap_m_last_q <= cap_a_last_q;
      cap_m_win_q  <= cap_a_win_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Distance counters: n+1 symbols, n+2 merged increment per bin, n+3 add (snapshot at close).
  // ---------------------------------------------------------------------------------------------
  logic                               dst_a_valid_q;
  logic                               dst_a_close_q;
  logic [       W-1:0]                dst_a_en_q;
  logic [       W-1:0][          4:0] dst_a_sym_q;
  logic                               dst_m_valid_q;
  logic                               dst_m_close_q;
  logic [DistBins-1:0][     IncW-1:0] dst_m_inc_q;
  logic [DistBins-1:0][     IncW-1:0] dst_inc;
  logic [DistBins-1:0][HistFreqW-1:0] dst_cnt_q;
  logic [DistBins-1:0][HistFreqW-1:0] dst_snap_q;
  logic [DistBins-1:0][HistFreqW-1:0] dst_sum;
  logic                               dst_row;

  assign dst_row = row_valid_i && row_count_en_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dst_a_valid_q <= 1'b0;
      dst_m_valid_q <= 1'b0;
    end else begin
      dst_a_valid_q <= dst_row;
      dst_m_valid_q <= dst_a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dst_row) begin
      dst_a_close_q <= row_blk_end_i;
      for (int unsigned i = 0; i < W; i++) begin
        dst_a_en_q[i]  <= tok_en[i] && row_tok_i[i].is_match;
        dst_a_sym_q[i] <= dist_sym(row_tok_i[i].distance);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < DistBins; b++) begin
      dst_inc[b] = '0;
      for (int unsigned i = 0; i < W; i++) begin
        dst_inc[b] = dst_inc[b] + IncW'(dst_a_en_q[i] && (dst_a_sym_q[i] == 5'(b)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dst_a_valid_q) begin
      dst_m_close_q <= dst_a_close_q;
      dst_m_inc_q   <= dst_inc;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < DistBins; b++) begin
      dst_sum[b] = dst_cnt_q[b] + HistFreqW'(dst_m_inc_q[b]);
    end
  end

  // The counting set restarts at every segment start and after every close; no row is in
  // flight at a segment start.
  always_ff @(posedge clk_i) begin
    if (seg_start_i || (dst_m_valid_q && dst_m_close_q)) begin
      dst_cnt_q <= '0;
    end else if (dst_m_valid_q) begin
      dst_cnt_q <= dst_sum;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dst_m_valid_q && dst_m_close_q) dst_snap_q <= dst_sum;
  end

  // ---------------------------------------------------------------------------------------------
  // Block byte count: n+1 token lengths, n+2 row sum, n+3 accumulate; at the close the count
  // goes to the record (fixed block) or into the request (dynamic or auto block).
  // ---------------------------------------------------------------------------------------------
  logic                             byt_a_valid_q;
  logic                             byt_a_close_q;
  logic                             byt_a_hist_q;
  logic [          W-1:0][LenW-1:0] byt_a_len_q;
  logic                             byt_m_valid_q;
  logic                             byt_m_close_q;
  logic                             byt_m_hist_q;
  logic [  RowBytesW-1:0]           byt_m_sum_q;
  logic [  RowBytesW-1:0]           byt_row_sum;
  logic [BlockBytesW-1:0]           byt_acc_q;
  logic [BlockBytesW-1:0]           byt_blk;
  logic                             byt_row;
  logic                             byt_fixed_push;
  logic                             byt_hist_push;

  assign byt_row = row_valid_i && row_bytes_en_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      byt_a_valid_q <= 1'b0;
      byt_m_valid_q <= 1'b0;
    end else begin
      byt_a_valid_q <= byt_row;
      byt_m_valid_q <= byt_a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (byt_row) begin
      byt_a_close_q <= row_blk_end_i;
      byt_a_hist_q  <= row_count_en_i;
      for (int unsigned i = 0; i < W; i++) begin
        byt_a_len_q[i] <= !tok_en[i] ? '0 : row_tok_i[i].is_match ? row_tok_i[i].len_lit : 9'd1;
      end
    end
  end

  always_comb begin
    byt_row_sum = '0;
    for (int unsigned i = 0; i < W; i++) begin
      byt_row_sum = byt_row_sum + RowBytesW'(byt_a_len_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (byt_a_valid_q) begin
      byt_m_close_q <= byt_a_close_q;
      byt_m_hist_q  <= byt_a_hist_q;
      byt_m_sum_q   <= byt_row_sum;
    end
  end

  always_comb begin
    byt_blk        = byt_acc_q + BlockBytesW'(byt_m_sum_q);
    byt_fixed_push = byt_m_valid_q && byt_m_close_q && !byt_m_hist_q;
    // A dynamic or auto block's record leaves when its request is first offered.
    byt_hist_push  = hist.valid && !offered_q;
    bytes_valid_o  = byt_fixed_push || byt_hist_push;
    bytes_o        = byt_hist_push ? req_bytes_q : byt_blk;
  end

  always_ff @(posedge clk_i) begin
    if (seg_start_i || (byt_m_valid_q && byt_m_close_q)) begin
      byt_acc_q <= '0;
    end else if (byt_m_valid_q) begin
      byt_acc_q <= byt_blk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (byt_m_valid_q && byt_m_close_q && byt_m_hist_q) req_bytes_q <= byt_blk;
  end

  // ---------------------------------------------------------------------------------------------
  // Read-out adder tree: level 1 adds pairs of sub-histogram words in the slots' M stage, each
  // further level halves the number of sums; the last stage puts in the distance snapshot,
  // the end-of-block bin and the padding, and writes the output FIFO.
  // ---------------------------------------------------------------------------------------------
  logic [    K-1:0][HistFreqW-1:0] root_sum;
  logic                            root_valid;
  logic [BeatW-1:0]                root_beat;
  logic                            root_last;
  logic                            root_win;
  logic                            fifo_wr;

  for (genvar l = 1; l <= Levels; l++) begin : gen_level
    localparam int unsigned Nodes = W >> l;
    logic                                   valid_q;
    logic [BeatW-1:0]                       beat_q;
    logic                                   last_q;
    logic                                   win_q;
    logic [Nodes-1:0][K-1:0][HistFreqW-1:0] sum_q;
    logic [Nodes-1:0][K-1:0][HistFreqW-1:0] sum_d;
    logic                                   in_valid;
    logic [BeatW-1:0]                       in_beat;
    logic                                   in_last;
    logic                                   in_win;

    if (l == 1) begin : gen_first
      assign in_valid = cap_m_valid_q;
      assign in_beat  = cap_m_beat_q;
      assign in_last  = cap_m_last_q;
      assign in_win   = cap_m_win_q;
      always_comb begin
        for (int unsigned p = 0; p < Nodes; p++) begin
          for (int unsigned b = 0; b < K; b++) begin
            sum_d[p][b] = HistFreqW'(word[2*p][b*SubW+:SubW]) +
                HistFreqW'(word[2*p+1][b*SubW+:SubW]);
          end
        end
      end
    end else begin : gen_next
      assign in_valid = gen_level[l-1].valid_q;
      assign in_beat  = gen_level[l-1].beat_q;
      assign in_last  = gen_level[l-1].last_q;
      assign in_win   = gen_level[l-1].win_q;
      always_comb begin
        for (int unsigned p = 0; p < Nodes; p++) begin
          for (int unsigned b = 0; b < K; b++) begin
            sum_d[p][b] = gen_level[l-1].sum_q[2*p][b] + gen_level[l-1].sum_q[2*p+1][b];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= in_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid) begin
        beat_q <= in_beat;
        last_q <= in_last;
        win_q  <= in_win;
        sum_q  <= sum_d;
      end
    end
  end

  assign root_valid = gen_level[Levels].valid_q;
  assign root_beat  = gen_level[Levels].beat_q;
  assign root_last  = gen_level[Levels].last_q;
  assign root_win   = gen_level[Levels].win_q;
  assign fifo_wr    = root_valid && !root_win;
  assign win_done   = root_valid && root_win;
  assign root_sum   = gen_level[Levels].sum_q[0];

  // Bin beat * K + b of the beat: literal/length sum, 1 for end of block, distance snapshot,
  // or 0 past the last bin.
  logic [K-1:0][HistFreqW-1:0] beat_freq;

  always_comb begin
    for (int unsigned b = 0; b < K; b++) begin
      logic [BeatW+BinW-1:0] bin;
      bin = {root_beat, BinW'(b)};
      beat_freq[b] = '0;
      if (32'(bin) == EobSym) begin
        beat_freq[b] = HistFreqW'(1);
      end else if (32'(bin) < LitLenBins) begin
        beat_freq[b] = root_sum[b];
      end else begin
        for (int unsigned d = 0; d < DistBins; d++) begin
          if (32'(bin) == LitLenBins + d) beat_freq[b] = dst_snap_q[d];
        end
      end
    end
  end

  // The window's word: the bin of the beat; before the first close the distance snapshot
  // holds no block, and every bin reads 0.
  always_ff @(posedge clk_i) begin
    if (win_done) begin
      win_data_q <= snap_valid_q ? 32'(beat_freq[win_bin_q]) : '0;
    end
  end

  logic                                          fifo_wr_ready;
  logic [           BeatBits-1:0]                fifo_rd_data;
  logic [                  K-1:0][HistFreqW-1:0] fifo_rd_freq;
  logic [$clog2(FifoDepth+1)-1:0]                fifo_level;
  logic                                          unused_fifo;

  amp_fifo_sync #(
      .Width(BeatBits),
      .Depth(FifoDepth)
  ) u_out_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(fifo_wr),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i ({root_last, beat_freq}),
      .rd_valid_o(hist.valid),
      .rd_ready_i(hist.ready),
      .rd_data_o (fifo_rd_data),
      .level_o   (fifo_level)
  );

  // Credits keep the FIFO from overflowing (checked by the bound checker).
  assign unused_fifo = ^{fifo_wr_ready, fifo_level, word_valid};

  always_comb begin
    fifo_rd_last   = fifo_rd_data[BeatBits-1];
    fifo_rd_freq   = fifo_rd_data[BeatBits-2:0];
    hist.freq      = fifo_rd_freq;
    hist.last      = fifo_rd_last;
    hist.mode      = req_mode_q;
    hist.blk_first = req_first_q;
    hist.blk_bytes = req_bytes_q;
  end

endmodule

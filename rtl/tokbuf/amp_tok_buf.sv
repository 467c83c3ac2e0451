// amp_tok_buf: token buffer of one compression lane (doc/units/token_buffer.rst).
// Function: packs the segment's tokens (from the match-search lane, or the feeder's literal
//   tokens for a stored segment) into rows of W tokens in two halves of TB tokens on
//   single-port RAMs (amp_tok_row_store), one ring; blocks close at TB tokens and at the tail
//   boundaries (amp_tok_tail). One block record per fixed, dynamic or auto block tells
//   whether the block is the segment's last and its source bytes: at the segment command for
//   a fixed segment with seg_len <= TB (its tokens then cut through), else once the block has
//   closed and, for dynamic and auto blocks, its histogram request is offered on hist
//   (amp_tok_hist). Block-boundary hold and step on dbg_blk; the histogram window on win_hist.
// Latency: tok to the writer 2 cycles; a pair of rows completed in cycle n has its first row
//   at row_valid_o in n+4.
// Throughput: one beat of up to W tokens in and one row out a cycle; the input stalls when
//   both halves are full, the histogram read-out or a clearing takes the cycle, a block would
//   close while the block-record FIFO is full or (dynamic, auto) the previous block is locked,
//   or the writer is held at a block boundary.
// Handshakes: seg, tok, lit, rows (blk_* and row_*) and hist are AXI-style; dbg_blk and win_hist
//   as their interfaces say. The next segment command is taken only after the row with
//   rows.row_seg_end has been taken and no histogram is locked.
module amp_tok_buf #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W        = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW   = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    // Clock and synchronous active-low reset
    input  logic               clk_i,
    input  logic               rst_ni,
    // Segment command (amp_seg_if)
           amp_seg_if.dst      seg,
    // Tokens of the match-search lane (amp_tok_if, W tokens a beat)
           amp_tok_if.dst      tok,
    // Literal tokens of a stored segment from the feeder (amp_tok_if, W tokens a beat)
           amp_tok_if.dst      lit,
    // Block records and token rows to the encoder (amp_tok_row_if, W tokens a row)
           amp_tok_row_if.src  rows,
    // Histogram read-out of closed dynamic and auto blocks to the Huffman table builder
           amp_hist_if.src     hist,
    // Block-boundary hold and step from the debug unit
           amp_dbg_blk_if.lane dbg_blk,
    // Debug window on the histograms of the last closed dynamic or auto block
           amp_dbg_win_if.tgt  win_hist,
    // Status
    output logic               busy_o
);

  import amp_pkg::*;

  // Interface signals under the names the logic below uses (wires only).
  logic                       seg_valid_i;
  logic                       seg_ready_o;
  amp_seg_t                   seg_i;
  logic                       tok_valid_i;
  logic                       tok_ready_o;
  amp_tok_t [          W-1:0] tok_i;
  logic     [     CountW-1:0] tok_count_i;
  logic     [   InBytesW-1:0] tok_in_bytes_i;
  logic                       tok_last_i;
  logic                       lit_valid_i;
  logic                       lit_ready_o;
  amp_tok_t [          W-1:0] lit_tok_i;
  logic     [     CountW-1:0] lit_count_i;
  logic     [   InBytesW-1:0] lit_in_bytes_i;
  logic                       lit_last_i;
  logic                       blk_valid_o;
  logic                       blk_ready_i;
  logic                       blk_seg_end_o;
  logic     [BlockBytesW-1:0] blk_bytes_o;
  logic                       row_valid_o;
  logic                       row_ready_i;
  amp_tok_t [          W-1:0] row_tok_o;
  logic     [     CountW-1:0] row_count_o;
  logic                       row_blk_end_o;
  logic                       row_seg_end_o;

  assign seg_valid_i      = seg.valid;
  assign seg.ready        = seg_ready_o;
  assign seg_i            = seg.seg;
  assign tok_valid_i      = tok.valid;
  assign tok.ready        = tok_ready_o;
  assign tok_i            = tok.tok;
  assign tok_count_i      = tok.count;
  assign tok_in_bytes_i   = tok.in_bytes;
  assign tok_last_i       = tok.last;
  assign lit_valid_i      = lit.valid;
  assign lit.ready        = lit_ready_o;
  assign lit_tok_i        = lit.tok;
  assign lit_count_i      = lit.count;
  assign lit_in_bytes_i   = lit.in_bytes;
  assign lit_last_i       = lit.last;
  assign rows.blk_valid   = blk_valid_o;
  assign blk_ready_i      = rows.blk_ready;
  assign rows.blk_seg_end = blk_seg_end_o;
  assign rows.blk_bytes   = blk_bytes_o;
  assign rows.row_valid   = row_valid_o;
  assign row_ready_i      = rows.row_ready;
  assign rows.row_tok     = row_tok_o;
  assign rows.row_count   = row_count_o;
  assign rows.row_blk_end = row_blk_end_o;
  assign rows.row_seg_end = row_seg_end_o;

  localparam int unsigned TB = amp_cfg_pkg::tok_buf_tokens(Config);
  localparam int unsigned Rows = TB / W;
  localparam int unsigned RowAW = $clog2(Rows);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_tok_buf: unknown Config");
  end
  if ((TB % W) != 0 || (1 << RowAW) != Rows) begin : gen_check_rows
    $fatal(1, "amp_tok_buf: TB / W must be a power of two");
  end

  typedef struct packed {
    logic              seg_end;
    logic              blk_end;
    logic [CountW-1:0] count;
    amp_tok_t [W-1:0]  tok;
  } amp_row_t;

  // Writer states.
  typedef enum logic [2:0] {
    WrIdle,
    WrRun,
    WrFlush,
    WrWaitLast,
    WrDrain,
    WrClose
  } amp_wr_state_e;

  amp_wr_state_e                state_q;
  amp_wr_state_e                state_d;
  logic                         stored_q;
  logic                         hist_on_q;
  amp_huff_e                    mode_q;
  logic                         early_q;
  logic                         early_d;
  logic                         blk0_q;
  logic                         blk0_d;
  logic          [        31:0] remain_q;
  logic          [        31:0] remain_d;
  amp_tok_t      [       W-1:0] stg_q;
  amp_tok_t      [       W-1:0] stg_d;
  logic          [  CountW-1:0] stg_cnt_q;
  logic          [  CountW-1:0] stg_cnt_d;
  logic          [   RowAW-1:0] blk_rows_q;
  logic                         blk_set_q;
  logic                         reg_set_q;
  logic                         store_ready;
  logic                         seg_fire;
  logic                         seg_end_out;

  // Lane beats through the tail-boundary stage (amp_tok_tail): close marks a beat after whose
  // tokens a tail boundary closes the block.
  logic                         tl_valid;
  logic                         tl_ready;
  amp_tok_t      [       W-1:0] tl_tok;
  logic          [  CountW-1:0] tl_count;
  logic          [InBytesW-1:0] tl_bytes;
  logic                         tl_last;
  logic                         tl_close;

  amp_tok_tail #(
      .Config(Config)
  ) u_tail (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .seg_start_i(seg_fire),
      .seg_i      (seg_i),
      .in_valid_i (tok_valid_i),
      .in_ready_o (tok_ready_o),
      .in_tok_i   (tok_i),
      .in_count_i (tok_count_i),
      .in_bytes_i (tok_in_bytes_i),
      .in_last_i  (tok_last_i),
      .out_valid_o(tl_valid),
      .out_ready_i(tl_ready),
      .out_tok_o  (tl_tok),
      .out_count_o(tl_count),
      .out_bytes_o(tl_bytes),
      .out_last_o (tl_last),
      .out_close_o(tl_close)
  );

  // Selected token input.
  logic                    in_valid;
  logic                    in_ready;
  amp_tok_t [       W-1:0] in_tok;
  logic     [  CountW-1:0] in_count;
  logic     [InBytesW-1:0] in_bytes;
  logic                    in_last;
  logic                    in_close;
  logic                    in_fire;

  always_comb begin
    in_valid    = stored_q ? lit_valid_i : tl_valid;
    in_tok      = stored_q ? lit_tok_i : tl_tok;
    in_count    = stored_q ? lit_count_i : tl_count;
    in_bytes    = stored_q ? lit_in_bytes_i : tl_bytes;
    in_last     = stored_q ? lit_last_i : tl_last;
    in_close    = !stored_q && tl_close;
    tl_ready    = !stored_q && in_ready;
    lit_ready_o = stored_q && in_ready;
    in_fire     = in_valid && in_ready;
  end

  // Staged tokens followed by the beat's tokens.
  logic     [CountW:0] total;
  amp_tok_t [ 2*W-1:0] joined;
  logic                row_full;
  logic     [CountW:0] rest_cnt;
  logic                blk_last_row;
  logic                more;
  logic                final_blk;
  logic                tail_close;

  always_comb begin
    total = (CountW + 1)'(stg_cnt_q) + (CountW + 1)'(in_count);
    for (int unsigned i = 0; i < 2 * W; i++) begin
      joined[i] = '0;
      if (i < W && (CountW + 1)'(i) < (CountW + 1)'(stg_cnt_q)) begin
        joined[i] = stg_q[i];
      end else if ((CountW + 1)'(i) < total) begin
        joined[i] = in_tok[(CountW+1)'(i)-(CountW+1)'(stg_cnt_q)];
      end
    end
    row_full     = (total >= (CountW + 1)'(W));
    rest_cnt     = row_full ? total - (CountW + 1)'(W) : total;
    more         = (rest_cnt != '0);
    final_blk    = !more && (in_last || (32'(in_bytes) == remain_q));
    // A tail boundary closes the block after this beat's tokens, unless the beat ends the
    // segment's bytes (the last block holds the rest). The first part of a split beat has
    // in_bytes 0 and never ends them.
    tail_close   = in_close && !in_last && (32'(in_bytes) != remain_q);
    // The next row written is the block's R-th: it ends the block at its TB-th token.
    blk_last_row = (blk_rows_q == RowAW'(Rows - 1));
  end

  logic       rec_ready;
  logic       rec_valid;
  logic       hist_take;
  logic       hist_ready;
  logic       hist_lock;
  logic [1:0] hist_dirty;
  logic       close_wait;
  logic       store_empty;

  // ---------------------------------------------------------------------------------------------
  // Block-boundary hold. bnd_q: a fixed, dynamic or auto block has closed and the segment goes
  // on, so the next token written starts a block (the tokens of the closing beat past its end
  // wait in the staging register). The writer stops there when the block closed while hold was
  // high (bnd_hold_q), and at the segment command; a step lets one block start. held: stopped
  // with the closed block handed on (rows taken by the encoder, record taken, histograms taken
  // by the builder), or idle. An idle writer reads held even while it keeps a step for the
  // first block of its next segment: otherwise a lane without a job would keep the debug unit
  // from ever reporting HALTED again after a step. A set whose counts were kept for the window
  // is cleared before a block counts into it. Stored segments stop only at segment commands.
  // ---------------------------------------------------------------------------------------------
  logic       bnd_q;
  logic       bnd_hold_q;
  logic       step_q;
  logic       gate_closed;
  logic       bnd_stop;
  logic       next_dirty;
  logic       blk_start;
  logic       clean_req;
  logic       clean_set;
  logic       held;
  logic       win_ok;

  always_comb begin
    gate_closed = dbg_blk.hold && !step_q;
    next_dirty = hist_on_q && hist_dirty[blk_set_q];
    bnd_stop = bnd_q && ((bnd_hold_q && gate_closed) || next_dirty);
    clean_req   = (bnd_q && !(bnd_hold_q && gate_closed) && next_dirty) ||
        (state_q == WrIdle && !gate_closed && hist_dirty[0]);
    clean_set = (state_q == WrIdle) ? 1'b0 : blk_set_q;
    held        = dbg_blk.hold && store_empty && !rec_valid && !hist_lock &&
        ((state_q == WrIdle) || (bnd_q && bnd_hold_q && !step_q));
    win_ok = (state_q == WrIdle) || held;
    dbg_blk.held = held;
    // A segment command waiting at an idle writer is a job standing before its first block.
    dbg_blk.busy = (state_q != WrIdle) || seg_valid_i;
  end

  // Input ready: a beat may complete a row, so it is taken only when the row can be written
  // and the histogram read-out does not take the cycle; a beat that may close a block (its row
  // is the block's R-th, or it is marked close) also needs room for the block record and, for
  // a dynamic or auto block, no block locked. Other beats go on while the record FIFO is full
  // (two closed blocks the encoder has not started). It depends on state (the tail stage's
  // output register included), never on the input's valid.
  always_comb begin
    close_wait = hist_on_q && hist_lock;
    unique case (state_q)
      WrRun: begin
        in_ready = store_ready && !hist_take && !bnd_stop &&
            !((blk_last_row || in_close) && (close_wait || !rec_ready));
      end
      WrWaitLast: in_ready = 1'b1;
      default:    in_ready = 1'b0;
    endcase
  end

  // Row write, record push and next writer state.
  logic     ram_wr_en;
  amp_row_t ram_wr_row;
  logic     rec_push;
  logic     rec_seg_end;

  always_comb begin
    state_d     = state_q;
    early_d     = early_q;
    blk0_d      = blk0_q;
    remain_d    = remain_q;
    stg_d       = stg_q;
    stg_cnt_d   = stg_cnt_q;
    ram_wr_en   = 1'b0;
    ram_wr_row  = '0;
    rec_push    = 1'b0;
    rec_seg_end = 1'b0;
    seg_ready_o = 1'b0;
    unique case (state_q)
      // Wait for a segment command; block 0's record of a fixed segment goes out at once when
      // it is the last (cut-through). Dynamic and auto blocks wait for their histograms.
      WrIdle: begin
        seg_ready_o = rec_ready && hist_ready && !hist_lock && !gate_closed && !hist_dirty[0];
        if (seg_valid_i && seg_ready_o) begin
          early_d   = (seg_i.huff == HuffFixed) && (seg_i.seg_len <= 32'(TB));
          blk0_d    = 1'b1;
          remain_d  = seg_i.seg_len;
          stg_cnt_d = '0;
          rec_push  = (seg_i.huff == HuffFixed) && (seg_i.seg_len <= 32'(TB));
          rec_seg_end = 1'b1;
          state_d   = WrRun;
        end
      end
      // Take beats; write a row whenever W tokens are joined, and the joined tokens as a
      // block's last row (full or not) when a tail boundary closes the block after the beat.
      // When the joined tokens overfill the row, the rest closes its block in WrClose (it is
      // a block of its own only when the full row ended a block at its TB-th token).
      WrRun: begin
        ram_wr_row.tok   = joined[W-1:0];
        ram_wr_row.count = row_full ? CountW'(W) : CountW'(total);
        if (in_fire) begin
          remain_d = remain_q - 32'(in_bytes);
          for (int unsigned i = 0; i < W; i++) begin
            stg_d[i] = row_full ? joined[W+i] : joined[i];
          end
          stg_cnt_d = CountW'(rest_cnt);
          if (row_full || tail_close) begin
            ram_wr_en = 1'b1;
            if (!row_full) stg_cnt_d = '0;
            if (blk_last_row || (tail_close && !(row_full && more))) begin
              ram_wr_row.blk_end = 1'b1;
              ram_wr_row.seg_end = final_blk && row_full && blk_last_row;
              rec_push           = !stored_q && !(blk0_q && early_q);
              rec_seg_end        = ram_wr_row.seg_end;
              blk0_d             = 1'b0;
            end
          end
          if (row_full && blk_last_row && final_blk) begin
            state_d = in_last ? WrDrain : WrWaitLast;
          end else if (in_last) begin
            state_d = WrFlush;
          end else if (tail_close && row_full && more) begin
            state_d = WrClose;
          end
        end
      end
      // The staged rest of a beat marked close: the last row of its block.
      WrClose: begin
        ram_wr_row.tok     = stg_q;
        ram_wr_row.count   = stg_cnt_q;
        ram_wr_row.blk_end = 1'b1;
        if (store_ready && rec_ready && !hist_take && !close_wait && !bnd_stop) begin
          ram_wr_en = 1'b1;
          rec_push  = !stored_q;
          blk0_d    = 1'b0;
          stg_cnt_d = '0;
          state_d   = WrRun;
        end
      end
      // Last row of the segment (its count may be 0): block end and segment end.
      WrFlush: begin
        ram_wr_row.tok     = stg_q;
        ram_wr_row.count   = stg_cnt_q;
        ram_wr_row.blk_end = 1'b1;
        ram_wr_row.seg_end = 1'b1;
        rec_seg_end        = 1'b1;
        if (store_ready && rec_ready && !hist_take && !close_wait && !bnd_stop) begin
          ram_wr_en = 1'b1;
          // The record of a block other than an early block 0 goes out when the block closes.
          rec_push  = !stored_q && !(blk0_q && early_q);
          state_d   = WrDrain;
        end
      end
      // The last block closed at a full half: take the lane's remaining (empty) beats.
      WrWaitLast: begin
        if (in_fire && in_last) state_d = WrDrain;
      end
      // Wait until the encoder has taken the segment's last row.
      WrDrain: begin
        if (seg_end_out) state_d = WrIdle;
      end
      default: state_d = WrIdle;
    endcase
  end

  // The writer uses only huff and seg_len of the command (the tail stage also first and last).
  logic unused_seg_fields;
  assign unused_seg_fields = ^{seg_i.tag, seg_i.format, seg_i.level, seg_i.first, seg_i.last,
                               seg_i.prime_len, seg_i.src_addr, seg_i.dst_addr, seg_i.dst_cap};

  // close_row: a block closes and the segment goes on (a row with blk_end and not seg_end).
  logic close_row;

  always_comb begin
    seg_fire    = seg_valid_i && seg_ready_o;
    seg_end_out = row_valid_o && row_ready_i && row_seg_end_o;
    blk_start   = seg_fire || (bnd_q && ((state_q == WrRun && in_fire) || ram_wr_en));
    close_row   = ram_wr_en && ram_wr_row.blk_end && !ram_wr_row.seg_end;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bnd_q  <= 1'b0;
      step_q <= 1'b0;
    end else begin
      // A row that starts a block may close it too (a short block): the close wins.
      if (close_row && !stored_q) begin
        bnd_q <= 1'b1;
      end else if (seg_fire || blk_start) begin
        bnd_q <= 1'b0;
      end
      if (!dbg_blk.hold || blk_start) begin
        step_q <= 1'b0;
      end else if (dbg_blk.step && held) begin
        step_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_row) bnd_hold_q <= dbg_blk.hold;
  end

  // Rows of the current block and its histogram set (block k of the segment counts into set
  // k mod 2); reg_set_q: the set of the row in the write register. A block's rows follow the
  // previous block's in the row storage, from the next pair (amp_tok_row_store).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      blk_rows_q <= '0;
      blk_set_q  <= 1'b0;
    end else if (seg_fire) begin
      blk_rows_q <= '0;
      blk_set_q  <= 1'b0;
    end else if (ram_wr_en) begin
      blk_rows_q <= ram_wr_row.blk_end ? '0 : blk_rows_q + 1'b1;
      if (ram_wr_row.blk_end) blk_set_q <= !blk_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_set_q <= 1'b0;
    end else if (ram_wr_en) begin
      reg_set_q <= blk_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= WrIdle;
      early_q   <= 1'b0;
      blk0_q    <= 1'b0;
      remain_q  <= '0;
      stg_cnt_q <= '0;
      stored_q  <= 1'b0;
      hist_on_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      early_q   <= early_d;
      blk0_q    <= blk0_d;
      remain_q  <= remain_d;
      stg_cnt_q <= stg_cnt_d;
      if (seg_fire) begin
        stored_q  <= (seg_i.huff == HuffStored);
        hist_on_q <= (seg_i.huff == HuffDynamic) || (seg_i.huff == HuffAuto);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire) mode_q <= seg_i.huff;
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) stg_q <= stg_d;
  end

  // Block records (at most one per half is outstanding) and their byte counts. A record is
  // pushed when it is decided (segment command or close); its byte count at the segment
  // command (cut-through block 0: seg_len), when the closed block's count is summed (fixed), or
  // when the block's histogram request is first offered (dynamic, auto). Counts never outrun
  // records, so the count FIFO always has room; a record leaves when both are there.
  logic                   rec_seg_end_q;
  logic [            1:0] rec_level;
  logic                   bytes_valid;
  logic                   bytes_push;
  logic [BlockBytesW-1:0] bytes_push_data;
  logic                   hist_bytes_valid;
  logic [BlockBytesW-1:0] hist_bytes;
  logic                   bytes_wr_ready;
  logic [            1:0] bytes_level;
  logic                   blk_fire;
  logic                   unused_fifo_status;

  always_comb begin
    bytes_push      = (seg_fire && rec_push) || hist_bytes_valid;
    bytes_push_data = (seg_fire && rec_push) ? seg_i.seg_len : hist_bytes;
    blk_valid_o     = rec_valid && bytes_valid;
    blk_fire        = blk_valid_o && blk_ready_i;
    blk_seg_end_o   = rec_seg_end_q;
  end

  amp_fifo_sync #(
      .Width(1),
      .Depth(2)
  ) u_rec_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rec_push),
      .wr_ready_o(rec_ready),
      .wr_data_i (rec_seg_end),
      .rd_valid_o(rec_valid),
      .rd_ready_i(blk_fire),
      .rd_data_o (rec_seg_end_q),
      .level_o   (rec_level)
  );

  amp_fifo_sync #(
      .Width(BlockBytesW),
      .Depth(2)
  ) u_bytes_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(bytes_push),
      .wr_ready_o(bytes_wr_ready),
      .wr_data_i (bytes_push_data),
      .rd_valid_o(bytes_valid),
      .rd_ready_i(blk_fire),
      .rd_data_o (blk_bytes_o),
      .level_o   (bytes_level)
  );

  assign unused_fifo_status = ^{rec_level, bytes_level, bytes_wr_ready};

  // Histograms of dynamic and auto blocks, counted from the rows in the write register. A
  // block closes (and its histograms lock) when its last row is chosen; its byte count is
  // summed for every block with a record decided at its close.
  logic     [       1:0] ram_wr_en_q;
  amp_tok_t [     W-1:0] wr_reg_tok;
  logic     [CountW-1:0] wr_reg_count;
  logic                  wr_reg_blk_end;
  logic                  wr_bytes_en;
  logic                  wr_bytes_en_q;
  logic                  hist_close;

  always_comb begin
    wr_bytes_en = !stored_q && !(blk0_q && early_q);
    hist_close  = ram_wr_en && ram_wr_row.blk_end && hist_on_q;
  end

  always_ff @(posedge clk_i) begin
    if (ram_wr_en) wr_bytes_en_q <= wr_bytes_en;
  end

  amp_tok_hist #(
      .Config(Config)
  ) u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .seg_start_i   (seg_fire),
      .close_i       (hist_close),
      .close_set_i   (blk_set_q),
      .close_first_i (blk0_q),
      .close_mode_i  (mode_q),
      .close_keep_i  (dbg_blk.hold),
      .clean_i       (clean_req),
      .clean_set_i   (clean_set),
      .dirty_o       (hist_dirty),
      .row_valid_i   (ram_wr_en_q != '0),
      .row_tok_i     (wr_reg_tok),
      .row_count_i   (wr_reg_count),
      .row_set_i     (reg_set_q),
      .row_blk_end_i (wr_reg_blk_end),
      .row_count_en_i(hist_on_q),
      .row_bytes_en_i(wr_bytes_en_q),
      .take_o        (hist_take),
      .ready_o       (hist_ready),
      .lock_o        (hist_lock),
      .bytes_valid_o (hist_bytes_valid),
      .bytes_o       (hist_bytes),
      .hist          (hist),
      .win_ok_i      (win_ok),
      .win           (win_hist)
  );

  // ---------------------------------------------------------------------------------------------
  // Row storage: two halves of pairs of rows on single-port RAMs (amp_tok_row_store).
  // ---------------------------------------------------------------------------------------------
  amp_tok_row_store #(
      .Config(Config)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_start_i  (seg_fire),
      .wr_ready_o   (store_ready),
      .wr_en_i      (ram_wr_en),
      .wr_tok_i     (ram_wr_row.tok),
      .wr_count_i   (ram_wr_row.count),
      .wr_blk_end_i (ram_wr_row.blk_end),
      .wr_seg_end_i (ram_wr_row.seg_end),
      .reg_valid_o  (ram_wr_en_q),
      .reg_tok_o    (wr_reg_tok),
      .reg_count_o  (wr_reg_count),
      .reg_blk_end_o(wr_reg_blk_end),
      .row_valid_o  (row_valid_o),
      .row_ready_i  (row_ready_i),
      .row_tok_o    (row_tok_o),
      .row_count_o  (row_count_o),
      .row_blk_end_o(row_blk_end_o),
      .row_seg_end_o(row_seg_end_o),
      .empty_o      (store_empty)
  );

  assign busy_o = (state_q != WrIdle);

endmodule

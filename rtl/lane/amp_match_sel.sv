// amp_match_sel: match selector of one lane (greedy at level fast, one-position lazy at level
//   default, extension of full-window matches through the history up to 258 bytes).
// Function: S0 holds a window until the next one (or the end marker) arrives, for the lazy
//   test across the boundary; S1-S2 (amp_match_sel_plan) build the window's chain tables; S3 is
//   the loop: from its state (skip, mode, offset, extension) it picks an entry, runs the
//   extension compare against the history or the last three windows, writes the window to
//   the history and issues the history read for the next window; S4 forms slot tokens and
//   prefix counts; S5 compacts them into one beat of up to W tokens. A segment's first window
//   brings its priming length; every window brings its level.
// Latency: S0 waits for the next window, then 5 cycles to the beat outputs.
// Handshakes: none inside; a stage's registers load when a window enters it, and S5 gives one
//   beat for every window, with or without tokens (the lane's output FIFO has room for it).
module amp_match_sel #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned Win = amp_cfg_pkg::window_bytes(Config),
    localparam int unsigned OffW = $clog2(W),
    localparam int unsigned WordW = $clog2(Win / W),
    localparam int unsigned LenW = $clog2(W + 1),
    localparam int unsigned MlenW = $clog2(W + 2),
    localparam int unsigned DistW = amp_pkg::TokDistW,
    localparam int unsigned TokLenW = amp_pkg::TokLenW,
    localparam int unsigned CountW = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Windows from the search pipeline, in order; win_end_i marks the end marker. The first
    // window of a segment has win_first_i and carries the segment's priming bytes; every
    // window carries its segment's level (default or fast).
    input  logic                                        win_valid_i,
    input  logic                                        win_end_i,
    input  logic                                        win_first_i,
    input  logic              [        15:0]            win_prime_i,
    input  logic                                        win_dflt_i,
    input  logic              [       W-1:0][ LenW-1:0] win_len_i,
    input  logic              [       W-1:0][MlenW-1:0] win_mlen_i,
    input  logic              [       W-1:0]            win_ext_i,
    input  logic              [       W-1:0][DistW-1:0] win_dist_i,
    input  logic              [       W-1:0][      7:0] win_bytes_i,
    input  logic              [       W-1:0]            win_bvalid_i,
    // History buffer
    output logic                                        hist_wr_en_o,
    output logic              [   WordW-1:0]            hist_wr_word_o,
    output logic              [       W-1:0][      7:0] hist_wr_data_o,
    output logic                                        hist_rd_en_o,
    output logic              [   WordW-1:0]            hist_rd_word_o,
    input  logic              [     2*W-1:0][      7:0] hist_pair_i,
    // Output beat
    output logic                                        beat_valid_o,
    output amp_pkg::amp_tok_t [       W-1:0]            beat_tok_o,
    output logic              [  CountW-1:0]            beat_count_o,
    output logic              [InBytesW-1:0]            beat_in_bytes_o,
    output logic                                        beat_last_o
);

  localparam logic [1:0] ModeNormal = 2'd0;
  localparam logic [1:0] ModeForced = 2'd1;
  localparam logic [1:0] ModeExtend = 2'd2;
  localparam int unsigned Entries = W + 1;
  localparam int unsigned SkipW = 16;
  localparam int unsigned MaxLen = amp_pkg::MatchLenMax;
  localparam int unsigned Slots = W + 1;
  localparam int unsigned SlotCntW = $clog2(Slots + 1);
  localparam int unsigned SlotBytes = W + 1;

  // ---------------------------------------------------------------------------------------
  // S0: hold window k until k+1 or the end marker arrives
  // ---------------------------------------------------------------------------------------
  logic                        hold_valid_q;
  logic                        hold_valid_d;
  logic [    W-1:0][ LenW-1:0] hold_len_q;
  logic [    W-1:0][MlenW-1:0] hold_mlen_q;
  logic [    W-1:0]            hold_ext_q;
  logic [    W-1:0][DistW-1:0] hold_dist_q;
  logic [    W-1:0][      7:0] hold_bytes_q;
  logic [    W-1:0]            hold_bvalid_q;
  logic                        hold_first_q;
  logic [     15:0]            hold_prime_q;
  logic                        hold_dflt_q;
  logic                        hold_load;
  logic                        s0_emit;
  logic                        s0_v_q;
  logic                        s0_last_q;
  logic [      W:0][ LenW-1:0] s0_len_q;
  logic [    W-1:0][MlenW-1:0] s0_mlen_q;
  logic [    W-1:0]            s0_ext_q;
  logic [    W-1:0][DistW-1:0] s0_dist_q;
  logic [      W:0][      7:0] s0_bytes_q;
  logic [      W:0]            s0_bvalid_q;
  logic [WordW-1:0]            s0_widx_q;
  logic                        s0_first_q;
  logic [     15:0]            s0_prime_q;
  logic                        s0_dflt_q;
  logic [WordW-1:0]            widx_q;
  logic [WordW-1:0]            widx_d;
  logic [WordW-1:0]            widx_base;

  always_comb begin
    s0_emit      = win_valid_i && hold_valid_q;
    hold_load    = win_valid_i && !win_end_i;
    hold_valid_d = hold_valid_q;
    if (win_valid_i) begin
      hold_valid_d = !win_end_i;
    end
    // Window indices restart at the first window of each segment
    widx_base = hold_first_q ? '0 : widx_q;
    widx_d    = s0_emit ? widx_base + 1'b1 : widx_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      widx_q       <= '0;
      s0_v_q       <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      widx_q       <= widx_d;
      s0_v_q       <= s0_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_len_q    <= win_len_i;
      hold_mlen_q   <= win_mlen_i;
      hold_ext_q    <= win_ext_i;
      hold_dist_q   <= win_dist_i;
      hold_bytes_q  <= win_bytes_i;
      hold_bvalid_q <= win_bvalid_i;
      hold_first_q  <= win_first_i;
      hold_prime_q  <= win_prime_i;
      hold_dflt_q   <= win_dflt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_emit) begin
      s0_last_q   <= win_end_i;
      s0_len_q    <= {win_len_i[0], hold_len_q};
      s0_mlen_q   <= hold_mlen_q;
      s0_ext_q    <= hold_ext_q;
      s0_dist_q   <= hold_dist_q;
      s0_bytes_q  <= {win_bytes_i[0], hold_bytes_q};
      s0_bvalid_q <= {win_bvalid_i[0], hold_bvalid_q};
      s0_widx_q   <= widx_base;
      s0_first_q  <= hold_first_q;
      s0_prime_q  <= hold_prime_q;
      s0_dflt_q   <= hold_dflt_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S1, S2: chain tables; the window's own fields travel beside them
  // ---------------------------------------------------------------------------------------
  logic [Entries-1:0][    W-1:0] tab_tv;
  logic [Entries-1:0][    W-1:0] tab_tm;
  logic [Entries-1:0]            tab_skip;
  logic [Entries-1:0][      1:0] tab_mode;
  logic [Entries-1:0][   OffW:0] tab_off;
  logic [Entries-1:0][DistW-1:0] tab_dist;
  logic [Entries-1:0][WordW-1:0] tab_word;
  logic [Entries-1:0][ OffW-1:0] tab_rot;
  logic [Entries-1:0]            tab_regsrc;
  logic [        1:0]            s12_v_q;

  amp_match_sel_plan #(
      .Config(Config)
  ) u_plan (
      .clk_i        (clk_i),
      .s1_en_i      (s0_v_q),
      .s2_en_i      (s12_v_q[0]),
      .dflt_i       (s0_dflt_q),
      .widx_i       (s0_widx_q),
      .len_i        (s0_len_q),
      .mlen_i       (s0_mlen_q),
      .ext_i        (s0_ext_q),
      .dist_i       (s0_dist_q),
      .tok_valid_o  (tab_tv),
      .tok_match_o  (tab_tm),
      .exit_skip_o  (tab_skip),
      .exit_mode_o  (tab_mode),
      .exit_off_o   (tab_off),
      .exit_dist_o  (tab_dist),
      .exit_word_o  (tab_word),
      .exit_rot_o   (tab_rot),
      .exit_regsrc_o(tab_regsrc)
  );

  logic [1:0]                       s12_last_q;
  logic [1:0][    W-1:0][MlenW-1:0] s12_mlen_q;
  logic [1:0][    W-1:0][DistW-1:0] s12_dist_q;
  logic [1:0][      W:0][      7:0] s12_bytes_q;
  logic [1:0][      W:0]            s12_bvalid_q;
  logic [1:0][WordW-1:0]            s12_widx_q;
  logic [1:0]                       s12_first_q;
  logic [1:0][     15:0]            s12_prime_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s12_v_q <= '0;
    end else begin
      s12_v_q <= {s12_v_q[0], s0_v_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_v_q) begin
      s12_last_q[0]   <= s0_last_q;
      s12_mlen_q[0]   <= s0_mlen_q;
      s12_dist_q[0]   <= s0_dist_q;
      s12_bytes_q[0]  <= s0_bytes_q;
      s12_bvalid_q[0] <= s0_bvalid_q;
      s12_widx_q[0]   <= s0_widx_q;
      s12_first_q[0]  <= s0_first_q;
      s12_prime_q[0]  <= s0_prime_q;
    end
    if (s12_v_q[0]) begin
      s12_last_q[1]   <= s12_last_q[0];
      s12_mlen_q[1]   <= s12_mlen_q[0];
      s12_dist_q[1]   <= s12_dist_q[0];
      s12_bytes_q[1]  <= s12_bytes_q[0];
      s12_bvalid_q[1] <= s12_bvalid_q[0];
      s12_widx_q[1]   <= s12_widx_q[0];
      s12_first_q[1]  <= s12_first_q[0];
      s12_prime_q[1]  <= s12_prime_q[0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // S3: the loop
  // ---------------------------------------------------------------------------------------
  logic                    fire;
  logic [      W-1:0][7:0] cur_bytes;
  logic [        W:0][7:0] cmp_cur;
  logic [        W:0]      cmp_valid;
  logic [      W-1:0][7:0] prev1_q;
  logic [      W-1:0][7:0] prev2_q;
  logic [  SkipW-1:0]      st_skip_q;
  logic [  SkipW-1:0]      st_skip_d;
  logic [        1:0]      st_mode_q;
  logic [        1:0]      st_mode_d;
  logic [     OffW:0]      st_off_q;
  logic [     OffW:0]      st_off_d;
  logic [TokLenW-1:0]      st_len_q;
  logic [TokLenW-1:0]      st_len_d;
  logic [TokLenW-1:0]      st_rem_q;
  logic [TokLenW-1:0]      st_rem_d;
  logic [  DistW-1:0]      st_dist_q;
  logic [  DistW-1:0]      st_dist_d;
  logic [  WordW-1:0]      st_word_q;
  logic [  WordW-1:0]      st_word_d;
  logic [   OffW-1:0]      st_rot_q;
  logic [   OffW-1:0]      st_rot_d;
  logic                    st_regsrc_q;
  logic                    st_regsrc_d;

  always_comb begin
    fire      = s12_v_q[1];
    cur_bytes = s12_bytes_q[1][W-1:0];
    cmp_cur   = s12_bytes_q[1];
    cmp_valid = s12_bvalid_q[1];
  end

  // State the window enters with: the first window of a segment starts from the segment's
  // priming (P / W windows to skip, then normal at P mod W), every other window from the
  // state registers. The previous segment's state never reaches the next one's windows.
  logic             seg_first;
  logic [SkipW-1:0] cur_skip;
  logic [      1:0] cur_mode;
  logic [   OffW:0] cur_off;
  logic [     15:0] first_prime;

  always_comb begin
    seg_first   = s12_v_q[1] && s12_first_q[1];
    first_prime = s12_prime_q[1];
    cur_skip    = seg_first ? SkipW'(first_prime >> OffW) : st_skip_q;
    cur_mode    = seg_first ? ModeNormal : st_mode_q;
    cur_off     = seg_first ? {1'b0, first_prime[OffW-1:0]} : st_off_q;
  end

  // Extension compare: source byte of offset i is in[cW + i - D], from the last three windows
  // (D <= 2W) or from the history word pair rotated by -D mod W.
  logic [3*W-1:0][7:0] regbuf;
  logic [    W:0][7:0] src;
  logic [    W:0]      ext_eq;
  logic [    W:0]      ext_stop;
  logic [    W:0]      ext_first;
  logic                ext_any;
  logic [ OffW:0]      ext_end;

  always_comb begin
    regbuf = {cur_bytes, prev1_q, prev2_q};
    for (int unsigned i = 0; i <= W; i++) begin
      src[i] = '0;
      if (st_regsrc_q) begin
        for (int unsigned d = 1; d <= 2 * W; d++) begin
          if (st_dist_q[OffW+1:0] == (OffW + 2)'(d)) src[i] = regbuf[2*W+i-d];
        end
      end else begin
        src[i] = hist_pair_i[(OffW+1)'(i)+(OffW+1)'(st_rot_q)];
      end
      ext_eq[i] = cmp_valid[i] && (src[i] == cmp_cur[i]);
    end
  end

  // The match stops at the first offset i >= off that differs or where it reaches 258 bytes.
  always_comb begin
    for (int unsigned i = 0; i <= W; i++) begin
      ext_stop[i] = ((OffW + 1)'(i) >= cur_off) &&
                    (!ext_eq[i] || (st_rem_q == TokLenW'((OffW + 1)'(i) - cur_off)));
    end
    ext_first = ext_stop & ~(ext_stop - 1'b1);
    ext_any   = |ext_stop;
    ext_end   = '0;
    for (int unsigned i = 0; i <= W; i++) begin
      if (ext_first[i]) ext_end = ext_end | (OffW + 1)'(i);
    end
  end

  // Entry of the window's chain: offsets 0 .. W-1, forced (W), none (W+1)
  logic             in_skip;
  logic             in_extend;
  logic             ext_cont;
  logic [Entries:0] entry_oh;

  always_comb begin
    in_skip   = (cur_skip != '0);
    in_extend = !in_skip && (cur_mode == ModeExtend);
    ext_cont  = in_extend && !ext_any;
    entry_oh  = '0;
    if (!in_skip) begin
      unique case (cur_mode)
        ModeNormal: begin
          for (int unsigned e = 0; e < W; e++) entry_oh[e] = (cur_off == (OffW + 1)'(e));
        end
        ModeForced: entry_oh[W] = 1'b1;
        ModeExtend: begin
          if (ext_any) begin
            entry_oh[W-1:0] = ext_first[W-1:0];
            entry_oh[W+1]   = ext_first[W];
          end
        end
        default: entry_oh = '0;
      endcase
    end
  end

  // Exit and tokens of the chosen entry (AND-OR over the one-hot entry)
  logic [    W-1:0] sel_tv;
  logic [    W-1:0] sel_tm;
  logic             sel_skip;
  logic [      1:0] sel_mode;
  logic [   OffW:0] sel_off;
  logic [DistW-1:0] sel_dist;
  logic [WordW-1:0] sel_word;
  logic [ OffW-1:0] sel_rot;
  logic             sel_regsrc;

  always_comb begin
    sel_tv     = '0;
    sel_tm     = '0;
    sel_skip   = 1'b0;
    sel_mode   = ModeNormal;
    sel_off    = '0;
    sel_dist   = '0;
    sel_word   = '0;
    sel_rot    = '0;
    sel_regsrc = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (entry_oh[e]) begin
        sel_tv     = sel_tv | tab_tv[e];
        sel_tm     = sel_tm | tab_tm[e];
        sel_skip   = sel_skip | tab_skip[e];
        sel_mode   = sel_mode | tab_mode[e];
        sel_off    = sel_off | tab_off[e];
        sel_dist   = sel_dist | tab_dist[e];
        sel_word   = sel_word | tab_word[e];
        sel_rot    = sel_rot | tab_rot[e];
        sel_regsrc = sel_regsrc | tab_regsrc[e];
      end
    end
  end

  // Next state
  always_comb begin
    st_skip_d   = cur_skip;
    st_mode_d   = cur_mode;
    st_off_d    = cur_off;
    st_len_d    = st_len_q;
    st_rem_d    = st_rem_q;
    st_dist_d   = st_dist_q;
    st_word_d   = st_word_q;
    st_rot_d    = st_rot_q;
    st_regsrc_d = st_regsrc_q;
    if (in_skip) begin
      st_skip_d = cur_skip - 1'b1;
    end else if (ext_cont) begin
      st_len_d  = st_len_q + TokLenW'(W) - TokLenW'(cur_off);
      st_rem_d  = st_rem_q - TokLenW'(W) + TokLenW'(cur_off);
      st_off_d  = '0;
      st_word_d = st_word_q + 1'b1;
    end else begin
      st_skip_d   = SkipW'(sel_skip);
      st_mode_d   = sel_mode;
      st_off_d    = sel_off;
      st_len_d    = TokLenW'(SlotBytes);
      st_rem_d    = TokLenW'(MaxLen - SlotBytes);
      st_dist_d   = sel_dist;
      st_word_d   = sel_word;
      st_rot_d    = sel_rot;
      st_regsrc_d = sel_regsrc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_skip_q <= '0;
      st_mode_q <= ModeNormal;
      st_off_q  <= '0;
    end else if (fire) begin
      st_skip_q <= st_skip_d;
      st_mode_q <= st_mode_d;
      st_off_q  <= st_off_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      st_len_q    <= st_len_d;
      st_rem_q    <= st_rem_d;
      st_dist_q   <= st_dist_d;
      st_word_q   <= st_word_d;
      st_rot_q    <= st_rot_d;
      st_regsrc_q <= st_regsrc_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      prev1_q <= cur_bytes;
      prev2_q <= prev1_q;
    end
  end

  // History: write this window; read the next window's words when it may be in extend mode:
  // the first window of a match chosen in this window (its word from the chosen exit), or
  // the next word while extending (used only if the match goes on). An extend exit never
  // skips a window, so the first history window of a match is the next one.
  logic new_extend;

  always_comb begin
    new_extend     = !in_skip && !ext_cont && (sel_mode == ModeExtend);
    hist_wr_en_o   = fire;
    hist_wr_word_o = s12_widx_q[1];
    hist_wr_data_o = cur_bytes;
    hist_rd_en_o   = fire && (in_extend || new_extend);
    hist_rd_word_o = new_extend ? sel_word : st_word_q + 1'b1;
  end

  // S3 output register
  logic                          s3_v_q;
  logic                          s3_last_q;
  logic [      W-1:0]            s3_tv_q;
  logic [      W-1:0]            s3_tm_q;
  logic                          s3_xv_q;
  logic [TokLenW-1:0]            s3_xlen_q;
  logic [  DistW-1:0]            s3_xdist_q;
  logic [      W-1:0][MlenW-1:0] s3_mlen_q;
  logic [      W-1:0][DistW-1:0] s3_dist_q;
  logic [      W-1:0][      7:0] s3_bytes_q;
  logic                          ext_emit;
  logic [TokLenW-1:0]            ext_len;

  // Positions at or past E emit nothing (the walk ends at E)
  logic [      W-1:0]            sel_tv_in;

  always_comb begin
    sel_tv_in = sel_tv & cmp_valid[W-1:0];
    ext_emit  = in_extend && ext_any;
    ext_len   = st_len_q + TokLenW'(ext_end) - TokLenW'(cur_off);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_v_q <= 1'b0;
    end else begin
      s3_v_q <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      s3_last_q  <= s12_last_q[1];
      s3_tv_q    <= sel_tv_in;
      s3_tm_q    <= sel_tm;
      s3_xv_q    <= ext_emit;
      s3_xlen_q  <= ext_len;
      s3_xdist_q <= st_dist_q;
      s3_mlen_q  <= s12_mlen_q[1];
      s3_dist_q  <= s12_dist_q[1];
      s3_bytes_q <= cur_bytes;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S4: slot tokens (slot 0 = extended match, slot 1 + o = offset o), lengths, prefix counts
  // ---------------------------------------------------------------------------------------
  amp_pkg::amp_tok_t [   Slots-1:0]               slot_tok_d;
  logic              [   Slots-1:0]               slot_v_d;
  logic              [   Slots-1:0][ TokLenW-1:0] slot_len_d;
  logic              [   Slots-1:0][SlotCntW-1:0] slot_pc_d;
  amp_pkg::amp_tok_t [   Slots-1:0]               slot_tok_q;
  logic              [   Slots-1:0]               slot_v_q;
  logic              [   Slots-1:0][ TokLenW-1:0] slot_len_q;
  logic              [   Slots-1:0][SlotCntW-1:0] slot_pc_q;
  logic              [SlotCntW-1:0]               slot_run;
  logic                                           s4_v_q;
  logic                                           s4_last_q;

  always_comb begin
    slot_v_d[0]            = s3_xv_q;
    slot_tok_d[0].is_match = 1'b1;
    slot_tok_d[0].len_lit  = s3_xlen_q;
    slot_tok_d[0].distance = s3_xdist_q;
    slot_len_d[0]          = s3_xlen_q;
    for (int unsigned o = 0; o < W; o++) begin
      slot_v_d[o+1] = s3_tv_q[o];
      if (s3_tm_q[o]) begin
        slot_tok_d[o+1].is_match = 1'b1;
        slot_tok_d[o+1].len_lit  = TokLenW'(s3_mlen_q[o]);
        slot_tok_d[o+1].distance = s3_dist_q[o];
        slot_len_d[o+1]          = TokLenW'(s3_mlen_q[o]);
      end else begin
        slot_tok_d[o+1].is_match = 1'b0;
        slot_tok_d[o+1].len_lit  = TokLenW'(s3_bytes_q[o]);
        slot_tok_d[o+1].distance = '0;
        slot_len_d[o+1]          = TokLenW'(1);
      end
    end
    slot_run = '0;
    for (int unsigned j = 0; j < Slots; j++) begin
      slot_pc_d[j] = slot_run;
      slot_run     = slot_run + SlotCntW'(slot_v_d[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_v_q <= 1'b0;
    end else begin
      s4_v_q <= s3_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_v_q) begin
      slot_tok_q <= slot_tok_d;
      slot_v_q   <= slot_v_d;
      slot_len_q <= slot_len_d;
      slot_pc_q  <= slot_pc_d;
      s4_last_q  <= s3_last_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S5: compaction into the beat (output token i is the slot whose prefix count is i)
  // ---------------------------------------------------------------------------------------
  logic [SlotCntW-1:0] beat_count_full;
  logic [InBytesW-1:0] beat_in_bytes;

  always_comb begin
    beat_tok_o = '0;
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned j = 0; j < Slots; j++) begin
        if (slot_v_q[j] && (slot_pc_q[j] == SlotCntW'(i))) begin
          beat_tok_o[i] = beat_tok_o[i] | slot_tok_q[j];
        end
      end
    end
  end

  always_comb begin
    beat_count_full = slot_pc_q[Slots-1] + SlotCntW'(slot_v_q[Slots-1]);
    beat_in_bytes   = '0;
    for (int unsigned j = 0; j < Slots; j++) begin
      if (slot_v_q[j]) beat_in_bytes = beat_in_bytes + InBytesW'(slot_len_q[j]);
    end
  end

  assign beat_valid_o    = s4_v_q;
  assign beat_count_o    = CountW'(beat_count_full);
  assign beat_in_bytes_o = beat_in_bytes;
  assign beat_last_o     = s4_last_q;

endmodule

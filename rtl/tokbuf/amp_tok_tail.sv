// amp_tok_tail: tail-block boundaries of the token buffer (doc/compressed_output.rst, "Blocks").
// Function: at the segment command, for a dynamic or auto segment of a job of two or more
//   segments, finds the first kept tail boundary r_j = (seg_len & ~(W-1)) - G * 2**j (relative to
//   the segment's first byte, kept where seg_len >= G * 2**j + W; the largest kept j first).
//   Passes the lane's beats through two register stages. S1 holds the beat with the prefix sums
//   of its token lengths (token i starts S_i bytes after the beat's first token) and the bytes
//   from the beat's first token to the next boundary; a beat whose bytes reach the boundary
//   passes it (the next boundary is 2**(j-1) * G further on). S2 counts the beat's tokens that
//   start before the boundary (k): a passing beat leaves marked close (the block ends after its
//   last token); when tokens k.. start at or past the boundary it leaves as two beats, tokens
//   0..k-1 with close and in_bytes 0, then tokens k.. (shifted to index 0) with the beat's
//   in_bytes and last. Other segments' beats pass unchanged.
// Latency: 2 cycles from in to out; a split beat takes one more output cycle.
// Handshakes: in_* and out_* AXI-style; in_ready_o depends on state and out_ready_i only.
//   Beats are taken only between seg_start_i (not stored) and the beat with last.
module amp_tok_tail #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W        = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW   = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Segment command taken by the token buffer (seg_start_i: this cycle)
    input  logic                             seg_start_i,
    input  amp_pkg::amp_seg_t                seg_i,
    // Beats of the match-search lane
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  amp_pkg::amp_tok_t [       W-1:0] in_tok_i,
    input  logic              [  CountW-1:0] in_count_i,
    input  logic              [InBytesW-1:0] in_bytes_i,
    input  logic                             in_last_i,
    // Beats to the token buffer's writer; out_close_o: the block closes after this beat
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output amp_pkg::amp_tok_t [       W-1:0] out_tok_o,
    output logic              [  CountW-1:0] out_count_o,
    output logic              [InBytesW-1:0] out_bytes_o,
    output logic                             out_last_o,
    output logic                             out_close_o
);

  import amp_pkg::*;

  localparam int unsigned TB = amp_cfg_pkg::tok_buf_tokens(Config);
  localparam int unsigned G = TB / 8;
  localparam int unsigned Bounds = 4;
  localparam int unsigned BndW = $clog2(Bounds);
  localparam int unsigned OffW = $clog2(W);
  localparam int unsigned DistW = 32;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_tok_tail: unknown Config");
  end
  // A beat's bytes, from its first token's start to its end, stay below G (at most one match
  // extended into the window and the tokens that start in it, each at most 258 bytes), so a
  // beat passes at most one boundary; the bound checker asserts it.
  if ((1 << OffW) != W || (G % W) != 0 || G <= 2 * MatchLenMax - 2 * W) begin : gen_check_g
    $fatal(1, "amp_tok_tail: W must be a power of two dividing G, and G above 2 * 258 - 2W");
  end


  // ---------------------------------------------------------------------------------------------
  // Boundary state. open_q: beats of the current segment may be taken (from the segment command
  // to its last beat); on_q: a boundary is ahead at dist_q bytes from the next beat's first
  // token; bnd_q: its index j. The boundaries are G * 2**(j-1) apart, so passing one moves
  // dist_q by a constant.
  // ---------------------------------------------------------------------------------------------
  logic              open_q;
  logic              on_q;
  logic [  BndW-1:0] bnd_q;
  logic [ DistW-1:0] dist_q;
  logic              seg_tail;
  logic [Bounds-1:0] seg_keep;
  logic [  BndW-1:0] seg_bnd;
  logic [ DistW-1:0] seg_dist;
  logic              in_fire;
  logic              pass;
  logic [ DistW-1:0] gap;

  always_comb begin
    seg_tail = ((seg_i.huff == HuffDynamic) || (seg_i.huff == HuffAuto)) &&
        !(seg_i.first && seg_i.last);
    for (int unsigned j = 0; j < Bounds; j++) begin
      seg_keep[j] = seg_i.seg_len >= DistW'((G << j) + W);
    end
    seg_bnd = '0;
    for (int unsigned j = 0; j < Bounds; j++) begin
      if (seg_keep[j]) seg_bnd = BndW'(j);
    end
    seg_dist = {seg_i.seg_len[DistW-1:OffW], OffW'(0)} - (DistW'(G) << seg_bnd);
  end

  // A beat passes the boundary when its bytes reach it: its first token starts before the
  // boundary (dist_q > 0 always holds), and the first token at or past it is the next one
  // after the beat's last token before it.
  always_comb begin
    pass = on_q && (DistW'(in_bytes_i) >= dist_q);
    gap  = (!pass || bnd_q == '0) ? '0 : (DistW'(G) << (bnd_q - 1'b1));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      on_q   <= 1'b0;
      bnd_q  <= '0;
    end else if (seg_start_i) begin
      open_q <= (seg_i.huff != HuffStored);
      on_q   <= seg_tail && seg_keep[0];
      bnd_q  <= seg_bnd;
    end else if (in_fire) begin
      if (in_last_i) open_q <= 1'b0;
      if (pass && bnd_q == '0) begin
        on_q <= 1'b0;
      end else if (pass) begin
        bnd_q <= bnd_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_start_i) begin
      dist_q <= seg_dist;
    end else if (in_fire && on_q) begin
      dist_q <= dist_q - DistW'(in_bytes_i) + gap;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S1: the beat, the prefix sums of its token lengths, the distance to the boundary (clamped:
  // far when it is beyond any beat's bytes) and whether the beat passes the boundary.
  // ---------------------------------------------------------------------------------------------
  logic                                  s1_valid_q;
  amp_tok_t [       W-1:0]               s1_tok_q;
  logic     [  CountW-1:0]               s1_count_q;
  logic     [InBytesW-1:0]               s1_bytes_q;
  logic                                  s1_last_q;
  logic                                  s1_pass_q;
  logic                                  s1_far_q;
  logic     [InBytesW-1:0]               s1_dist_q;
  logic     [       W-1:0][InBytesW-1:0] s1_start_q;
  logic     [       W-1:0][InBytesW-1:0] in_start;
  logic                                  s1_take;

  // Prefix sums of the token lengths (1 for a literal, the length for a match).
  logic     [InBytesW-1:0]               run_start;

  always_comb begin
    run_start = '0;
    for (int unsigned i = 0; i < W; i++) begin
      in_start[i] = run_start;
      run_start   = run_start + (in_tok_i[i].is_match ? InBytesW'(in_tok_i[i].len_lit) :
          InBytesW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      s1_tok_q   <= in_tok_i;
      s1_count_q <= in_count_i;
      s1_bytes_q <= in_bytes_i;
      s1_last_q  <= in_last_i;
      s1_pass_q  <= pass;
      s1_far_q   <= !on_q || (dist_q[DistW-1:InBytesW] != '0);
      s1_dist_q  <= dist_q[InBytesW-1:0];
      s1_start_q <= in_start;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S2: the beat as it leaves; split_q: it leaves first as its tokens 0..k_q-1 with close, then
  // (reloaded in place, shifted by k_q) as the rest.
  // ---------------------------------------------------------------------------------------------
  logic                    s2_valid_q;
  amp_tok_t [       W-1:0] s2_tok_q;
  amp_tok_t [       W-1:0] s2_tok_d;
  logic     [  CountW-1:0] s2_count_q;
  logic     [InBytesW-1:0] s2_bytes_q;
  logic                    s2_last_q;
  logic                    s2_close_q;
  logic                    split_q;
  logic     [  CountW-1:0] k_q;
  logic     [       W-1:0] starts_before;
  logic     [  CountW-1:0] before_cnt;
  logic                    s2_take;
  logic                    out_fire;

  // Token i starts before the boundary when S_i < dist (token 0 always does); the count of
  // such tokens among the beat's is k, since the starts increase.
  always_comb begin
    before_cnt = '0;
    for (int unsigned i = 0; i < W; i++) begin
      starts_before[i]  = (CountW'(i) < s1_count_q) &&
          ((i == 0) || s1_far_q || (s1_start_q[i] < s1_dist_q));
      before_cnt = before_cnt + CountW'(starts_before[i]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      s2_tok_d[i] = '0;
      for (int unsigned m = 0; m < W; m++) begin
        if (32'(m) == 32'(i) + 32'(k_q)) s2_tok_d[i] = s2_tok_q[m];
      end
    end
  end

  always_comb begin
    out_fire = s2_valid_q && out_ready_i;
    s2_take = s1_valid_q && (!s2_valid_q || (out_ready_i && !split_q));
    s1_take = open_q && (!s1_valid_q || s2_take);
    in_ready_o = s1_take;
    in_fire = in_valid_i && s1_take;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      split_q    <= 1'b0;
    end else begin
      if (in_fire) begin
        s1_valid_q <= 1'b1;
      end else if (s2_take) begin
        s1_valid_q <= 1'b0;
      end
      if (s2_take) begin
        s2_valid_q <= 1'b1;
        split_q    <= s1_pass_q && (before_cnt != s1_count_q);
      end else if (out_fire) begin
        s2_valid_q <= split_q;
        split_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_take) begin
      s2_tok_q   <= s1_tok_q;
      s2_count_q <= s1_count_q;
      s2_bytes_q <= s1_bytes_q;
      s2_last_q  <= s1_last_q;
      s2_close_q <= s1_pass_q;
      k_q        <= before_cnt;
    end else if (out_fire && split_q) begin
      s2_tok_q   <= s2_tok_d;
      s2_count_q <= s2_count_q - k_q;
      s2_close_q <= 1'b0;
    end
  end

  always_comb begin
    out_valid_o = s2_valid_q;
    out_tok_o   = s2_tok_q;
    out_count_o = split_q ? k_q : s2_count_q;
    out_bytes_o = split_q ? '0 : s2_bytes_q;
    out_last_o  = !split_q && s2_last_q;
    out_close_o = s2_close_q;
  end

  // The stage uses only huff, first, last and seg_len of the command.
  logic unused_seg_fields;
  assign unused_seg_fields = ^{seg_i.tag, seg_i.format, seg_i.level, seg_i.prime_len,
                               seg_i.src_addr, seg_i.dst_addr, seg_i.dst_cap};

endmodule

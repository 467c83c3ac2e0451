// amp_inf_dyn_hdr: dynamic block header parser of an inflate lane (DEFLATE Compressed Data
//   Format Specification, section 3.2.7).
// Function: after start_i (the window at HLIT), reads HLIT, HDIST, HCLEN and the code-length
//   code lengths in one cycle each, builds the code-length code in two cycles, then decodes the
//   literal/length and distance code lengths two symbols a cycle (repeats 16 to 18 write their
//   whole run in one cycle, across the litlen/distance border too) into a length array with
//   counts per length of both codes. A 15-step walk over the counts checks both codes and
//   gives each length's first canonical code for the table fill. Errors and offsets as zlib:
//   TOO_MANY_SYMS, CL_SET, MISSING_EOB, LITLEN_SET, DIST_SET at the block header, BL_REPEAT at
//   the repeat symbol, INPUT_END where a field passes the source's end.
// Latency: 4 cycles, plus one per two length symbols, plus 17 (drain, walk, checks).
// Handshakes: done_o or err_o (levels, with the results) until the next start_i or clear_i.
//   The length array is read (len_*_o) while done_o is high.
module amp_inf_dyn_hdr
  import amp_inf_pkg::*;
#(
    parameter int unsigned AvailW = 10
) (
    // Clock and synchronous active-low reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Control: start at HLIT; clear ends a parse (job end)
    input  logic                                      start_i,
    input  logic                                      clear_i,
    input  logic              [                 31:0] hdr_off_i,
    output logic                                      done_o,
    output logic                                      err_o,
    output amp_pkg::amp_err_e                         err_code_o,
    output logic              [                 31:0] err_off_o,
    // Bit buffer
    input  logic              [amp_inf_pkg::WinW-1:0] win_i,
    input  logic              [           AvailW-1:0] avail_i,
    input  logic                                      in_end_i,
    input  logic              [                 31:0] abs_i,
    output logic              [                  7:0] adv_o,
    // Codes for the table fill
    output logic              [          LenIdxW-1:0] nlen_o,
    output logic              [          LenIdxW-1:0] ndist_o,
    output amp_inf_next_t                             lit_next_o,
    output amp_inf_next_t                             dist_next_o,
    output logic                                      lit_single_o,
    // Length array read ports (position: litlen symbol, or nlen + distance symbol)
    input  logic              [          LenIdxW-1:0] lit_idx_i,
    output logic              [                  3:0] lit_len_o,
    // Non-zero lengths of the litlen symbols 16 g to 16 g + 15 (the fill's zero skip)
    input  logic              [          LenGrpW-1:0] lit_grp_i,
    output logic              [       LenGrpSyms-1:0] lit_nz_o,
    input  logic              [          LenIdxW-1:0] dist_idx_i,
    output logic              [                  3:0] dist_len_o
);

  typedef enum logic [3:0] {
    StIdle,
    StHead,
    StClens,
    StClCount,
    StClCode,
    StLens,
    StDrain,
    StWalk,
    StCheck,
    StDone,
    StErr
  } state_e;

  // Bits taken per cycle by two length symbols at most (7-bit code and 7 extra bits each)
  localparam int unsigned LensMinAvail = 4 * ClMaxBits;
  localparam int unsigned HeadBits = 14;
  localparam int unsigned Offsets = 2 * ClMaxBits + 1;
  localparam int unsigned CntW = LenIdxW;
  localparam int unsigned LeftW = MaxCodeBits + 3;

  state_e                                           state_q;
  state_e                                           state_d;
  logic              [  LenIdxW-1:0]                nlen_q;
  logic              [  LenIdxW-1:0]                ndist_q;
  logic              [          4:0]                ncode_q;
  logic              [          5:0]                ncode3_q;
  logic              [         31:0]                hdr_off_q;
  // Code-length code
  logic              [   ClSyms-1:0][          2:0] cl_len_q;
  logic              [  ClMaxBits:1][          4:0] cl_cnt_q;
  logic              [   ClSyms-1:0]                cl_vld_q;
  logic              [   ClSyms-1:0][ClMaxBits-1:0] cl_code_q;
  logic              [   ClSyms-1:0][ClMaxBits-1:0] cl_mask_q;
  logic              [   ClSyms-1:0][          2:0] cl_clen_q;
  logic              [   ClSyms-1:0][          3:0] cl_nbits_q;
  logic                                             cl_bad;
  logic              [   ClSyms-1:0]                cl_vld_d;
  logic              [   ClSyms-1:0][ClMaxBits-1:0] cl_code_d;
  logic              [   ClSyms-1:0][ClMaxBits-1:0] cl_mask_d;
  logic              [   ClSyms-1:0][          2:0] cl_clen_d;
  logic              [   ClSyms-1:0][          3:0] cl_nbits_d;
  // Length decode loop
  logic              [  LenIdxW-1:0]                rem_q;
  logic                                             first_q;
  logic              [  LenIdxW-1:0]                w_pos_q;
  logic                                             more1;
  logic              [          4:0]                adv_lens;
  logic              [  Offsets-1:0][          4:0] dec_tot;
  logic              [  Offsets-1:0]                dec_fit;
  logic              [          3:0]                prev_q;
  logic              [  Offsets-1:0][          4:0] dec_sym;
  logic              [  Offsets-1:0][          3:0] dec_nbits;
  logic              [  Offsets-1:0][          7:0] dec_count;
  logic                                             lens_go;
  logic                                             fit1;
  logic                                             fit2;
  logic                                             take1;
  logic                                             take2;
  logic                                             bad1;
  logic                                             bad2;
  logic                                             end1;
  logic              [          3:0]                bits1;
  logic              [          4:0]                sym2;
  logic              [          7:0]                cnt1;
  logic              [          7:0]                cnt2;
  logic              [          3:0]                val1;
  logic              [          3:0]                val2;
  logic              [  LenIdxW-1:0]                rem1;
  logic              [  LenIdxW-1:0]                rem_d;
  // Write stage
  logic                                             w_vld1_q;
  logic                                             w_vld2_q;
  logic              [          7:0]                w_cnt1_q;
  logic              [          7:0]                w_cnt2_q;
  logic              [          3:0]                w_val1_q;
  logic              [          3:0]                w_val2_q;
  logic              [  LenIdxW-1:0]                w_end1;
  logic              [  LenIdxW-1:0]                w_end2;
  logic              [  LenIdxW-1:0]                w_lit1;
  logic              [  LenIdxW-1:0]                w_lit2;
  logic              [  LenIdxW-1:0]                w_dist1;
  logic              [  LenIdxW-1:0]                w_dist2;
  logic              [          3:0]                len_q       [MaxLens];
  logic              [MaxCodeBits:1][     CntW-1:0] lit_cnt_q;
  logic              [MaxCodeBits:1][     CntW-1:0] dist_cnt_q;
  // Walk over the counts
  logic              [          3:0]                walk_q;
  logic signed       [    LeftW-1:0]                lit_left_q;
  logic signed       [    LeftW-1:0]                dist_left_q;
  logic signed       [    LeftW-1:0]                lit_left_d;
  logic signed       [    LeftW-1:0]                dist_left_d;
  logic                                             lit_over_q;
  logic                                             dist_over_q;
  logic              [  NextCodeW:0]                lit_code_q;
  logic              [  NextCodeW:0]                dist_code_q;
  amp_inf_next_t                                    lit_next_q;
  amp_inf_next_t                                    dist_next_q;
  logic                                             lit_single;
  logic                                             dist_single;
  logic                                             dist_empty;
  // Error
  logic                                             fail;
  amp_pkg::amp_err_e                                fail_code;
  logic              [         31:0]                fail_off;
  logic              [          3:0]                fail_add;
  amp_pkg::amp_err_e                                err_code_q;
  logic              [         31:0]                err_base_q;
  logic              [          3:0]                err_add_q;

  // ---------------------------------------------------------------------------------------
  // Code-length code: counts per length, completeness, canonical code of each symbol
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic signed [8:0] left;
    logic        [7:0] next  [ClMaxBits+1];
    logic              over;
    logic              empty;
    logic        [7:0] code;
    logic        [4:0] rank;
    left = 9'sd1;
    over = 1'b0;
    empty = 1'b1;
    next[0] = '0;
    next[1] = '0;
    for (int unsigned l = 1; l <= ClMaxBits; l++) begin
      left = (left <<< 1) - 9'(cl_cnt_q[l]);
      if (left < 0) over = 1'b1;
      if (cl_cnt_q[l] != '0) empty = 1'b0;
      if (l < ClMaxBits) next[l+1] = (next[l] + 8'(cl_cnt_q[l])) << 1;
    end
    // zlib: the code-length code must be complete; an empty one decodes length 0 from one bit
    cl_bad = over || (left != 0 && !empty);
    for (int unsigned s = 0; s < ClSyms; s++) begin
      rank = '0;
      for (int unsigned t = 0; t < s; t++) begin
        if (cl_len_q[t] == cl_len_q[s]) rank = rank + 5'd1;
      end
      code = next[cl_len_q[s]] + 8'(rank);
      // Stream order: the code's first (most significant) bit in bit 0
      for (int unsigned b = 0; b < ClMaxBits; b++) begin
        cl_code_d[s][b] = (b < 32'(cl_len_q[s])) ? code[32'(cl_len_q[s])-1-b] : 1'b0;
      end
      cl_vld_d[s] = (cl_len_q[s] != '0);
      cl_mask_d[s] = ~(7'h7f << cl_len_q[s]);
      cl_clen_d[s] = cl_len_q[s];
      cl_nbits_d[s] = 4'(cl_len_q[s]) + ((s == 16) ? 4'd2 : (s == 17) ? 4'd3 :
                                         (s == 18) ? 4'd7 : 4'd0);
    end
    if (empty) begin
      cl_vld_d[0]   = 1'b1;
      cl_code_d[0]  = '0;
      cl_mask_d[0]  = '0;
      cl_clen_d[0]  = 3'd1;
      cl_nbits_d[0] = 4'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Length symbols: a decoder at every offset where the second symbol of a cycle can start
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < Offsets; k++) begin : gen_dec
    amp_inf_cl_dec u_dec (
        .sym_vld_i  (cl_vld_q),
        .sym_code_i (cl_code_q),
        .sym_mask_i (cl_mask_q),
        .sym_len_i  (cl_clen_q),
        .sym_nbits_i(cl_nbits_q),
        .bits_i     (win_i[k+:2*ClMaxBits]),
        .sym_o      (dec_sym[k]),
        .nbits_o    (dec_nbits[k]),
        .count_o    (dec_count[k])
    );
  end

  // Bits of a second symbol that starts at offset k, and whether they fit (at input end)
  for (genvar k = 0; k < Offsets; k++) begin : gen_tot
    assign dec_tot[k] = 5'(k) + 5'(dec_nbits[k]);
    assign dec_fit[k] = (AvailW'(dec_tot[k]) <= avail_i);
  end

  // Two symbols a cycle: the second is taken when the first needs no more lengths, raises no
  // error and both fit in the bits left at input end. A symbol that does not fit is decoded
  // again the next cycle as the first, where it gives INPUT_END. The advance does not wait
  // for the repeat checks: a repeat error ends the job, so the pointer after it is not used.
  always_comb begin
    lens_go  = (state_q == StLens) && ((avail_i >= AvailW'(LensMinAvail)) || in_end_i);
    bits1    = dec_nbits[0];
    cnt1     = dec_count[0];
    fit1     = (AvailW'(bits1) <= avail_i);
    more1    = (LenIdxW'(cnt1) != rem_q);
    sym2     = dec_sym[bits1];
    cnt2     = dec_count[bits1];
    fit2     = dec_fit[bits1];
    take1    = lens_go && fit1;
    take2    = take1 && more1 && fit2;
    adv_lens = take1 ? (take2 ? dec_tot[bits1] : 5'(bits1)) : 5'd0;
    val1     = (dec_sym[0] < 5'd16) ? dec_sym[0][3:0] : (dec_sym[0] == 5'd16) ? prev_q : 4'd0;
    val2     = (sym2 < 5'd16) ? sym2[3:0] : (sym2 == 5'd16) ? val1 : 4'd0;
    rem1     = rem_q - LenIdxW'(cnt1);
    rem_d    = rem1 - (take2 ? LenIdxW'(cnt2) : '0);
    // Errors (the first symbol's first): input end, repeat 16 with no length, a run past the
    // lengths
    end1     = lens_go && !fit1;
    bad1     = take1 && (((dec_sym[0] == 5'd16) && first_q) || (LenIdxW'(cnt1) > rem_q));
    bad2     = take2 && (LenIdxW'(cnt2) > rem1);
  end

  // ---------------------------------------------------------------------------------------
  // Next state, errors and the bit buffer advance
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d   = state_q;
    adv_o     = 8'd0;
    fail      = 1'b0;
    fail_code = amp_pkg::ErrNone;
    fail_off  = hdr_off_q;
    fail_add  = '0;
    unique case (state_q)
      StIdle:    ;
      StHead: begin
        if (avail_i >= AvailW'(HeadBits)) begin
          adv_o = 8'(HeadBits);
          if (win_i[4:0] > 5'd29 || win_i[9:5] > 5'd29) begin
            fail      = 1'b1;
            fail_code = amp_pkg::ErrTooManySyms;
          end else begin
            state_d = StClens;
          end
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      StClens: begin
        if (avail_i >= AvailW'(ncode3_q)) begin
          adv_o   = 8'(ncode3_q);
          state_d = StClCount;
        end else if (in_end_i) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end
      end
      StClCount: state_d = StClCode;
      StClCode: begin
        if (cl_bad) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrClSet;
        end else begin
          state_d = StLens;
        end
      end
      StLens: begin
        if (end1) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrInputEnd;
        end else if (bad1 || bad2) begin
          fail      = 1'b1;
          fail_code = amp_pkg::ErrBlRepeat;
          fail_off  = abs_i;
          fail_add  = bad1 ? 4'd0 : bits1;
        end else if (take1) begin
          if (rem_d == '0) state_d = StDrain;
        end
        adv_o = 8'(adv_lens);
      end
      StDrain:   state_d = StWalk;
      StWalk:    if (walk_q == 4'(MaxCodeBits)) state_d = StCheck;
      StCheck: begin
        fail = 1'b1;
        if (len_q[256] == '0) begin
          fail_code = amp_pkg::ErrMissingEob;
        end else if (lit_over_q || (lit_left_q != 0 && !lit_single)) begin
          fail_code = amp_pkg::ErrLitLenSet;
        end else if (dist_over_q || (dist_left_q != 0 && !dist_single && !dist_empty)) begin
          fail_code = amp_pkg::ErrDistSet;
        end else begin
          fail    = 1'b0;
          state_d = StDone;
        end
      end
      StDone:    ;
      StErr:     ;
      default:   state_d = StIdle;
    endcase
    if (fail) state_d = StErr;
    if (start_i) state_d = StHead;
    if (clear_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) hdr_off_q <= hdr_off_i;
  end

  always_ff @(posedge clk_i) begin
    if (fail) begin
      err_code_q <= fail_code;
      err_base_q <= fail_off;
      err_add_q  <= fail_add;
    end
  end

  // HLIT, HDIST, HCLEN; the code-length code lengths in the order of the header
  always_ff @(posedge clk_i) begin
    if (state_q == StHead) begin
      nlen_q   <= LenIdxW'(win_i[4:0]) + LenIdxW'(257);
      ndist_q  <= LenIdxW'(win_i[9:5]) + LenIdxW'(1);
      ncode_q  <= 5'(win_i[13:10]) + 5'd4;
      ncode3_q <= 6'(win_i[13:10]) * 6'd3 + 6'd12;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StClens) begin
      for (int unsigned i = 0; i < ClSyms; i++) begin
        cl_len_q[cl_order(i)] <= (i < 32'(ncode_q)) ? win_i[3*i+:3] : 3'd0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StClCount) begin
      for (int unsigned l = 1; l <= ClMaxBits; l++) begin
        logic [4:0] n;
        n = '0;
        for (int unsigned s = 0; s < ClSyms; s++) n = n + 5'(cl_len_q[s] == 3'(l));
        cl_cnt_q[l] <= n;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StClCode) begin
      cl_vld_q   <= cl_vld_d;
      cl_code_q  <= cl_code_d;
      cl_mask_q  <= cl_mask_d;
      cl_clen_q  <= cl_clen_d;
      cl_nbits_q <= cl_nbits_d;
    end
  end

  // Loop position: lengths left, lengths so far, the last length (for repeat 16)
  always_ff @(posedge clk_i) begin
    if (state_q == StClens) begin
      rem_q   <= nlen_q + ndist_q;
      first_q <= 1'b1;
      prev_q  <= '0;
    end else if (take1) begin
      rem_q   <= rem_d;
      first_q <= 1'b0;
      prev_q  <= take2 ? val2 : val1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write stage: the runs of this cycle's symbols into the length array and the counts
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_vld1_q <= 1'b0;
      w_vld2_q <= 1'b0;
    end else begin
      w_vld1_q <= take1 && !clear_i;
      w_vld2_q <= take2 && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take1) begin
      w_cnt1_q <= cnt1;
      w_cnt2_q <= take2 ? cnt2 : 8'd0;
      w_val1_q <= val1;
      w_val2_q <= val2;
    end
  end

  // Position of the next run (the lengths written so far)
  always_ff @(posedge clk_i) begin
    if (state_q == StClens) begin
      w_pos_q <= '0;
    end else if (w_vld1_q) begin
      w_pos_q <= w_end2;
    end
  end

  // Run ends, and the part of each run that lies in the litlen lengths
  always_comb begin
    w_end1  = w_pos_q + LenIdxW'(w_cnt1_q);
    w_end2  = w_end1 + LenIdxW'(w_cnt2_q);
    w_lit1  = (w_pos_q >= nlen_q) ? '0 : (w_end1 <= nlen_q) ? LenIdxW'(w_cnt1_q) : nlen_q - w_pos_q;
    w_lit2  = (w_end1 >= nlen_q) ? '0 : (w_end2 <= nlen_q) ? LenIdxW'(w_cnt2_q) : nlen_q - w_end1;
    w_dist1 = LenIdxW'(w_cnt1_q) - w_lit1;
    w_dist2 = LenIdxW'(w_cnt2_q) - w_lit2;
  end

  for (genvar i = 0; i < MaxLens; i++) begin : gen_len
    logic in1;
    logic in2;
    assign in1 = w_vld1_q && (LenIdxW'(i) >= w_pos_q) && (LenIdxW'(i) < w_end1);
    assign in2 = w_vld2_q && (LenIdxW'(i) >= w_end1) && (LenIdxW'(i) < w_end2);
    always_ff @(posedge clk_i) begin
      if (in1 || in2) len_q[i] <= in1 ? w_val1_q : w_val2_q;
    end
  end

  for (genvar l = 1; l <= MaxCodeBits; l++) begin : gen_cnt
    logic [CntW-1:0] add_lit;
    logic [CntW-1:0] add_dist;
    always_comb begin
      add_lit  = '0;
      add_dist = '0;
      if (w_vld1_q && w_val1_q == 4'(l)) begin
        add_lit  = w_lit1;
        add_dist = w_dist1;
      end
      if (w_vld2_q && w_val2_q == 4'(l)) begin
        add_lit  = add_lit + w_lit2;
        add_dist = add_dist + w_dist2;
      end
    end
    always_ff @(posedge clk_i) begin
      if (state_q == StClens) begin
        lit_cnt_q[l]  <= '0;
        dist_cnt_q[l] <= '0;
      end else begin
        lit_cnt_q[l]  <= lit_cnt_q[l] + add_lit;
        dist_cnt_q[l] <= dist_cnt_q[l] + add_dist;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Walk over the lengths 1 to 15: the code space left (over-subscribed when negative) and the
  // first code of each length (section 3.2.2, step 2)
  // ---------------------------------------------------------------------------------------
  always_comb begin
    lit_left_d  = (lit_left_q <<< 1) - LeftW'(lit_cnt_q[walk_q]);
    dist_left_d = (dist_left_q <<< 1) - LeftW'(dist_cnt_q[walk_q]);
  end

  always_ff @(posedge clk_i) begin
    if (state_q != StWalk) begin
      walk_q      <= 4'd1;
      lit_left_q  <= LeftW'(1);
      dist_left_q <= LeftW'(1);
      lit_over_q  <= 1'b0;
      dist_over_q <= 1'b0;
      lit_code_q  <= '0;
      dist_code_q <= '0;
    end else begin
      walk_q              <= walk_q + 4'd1;
      lit_left_q          <= lit_left_d;
      dist_left_q         <= dist_left_d;
      lit_over_q          <= lit_over_q || (lit_left_d < 0);
      dist_over_q         <= dist_over_q || (dist_left_d < 0);
      lit_next_q[walk_q]  <= NextCodeW'(lit_code_q);
      dist_next_q[walk_q] <= NextCodeW'(dist_code_q);
      lit_code_q          <= (lit_code_q + (NextCodeW + 1)'(lit_cnt_q[walk_q])) << 1;
      dist_code_q         <= (dist_code_q + (NextCodeW + 1)'(dist_cnt_q[walk_q])) << 1;
    end
  end

  // A single code of length 1 (the only incomplete code zlib accepts), and the empty code
  always_comb begin
    logic lit_long;
    logic dist_long;
    lit_long  = 1'b0;
    dist_long = 1'b0;
    for (int unsigned l = 2; l <= MaxCodeBits; l++) begin
      if (lit_cnt_q[l] != '0) lit_long = 1'b1;
      if (dist_cnt_q[l] != '0) dist_long = 1'b1;
    end
    lit_single  = (lit_cnt_q[1] == CntW'(1)) && !lit_long;
    dist_single = (dist_cnt_q[1] == CntW'(1)) && !dist_long;
    dist_empty  = (dist_cnt_q[1] == '0) && !dist_long;
  end

  assign done_o       = (state_q == StDone);
  assign err_o        = (state_q == StErr);
  assign err_code_o   = err_code_q;
  assign err_off_o    = err_base_q + 32'(err_add_q);
  assign nlen_o       = nlen_q;
  assign ndist_o      = ndist_q;
  assign lit_next_o   = lit_next_q;
  assign dist_next_o  = dist_next_q;
  assign lit_single_o = lit_single;
  assign lit_len_o    = len_q[lit_idx_i];

  always_comb begin
    for (int unsigned b = 0; b < LenGrpSyms; b++) begin
      logic [LenIdxW-1:0] at;
      at          = {lit_grp_i, LenGrpBits'(b)};
      lit_nz_o[b] = (32'(at) < MaxLens) && (len_q[at] != 4'd0);
    end
  end
  assign dist_len_o = len_q[dist_idx_i];

endmodule

// amp_match_sel_plan: decision plan of one window for the match selector (stages S1, S2).
// Function: S1 takes each offset p as a decision point and finds its decision (lazy literal
//   then match at p+1, match, or literal), the tokens it puts in the window's slots, and the
//   next decision point in the window (one-hot) or the exit state for the next window; also
//   the forced decision (match at offset 0 without a lazy test). S2 follows the chain from
//   every entry (offsets 0 .. W-1, and forced as entry W): decision points reached, slot
//   tokens emitted (valid, match), and the exit state. The selector loop then needs only a
//   multiplexer over the entries.
// Exit state: skip (one whole window covered first), mode (normal, forced, extend), offset,
//   and for extend: distance, history word of the first compare window, byte rotation
//   (-D mod W) and register source (D <= 2W).
// Latency: two cycles. Handshakes: none; S1 loads with s1_en_i, S2 with s2_en_i (a window
//   enters the stage).
module amp_match_sel_plan #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned Win = amp_cfg_pkg::window_bytes(Config),
    localparam int unsigned OffW = $clog2(W),
    localparam int unsigned WordW = $clog2(Win / W),
    localparam int unsigned LenW = $clog2(W + 1),
    localparam int unsigned MlenW = $clog2(W + 2),
    localparam int unsigned DistW = amp_pkg::TokDistW,
    localparam int unsigned Entries = W + 1
) (
    // Clock
    input  logic                          clk_i,
    // A window enters S1, S2
    input  logic                          s1_en_i,
    input  logic                          s2_en_i,
    // Window: level default, window index, per offset results (len of offset W = next window)
    input  logic                          dflt_i,
    input  logic [  WordW-1:0]            widx_i,
    input  logic [        W:0][ LenW-1:0] len_i,
    input  logic [      W-1:0][MlenW-1:0] mlen_i,
    input  logic [      W-1:0]            ext_i,
    input  logic [      W-1:0][DistW-1:0] dist_i,
    // Chain tables per entry (registered at S2)
    output logic [Entries-1:0][    W-1:0] tok_valid_o,
    output logic [Entries-1:0][    W-1:0] tok_match_o,
    output logic [Entries-1:0]            exit_skip_o,
    output logic [Entries-1:0][      1:0] exit_mode_o,
    output logic [Entries-1:0][   OffW:0] exit_off_o,
    output logic [Entries-1:0][DistW-1:0] exit_dist_o,
    output logic [Entries-1:0][WordW-1:0] exit_word_o,
    output logic [Entries-1:0][ OffW-1:0] exit_rot_o,
    output logic [Entries-1:0]            exit_regsrc_o
);

  localparam logic [1:0] ModeNormal = 2'd0;
  localparam logic [1:0] ModeForced = 2'd1;
  localparam logic [1:0] ModeExtend = 2'd2;
  localparam int unsigned NextW = $clog2(3 * W);
  localparam int unsigned MinMatch = amp_pkg::MatchLenMin;
  localparam int unsigned Forced = W;

  if (W < 4 || (W & (W - 1)) != 0) begin : gen_check_w
    $fatal(1, "amp_match_sel_plan: W must be a power of two of at least 4");
  end

  // Decision of one point: slot tokens, next point or exit
  typedef struct packed {
    logic             t1_valid;     // token at slot p
    logic             t1_match;
    logic             t2_valid;     // match token at slot p+1 (after a lazy literal)
    logic [W-1:0]     next_oh;      // next decision point in the window
    logic             exit_valid;
    logic             exit_skip;
    logic [1:0]       exit_mode;
    logic [OffW:0]    exit_off;     // 0 .. W (W: extend compares only the next window's byte 0)
    logic [DistW-1:0] exit_dist;
    logic [WordW-1:0] exit_word;
    logic [OffW-1:0]  exit_rot;
    logic             exit_regsrc;
  } plan_t;

  // Extend exit fields of a match at offset m of this window: its history compare is in
  // window widx + 1, reading word (widx + 1) - ceil(D / W).
  logic [W-1:0][WordW-1:0] ext_word;
  logic [W-1:0][ OffW-1:0] ext_rot;
  logic [W-1:0]            ext_regsrc;
  logic [W-1:0][  DistW:0] dist_up;

  always_comb begin
    for (int unsigned m = 0; m < W; m++) begin
      dist_up[m]    = {1'b0, dist_i[m]} + (DistW + 1)'(W - 1);
      ext_word[m]   = widx_i + WordW'(1) - dist_up[m][OffW+:WordW];
      ext_rot[m]    = OffW'(0) - dist_i[m][OffW-1:0];
      ext_regsrc[m] = (dist_i[m] <= DistW'(2 * W));
    end
  end

  // Turn a next position (relative to offset 0) into a one-hot point or a normal exit
  function automatic plan_t plan_next(input plan_t pl, input logic [NextW-1:0] nxt);
    plan_t r;
    logic [NextW-1:0] over;
    r = pl;
    if (nxt < NextW'(W)) begin
      r.next_oh[nxt[OffW-1:0]] = 1'b1;
    end else begin
      over         = nxt - NextW'(W);
      r.exit_valid = 1'b1;
      r.exit_skip  = (over >= NextW'(W));
      r.exit_mode  = ModeNormal;
      r.exit_off   = {1'b0, over[OffW-1:0]};
    end
    return r;
  endfunction

  // A match at m with all W+1 slot bytes equal covers m .. m+W; its history compare starts
  // in window widx + 1 at offset m + 1 (offset W: only byte 0 of the window after).
  function automatic plan_t plan_extend(input plan_t pl, input int unsigned m);
    plan_t r;
    r             = pl;
    r.exit_valid  = 1'b1;
    r.exit_skip   = 1'b0;
    r.exit_mode   = ModeExtend;
    r.exit_off    = (OffW + 1)'(m + 1);
    r.exit_dist   = dist_i[m];
    r.exit_word   = ext_word[m];
    r.exit_rot    = ext_rot[m];
    r.exit_regsrc = ext_regsrc[m];
    return r;
  endfunction

  // S1: decision at every offset as a normal decision point, and the forced decision
  plan_t [W-1:0] plan_d;
  plan_t         forced_d;
  plan_t [W-1:0] plan_q;
  plan_t         forced_q;

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      logic lazy;
      logic take;
      plan_d[p] = '0;
      lazy = dflt_i && (len_i[p] >= LenW'(MinMatch)) && (len_i[p] < LenW'(W)) &&
             (len_i[p+1] > len_i[p]);
      take = !lazy && (len_i[p] >= LenW'(MinMatch));
      if (lazy) begin
        plan_d[p].t1_valid = 1'b1;
        if (p == W - 1) begin
          plan_d[p].exit_valid = 1'b1;
          plan_d[p].exit_mode  = ModeForced;
        end else if (ext_i[p+1]) begin
          plan_d[p] = plan_extend(plan_d[p], p + 1);
        end else begin
          plan_d[p].t2_valid = 1'b1;
          plan_d[p] = plan_next(plan_d[p], NextW'(p + 1) + NextW'(mlen_i[p+1]));
        end
      end else if (take) begin
        if (ext_i[p]) begin
          plan_d[p] = plan_extend(plan_d[p], p);
        end else begin
          plan_d[p].t1_valid = 1'b1;
          plan_d[p].t1_match = 1'b1;
          plan_d[p] = plan_next(plan_d[p], NextW'(p) + NextW'(mlen_i[p]));
        end
      end else begin
        plan_d[p].t1_valid = 1'b1;
        plan_d[p] = plan_next(plan_d[p], NextW'(p + 1));
      end
    end
  end

  // Forced: the match at offset 0 chosen by a lazy test at the end of the previous window
  always_comb begin
    forced_d = '0;
    if (ext_i[0]) begin
      forced_d = plan_extend(forced_d, 0);
    end else begin
      forced_d.t2_valid = 1'b1;
      forced_d = plan_next(forced_d, NextW'(mlen_i[0]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_en_i) begin
      plan_q   <= plan_d;
      forced_q <= forced_d;
    end
  end

  // S2: chain from every entry. reach[e][p]: p is a decision point from entry e.
  logic  [Entries-1:0][W-1:0] reach;
  logic  [Entries-1:0][W-1:0] tv_d;
  logic  [Entries-1:0][W-1:0] tm_d;
  plan_t [Entries-1:0]        exit_d;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned p = 0; p < W; p++) begin
        if (e == Forced) begin
          reach[e][p] = forced_q.next_oh[p];
        end else begin
          reach[e][p] = (p == e);
        end
        for (int unsigned s = 0; s < p; s++) begin
          reach[e][p] = reach[e][p] || (reach[e][s] && plan_q[s].next_oh[p]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned o = 0; o < W; o++) begin
        logic first;
        logic second;
        first = reach[e][o] && plan_q[o].t1_valid;
        second = (o == 0) ? ((e == Forced) && forced_q.t2_valid) :
                            (reach[e][o-1] && plan_q[o-1].t2_valid);
        tv_d[e][o] = first || second;
        tm_d[e][o] = first ? plan_q[o].t1_match : 1'b1;
      end
    end
  end

  // Exit: exactly one reached point (or the forced decision itself) leaves the window
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      exit_d[e] = '0;
      if (e == Forced && forced_q.exit_valid) exit_d[e] = forced_q;
      for (int unsigned p = 0; p < W; p++) begin
        if (reach[e][p] && plan_q[p].exit_valid) exit_d[e] = exit_d[e] | plan_q[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_en_i) begin
      tok_valid_o <= tv_d;
      tok_match_o <= tm_d;
      for (int unsigned e = 0; e < Entries; e++) begin
        exit_skip_o[e]   <= exit_d[e].exit_skip;
        exit_mode_o[e]   <= exit_d[e].exit_mode;
        exit_off_o[e]    <= exit_d[e].exit_off;
        exit_dist_o[e]   <= exit_d[e].exit_dist;
        exit_word_o[e]   <= exit_d[e].exit_word;
        exit_rot_o[e]    <= exit_d[e].exit_rot;
        exit_regsrc_o[e] <= exit_d[e].exit_regsrc;
      end
    end
  end

  // ceil(D / W) is taken modulo WIN / W words: the bits below and above are not needed.
  logic unused_dist_up;
  assign unused_dist_up = ^dist_up;

endmodule

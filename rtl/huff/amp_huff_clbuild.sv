// amp_huff_clbuild: the code-length code of one request, build(fcl, 19, 7).
// Function: the symbols with fcl > 0 (padded to two with the lowest-numbered symbols not
//   taken, frequency 0) enter a 19-cell amp_huff_sort one a cycle; amp_huff_tree makes the
//   tree and its level counts; amp_huff_limit limits them to 7; the sorted leaves are walked
//   from the most frequent down to give the lengths (and sum fcl * len); the canonical codes
//   are then assigned in symbol order, one symbol a cycle, and bit-reversed. ncl is the count
//   of lengths in the transmission order 16, 17, 18, 0, 8, ... up to the last non-zero one,
//   at least 4.
// Latency: about 19 + m + depths + limit steps + m + 19 + 6 cycles (under 110).
// Handshakes: start_i while idle (fcl_i is taken at the start); done_o pulses when the outputs
//   hold the result, which stays until the next start.
module amp_huff_clbuild
  import amp_huff_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Run-length symbol counts
    input  logic                            start_i,
    input  logic [ClSyms-1:0][ ClFreqW-1:0] fcl_i,
    // Code-length code
    output logic                            done_o,
    output logic [ClSyms-1:0][         2:0] cl_len_o,
    output logic [ClSyms-1:0][ClMaxLen-1:0] cl_code_rev_o,
    output logic [ClSymW-1:0]               ncl_o,
    output logic [ CostW-1:0]               cl_cost_o,
    output logic                            busy_o
);

  localparam int unsigned ClCountW = $clog2(ClSyms + 1);
  localparam int unsigned ClWeightW = ClFreqW + 1;
  // A tree of ClSyms leaves is at most ClSyms - 1 deep: depths 0 .. ClSyms - 1 suffice.
  localparam int unsigned ClDepths = ClSyms;

  typedef enum logic [2:0] {
    StIdle,    // waiting for a start
    StInsert,  // symbols 0..18 offered to the sorter
    StPad,     // pads, then the segment close
    StTree,    // tree and level counts
    StLimit,   // length limit to 7
    StWalk,    // lengths from the most frequent leaf down
    StCodes,   // canonical codes in symbol order
    StDone     // ncl registered, done
  } state_e;

  state_e                              state_q;
  logic   [  ClSyms-1:0][ ClFreqW-1:0] fcl_q;  // counts taken at the start
  state_e                              state_d;
  logic   [  ClSymW-1:0]               sym_q;  // symbol offered (insert) or coded (codes)
  logic   [ClCountW-1:0]               taken_q;
  logic                                sym0_q;  // symbol 0 taken
  logic   [         1:0]               pad_q;  // pads sent
  logic   [         1:0]               pads_needed;
  logic                                in_valid;
  logic                                in_ready;
  logic                                in_close;
  logic   [ ClFreqW-1:0]               in_freq;
  logic   [  ClSymW-1:0]               in_sym;
  logic                                leaf_valid;
  logic                                leaf_ready;
  logic   [ ClFreqW-1:0]               leaf_freq;
  logic   [  ClSymW-1:0]               leaf_sym;
  logic                                leaf_last;
  logic                                sl_valid;
  logic                                sl_two;
  logic   [ClCountW-1:0]               sl_idx;
  logic   [         1:0][ ClFreqW-1:0] sl_freq;
  logic   [         1:0][  ClSymW-1:0] sl_sym;
  logic   [ ClFreqW-1:0]               sl_freq_q                                          [ClSyms];
  logic   [  ClSymW-1:0]               sl_sym_q                                           [ClSyms];
  logic                                tree_valid;
  logic   [ClDepths-1:0][ClCountW-1:0] tree_bits;
  logic   [ClCountW-1:0]               tree_leaves;
  logic   [ClCountW-1:0]               m_q;
  logic                                lim_done;
  logic   [ClDepths-1:0][ClCountW-1:0] lim_bits;
  logic   [  ClMaxLen:0][ClCountW-1:0] lb_q;
  logic   [ClCountW-1:0]               pos_q;
  logic   [         2:0]               cur_len_q;
  logic   [ClCountW-1:0]               cur_left_q;
  logic   [         2:0]               first_len;
  logic   [         2:0]               next_len;
  logic   [  ClMaxLen:1][ClMaxLen-1:0] nc_q;
  logic   [  ClMaxLen:0]               nc_code_q;
  logic   [         2:0]               nc_len_q;
  logic   [  ClSyms-1:0][         2:0] len_q;
  logic   [  ClSyms-1:0][ClMaxLen-1:0] code_q;
  logic   [   CostW-1:0]               cost_q;
  logic   [  ClSymW-1:0]               ncl_q;
  logic   [  ClSymW-1:0]               ncl_d;
  logic                                walk_last;
  logic                                walk_act_q;
  logic                                nc_act_q;
  logic   [  ClMaxLen:0]               nc_code_d;
  logic                                sort_busy;
  logic                                tree_busy;
  logic                                lim_busy;

  // Sorter input: symbols in order, then pads (frequency 0), then the close.
  always_comb begin
    pads_needed = (taken_q >= ClCountW'(2)) ? 2'd0 : 2'd2 - 2'(taken_q);
    in_valid    = 1'b0;
    in_close    = 1'b0;
    in_freq     = fcl_q[sym_q];
    in_sym      = sym_q;
    if (state_q == StInsert) begin
      in_valid = (fcl_q[sym_q] != '0);
    end else if (state_q == StPad) begin
      in_valid = 1'b1;
      in_freq  = '0;
      if (pad_q == pads_needed) begin
        in_close = 1'b1;
      end else if (taken_q == '0) begin
        in_sym = ClSymW'(pad_q);
      end else begin
        in_sym = sym0_q ? ClSymW'(1) : ClSymW'(0);
      end
    end
  end

  amp_huff_sort #(
      .Cells(ClSyms),
      .FreqW(ClFreqW),
      .SymW (ClSymW)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_close_i (in_close),
      .in_freq_i  (in_freq),
      .in_sym_i   (in_sym),
      .out_valid_o(leaf_valid),
      .out_ready_i(leaf_ready),
      .out_freq_o (leaf_freq),
      .out_sym_o  (leaf_sym),
      .out_last_o (leaf_last),
      .busy_o     (sort_busy)
  );

  amp_huff_tree #(
      .MaxLeaves(ClSyms),
      .FreqW    (ClFreqW),
      .SymW     (ClSymW),
      .WeightW  (ClWeightW),
      .NumDepths(ClDepths),
      .CountW   (ClCountW)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .leaf_valid_i(leaf_valid),
      .leaf_ready_o(leaf_ready),
      .leaf_two_i  (1'b0),
      .leaf_freq_i ({{ClFreqW{1'b0}}, leaf_freq}),
      .leaf_sym_i  ({{ClSymW{1'b0}}, leaf_sym}),
      .leaf_last_i (leaf_last),
      .sl_valid_o  (sl_valid),
      .sl_two_o    (sl_two),
      .sl_idx_o    (sl_idx),
      .sl_freq_o   (sl_freq),
      .sl_sym_o    (sl_sym),
      .res_valid_o (tree_valid),
      .res_ready_i (state_q == StTree),
      .res_bits_o  (tree_bits),
      .res_leaves_o(tree_leaves),
      .busy_o      (tree_busy)
  );

  amp_huff_limit #(
      .NumDepths(ClDepths),
      .CountW   (ClCountW),
      .Lmax     (ClMaxLen)
  ) u_limit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(state_q == StTree && tree_valid),
      .bits_i (tree_bits),
      .done_o (lim_done),
      .bits_o (lim_bits),
      .busy_o (lim_busy)
  );

  // The sorter gives one leaf a transfer (leaf_two_i low), so only leaf 0 is captured.
  always_ff @(posedge clk_i) begin
    if (sl_valid) begin
      sl_freq_q[sl_idx] <= sl_freq[0];
      sl_sym_q[sl_idx]  <= sl_sym[0];
    end
  end

  logic unused_sl;
  assign unused_sl = sl_two ^ (^sl_freq[1]) ^ (^sl_sym[1]);

  // Shortest length in use, and the next longer one after cur_len_q.
  always_comb begin
    first_len = '0;
    next_len  = '0;
    for (int l = ClMaxLen; l >= 1; l--) begin
      if (lim_bits[l] != '0) first_len = 3'(l);
      if (lb_q[l] != '0 && l > int'(cur_len_q)) next_len = 3'(l);
    end
    walk_last = (pos_q == '0);
    nc_code_d = (nc_code_q + (ClMaxLen + 1)'(lb_q[nc_len_q-1'b1])) << 1;
  end

  // Walk and first-code activity flags.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_act_q <= 1'b0;
      nc_act_q   <= 1'b0;
    end else if (state_q == StLimit && lim_done) begin
      walk_act_q <= 1'b1;
      nc_act_q   <= 1'b1;
    end else if (state_q == StWalk) begin
      if (walk_act_q && walk_last) walk_act_q <= 1'b0;
      if (nc_act_q && nc_len_q == 3'(ClMaxLen)) nc_act_q <= 1'b0;
    end
  end

  // ncl: one more than the last transmission position with a non-zero length, at least 4.
  always_comb begin
    ncl_d = ClSymW'(4);
    for (int unsigned p = 4; p < ClSyms; p++) begin
      if (len_q[cl_order(p)] != '0) ncl_d = ClSymW'(p + 1);
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:   if (start_i) state_d = StInsert;
      StInsert: if (sym_q == ClSymW'(ClSyms - 1) && (!in_valid || in_ready)) state_d = StPad;
      StPad:    if (in_close && in_ready) state_d = StTree;
      StTree:   if (tree_valid) state_d = StLimit;
      StLimit:  if (lim_done) state_d = StWalk;
      StWalk:   if (!walk_act_q && !nc_act_q) state_d = StCodes;
      StCodes:  if (sym_q == ClSymW'(ClSyms - 1)) state_d = StDone;
      StDone:   state_d = StIdle;
      default:  state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) state_q <= StIdle;
    else state_q <= state_d;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) fcl_q <= fcl_i;
  end

  // Insertion, pads and the code assignment share the symbol counter.
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      sym_q   <= '0;
      taken_q <= '0;
      sym0_q  <= 1'b0;
      pad_q   <= '0;
    end else if (state_q == StInsert) begin
      if (!in_valid || in_ready) begin
        sym_q <= (sym_q == ClSymW'(ClSyms - 1)) ? '0 : sym_q + 1'b1;
        if (in_valid) begin
          taken_q <= taken_q + 1'b1;
          if (sym_q == '0) sym0_q <= 1'b1;
        end
      end
    end else if (state_q == StPad) begin
      if (in_ready && !in_close) pad_q <= pad_q + 1'b1;
    end else if (state_q == StCodes) begin
      sym_q <= sym_q + 1'b1;
    end
  end

  // Walk: lengths from the shortest up, first codes of lengths 1..7 alongside.
  always_ff @(posedge clk_i) begin
    if (state_q == StTree && tree_valid) begin
      m_q <= tree_leaves;
    end else if (state_q == StLimit && lim_done) begin
      lb_q       <= lim_bits[ClMaxLen:0];
      pos_q      <= m_q - 1'b1;
      cur_len_q  <= first_len;
      cur_left_q <= lim_bits[first_len];
      nc_len_q   <= 3'd1;
      nc_code_q  <= '0;
      len_q      <= '0;
      cost_q     <= '0;
    end else if (state_q == StWalk) begin
      if (walk_act_q) begin
        len_q[sl_sym_q[pos_q]] <= cur_len_q;
        cost_q                 <= cost_q + CostW'(sl_freq_q[pos_q] * cur_len_q);
        pos_q                  <= pos_q - 1'b1;
        if (cur_left_q == ClCountW'(1)) begin
          cur_len_q  <= next_len;
          cur_left_q <= lb_q[next_len];
        end else begin
          cur_left_q <= cur_left_q - 1'b1;
        end
      end
      if (nc_act_q) begin
        nc_q[nc_len_q] <= nc_code_d[ClMaxLen-1:0];
        nc_code_q      <= nc_code_d;
        nc_len_q       <= nc_len_q + 1'b1;
      end
    end else if (state_q == StCodes) begin
      if (len_q[sym_q] != '0) begin
        code_q[sym_q]      <= nc_q[len_q[sym_q]];
        nc_q[len_q[sym_q]] <= nc_q[len_q[sym_q]] + 1'b1;
      end else begin
        code_q[sym_q] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StDone) ncl_q <= ncl_d;
  end

  // Bit-reversed codes for packing least significant bit first.
  always_comb begin
    for (int unsigned s = 0; s < ClSyms; s++) begin
      cl_code_rev_o[s] = ClMaxLen'(code_reverse(CodeW'(code_q[s]), LenW'(len_q[s])));
    end
  end

  logic done_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) done_q <= 1'b0;
    else done_q <= (state_q == StDone);
  end

  assign done_o    = done_q;
  assign cl_len_o  = len_q;
  assign ncl_o     = ncl_q;
  assign cl_cost_o = cost_q;
  assign busy_o    = (state_q != StIdle) || done_q || sort_busy || tree_busy || lim_busy;

endmodule

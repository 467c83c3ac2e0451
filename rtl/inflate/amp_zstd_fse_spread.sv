// amp_zstd_fse_spread: symbol store and state pass of an FSE decoding table ("Zstandard
//   Compression Format", section "From normalized distribution to decoding tables").
// Function: keeps, per symbol given, its next-state counter and the running sum of positive
//   probabilities, and the "less than 1" symbols in natural order with their step index; then
//   writes the table in ascending state order without a spread table: state s <= high sits at
//   step j = s * step**-1 mod N, its allocation slot is j minus the "less than 1" positions
//   met before step j, and its symbol is the first present symbol whose running sum exceeds
//   the slot. States above high hold the "less than 1" symbols (nb_bits = log, base 0).
// Latency: the state pass issues one state a cycle from pass_i; each cell leaves 6 cycles
//   after its issue (registered wr_* outputs); done_o comes with the last cell.
// Handshakes: init_i (one cycle, no pass running) clears the store for a table of log al_i
//   (held to done_o); sym_valid_i gives one symbol a cycle (symbols in ascending order);
//   pass_i (one cycle, after the last symbol's cycle) starts the pass.
module amp_zstd_fse_spread
  import amp_zstd_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Table start and accuracy log
    input  logic                      init_i,
    input  logic       [ FseLogW-1:0] al_i,
    // Symbols from the description parser or a predefined distribution
    input  logic                      sym_valid_i,
    input  logic       [ FseSymW-1:0] sym_idx_i,
    input  logic                      sym_lt1_i,
    input  logic       [         9:0] sym_cnt_i,
    // State pass
    input  logic                      pass_i,
    output logic                      wr_valid_o,
    output logic       [FseAddrW-1:0] wr_addr_o,
    output fse_entry_t                wr_entry_o,
    output logic                      done_o
);

  // Store geometry: the largest alphabet (match lengths, 53 symbols) bounds both the symbol
  // entries and the "less than 1" entries; a power-of-two padding for the count trees.
  localparam int unsigned NumSyms = FseMlMaxSym + 1;
  localparam int unsigned TreeSize = 64;
  localparam int unsigned TreeLevels = 6;
  localparam int unsigned CntW = 10;
  localparam int unsigned RankW = 6;

  // ---------------------------------------------------------------------------------------
  // Table geometry of the log: size mask and the inverse of the spread step modulo the size
  // (step = size/2 + size/8 + 3 is odd, so it has one)
  // ---------------------------------------------------------------------------------------
  logic [FseAddrW-1:0] size_mask;
  logic [FseAddrW-1:0] step_inv;

  always_comb begin
    size_mask = FseAddrW'((10'd1 << al_i) - 10'd1);
    unique case (al_i)
      4'd5: step_inv = 9'd7;
      4'd6: step_inv = 9'd3;
      4'd7: step_inv = 9'd91;
      4'd8: step_inv = 9'd11;
      default: step_inv = 9'd363;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Symbol store
  // ---------------------------------------------------------------------------------------
  logic [NumSyms-1:0] pres_q;
  logic [CntW-1:0] ctr_q[NumSyms];
  logic [CntW-1:0] cum_q[NumSyms];
  logic [CntW-1:0] cum_acc_q;
  logic [FseSymW-1:0] lt1_sym_q[NumSyms];
  logic [FseAddrW-1:0] jt_q[NumSyms];
  logic [RankW-1:0] nlt1_q;
  logic [FseAddrW-1:0] jt_acc_q;

  logic pos_take;
  logic lt1_take;
  logic [CntW-1:0] cum_nx;

  assign pos_take = sym_valid_i && !sym_lt1_i;
  assign lt1_take = sym_valid_i && sym_lt1_i;
  assign cum_nx   = cum_acc_q + sym_cnt_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pres_q <= '0;
    end else if (init_i) begin
      pres_q <= '0;
    end else if (pos_take) begin
      pres_q[sym_idx_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      cum_acc_q <= '0;
    end else if (pos_take) begin
      cum_acc_q <= cum_nx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pos_take) cum_q[sym_idx_i] <= cum_nx;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nlt1_q <= '0;
    end else if (init_i) begin
      nlt1_q <= '0;
    end else if (lt1_take) begin
      nlt1_q <= nlt1_q + RankW'(1);
    end
  end

  // Step index of the k-th "less than 1" position, N - 1 - k: (N - 1 - k) * step**-1 mod N,
  // starting at -step**-1 and falling by step**-1
  always_ff @(posedge clk_i) begin
    if (init_i) begin
      jt_acc_q <= (~step_inv + FseAddrW'(1)) & size_mask;
    end else if (lt1_take) begin
      jt_acc_q <= (jt_acc_q - step_inv) & size_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lt1_take) begin
      lt1_sym_q[nlt1_q] <= sym_idx_i;
      jt_q[nlt1_q] <= jt_acc_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 0: state issue, one a cycle; the step index accumulates step**-1. The "less than 1"
  // states are N - L and above (all of them when L = N).
  // ---------------------------------------------------------------------------------------
  logic run_q;
  logic [FseAddrW-1:0] s0_q;
  logic [FseAddrW-1:0] j0_q;
  logic [FseAddrW:0] top_first_q;
  logic s0_last;

  assign s0_last = s0_q == size_mask;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (pass_i) begin
      run_q <= 1'b1;
    end else if (run_q && s0_last) begin
      run_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_i) begin
      s0_q <= '0;
      j0_q <= '0;
      top_first_q <= {1'b0, size_mask} + (FseAddrW + 1)'(1) - (FseAddrW + 1)'(nlt1_q);
    end else if (run_q) begin
      s0_q <= s0_q + FseAddrW'(1);
      j0_q <= (j0_q + step_inv) & size_mask;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: "less than 1" positions before step j (parallel compares, population count);
  // the symbol of a state above high
  // ---------------------------------------------------------------------------------------
  logic [TreeSize-1:0] jt_before;
  logic [RankW:0] skip_cnt;
  logic [RankW-1:0] top_rank;
  logic s1_v_q;
  logic s1_last_q;
  logic s1_top_q;
  logic [FseAddrW-1:0] s1_s_q;
  logic [FseAddrW-1:0] s1_j_q;
  logic [RankW:0] s1_skip_q;
  logic [FseSymW-1:0] s1_tsym_q;

  always_comb begin
    jt_before = '0;
    for (int unsigned k = 0; k < NumSyms; k++) begin
      jt_before[k] = (RankW'(k) < nlt1_q) && (jt_q[k] < j0_q);
    end
  end

  // Population count as a balanced adder tree
  always_comb begin
    logic [RankW:0] level[TreeLevels+1][TreeSize];
    for (int unsigned k = 0; k < TreeSize; k++) begin
      level[0][k] = {{RankW{1'b0}}, jt_before[k]};
    end
    for (int unsigned l = 1; l <= TreeLevels; l++) begin
      for (int unsigned k = 0; k < TreeSize; k++) begin
        if (k < (TreeSize >> l)) begin
          level[l][k] = level[l-1][2*k] + level[l-1][2*k+1];
        end else begin
          level[l][k] = '0;
        end
      end
    end
    skip_cnt = level[TreeLevels][0];
  end

  // The k-th "less than 1" symbol sits at state N - 1 - k
  assign top_rank = RankW'(size_mask - s0_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_v_q <= 1'b0;
    end else begin
      s1_v_q <= run_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_q) begin
      s1_last_q <= s0_last;
      s1_top_q  <= {1'b0, s0_q} >= top_first_q;
      s1_s_q    <= s0_q;
      s1_j_q    <= j0_q;
      s1_skip_q <= skip_cnt;
      s1_tsym_q <= lt1_sym_q[top_rank];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: allocation slot
  // ---------------------------------------------------------------------------------------
  logic s2_v_q;
  logic s2_last_q;
  logic s2_top_q;
  logic [FseAddrW-1:0] s2_s_q;
  logic [FseAddrW-1:0] s2_slot_q;
  logic [FseSymW-1:0] s2_tsym_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_v_q <= 1'b0;
    end else begin
      s2_v_q <= s1_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_v_q) begin
      s2_last_q <= s1_last_q;
      s2_top_q  <= s1_top_q;
      s2_s_q    <= s1_s_q;
      s2_slot_q <= s1_j_q - FseAddrW'(s1_skip_q);
      s2_tsym_q <= s1_tsym_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: the first present symbol whose running sum exceeds the slot (parallel compares,
  // priority encoder as a balanced tree)
  // ---------------------------------------------------------------------------------------
  logic [TreeSize-1:0] sym_hit;
  logic [FseSymW-1:0] sym_first;
  logic s3_v_q;
  logic s3_last_q;
  logic s3_top_q;
  logic [FseAddrW-1:0] s3_s_q;
  logic [FseSymW-1:0] s3_sym_q;

  always_comb begin
    sym_hit = '0;
    for (int unsigned n = 0; n < NumSyms; n++) begin
      sym_hit[n] = pres_q[n] && ({1'b0, s2_slot_q} < cum_q[n]);
    end
  end

  always_comb begin
    logic hv[TreeLevels+1][TreeSize];
    logic [FseSymW-1:0] hi[TreeLevels+1][TreeSize];
    for (int unsigned k = 0; k < TreeSize; k++) begin
      hv[0][k] = sym_hit[k];
      hi[0][k] = FseSymW'(k);
    end
    for (int unsigned l = 1; l <= TreeLevels; l++) begin
      for (int unsigned k = 0; k < TreeSize; k++) begin
        if (k < (TreeSize >> l)) begin
          hv[l][k] = hv[l-1][2*k] || hv[l-1][2*k+1];
          hi[l][k] = hv[l-1][2*k] ? hi[l-1][2*k] : hi[l-1][2*k+1];
        end else begin
          hv[l][k] = 1'b0;
          hi[l][k] = '0;
        end
      end
    end
    sym_first = hi[TreeLevels][0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_v_q <= 1'b0;
    end else begin
      s3_v_q <= s2_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_v_q) begin
      s3_last_q <= s2_last_q;
      s3_top_q  <= s2_top_q;
      s3_s_q    <= s2_s_q;
      s3_sym_q  <= s2_top_q ? s2_tsym_q : sym_first;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: next-state counter, read and incremented in state order
  // ---------------------------------------------------------------------------------------
  logic [CntW-1:0] ctr_rd;
  logic ctr_inc;
  logic s4_v_q;
  logic s4_last_q;
  logic [FseAddrW-1:0] s4_s_q;
  logic [FseSymW-1:0] s4_sym_q;
  logic [CntW-1:0] s4_x_q;

  assign ctr_rd  = s3_top_q ? CntW'(1) : ctr_q[s3_sym_q];
  assign ctr_inc = s3_v_q && !s3_top_q;

  always_ff @(posedge clk_i) begin
    if (pos_take) begin
      ctr_q[sym_idx_i] <= sym_cnt_i;
    end else if (ctr_inc) begin
      ctr_q[s3_sym_q] <= ctr_rd + CntW'(1);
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
      s4_last_q <= s3_last_q;
      s4_s_q    <= s3_s_q;
      s4_sym_q  <= s3_sym_q;
      s4_x_q    <= ctr_rd;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 5: nb_bits = log - floor(log2 x), base = (x << nb_bits) - N
  // ---------------------------------------------------------------------------------------
  logic [3:0] x_log;
  logic [FseNbW-1:0] x_nb;
  logic [FseAddrW-1:0] x_shift;
  logic out_v_q;
  logic out_last_q;
  logic [FseAddrW-1:0] out_addr_q;
  fse_entry_t out_entry_q;

  always_comb begin
    x_log = 4'd0;
    for (int unsigned b = 0; b < CntW; b++) begin
      if (s4_x_q[b]) x_log = 4'(b);
    end
    x_nb    = al_i - x_log;
    x_shift = FseAddrW'(s4_x_q << x_nb);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_v_q    <= 1'b0;
      out_last_q <= 1'b0;
    end else begin
      out_v_q    <= s4_v_q;
      out_last_q <= s4_v_q && s4_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_v_q) begin
      out_addr_q          <= s4_s_q;
      out_entry_q.sym     <= s4_sym_q;
      out_entry_q.nb_bits <= x_nb;
      out_entry_q.base    <= x_shift & size_mask;
    end
  end

  assign wr_valid_o = out_v_q;
  assign wr_addr_o  = out_addr_q;
  assign wr_entry_o = out_entry_q;
  assign done_o     = out_last_q;

endmodule

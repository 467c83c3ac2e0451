// amp_zstd_huf_tab: Huffman decoding table from a list of weights ("Zstandard Compression
//   Format", sections "Huffman Tree Description" and "Conversion from weights to Huffman
//   prefix codes").
// Function: takes the weights of symbols 0, 1, 2, ... and keeps them in a weight RAM (four a
//   word), the weight sum and the rank start of each weight; completes the last
//   symbol's weight to the next power of two (Max_Number_of_Bits from the sum), then writes
//   the 2**max_bits entries: a symbol of weight w fills 2**(w-1) consecutive entries
//   {sym, max_bits + 1 - w} from its weight's rank pointer (weights ascending from entry 0,
//   symbols in natural order within a weight). Errors: a weight over 11, more than 255
//   weights, no weight above 0, max_bits over 11, a rest that is not a power of two, no
//   weight of 1.
// Latency: one weight a cycle; three cycles to complete the weights, then one entry a cycle
//   after three cycles of RAM read: n + 2**max_bits + 7 + E cycles from start_i to done_o for
//   n weights given without gaps, E the RAM words whose four weights are all 0.
// Handshakes: start_i (one cycle, idle unit, or in the cycle of done_o or err_o) begins a list;
//   w_ready_o is high from the next cycle until w_last_i is taken. wr_valid_o writes one
//   entry; done_o (the cycle after the last entry) or err_o (one cycle, instead, after the
//   weights) ends the build. max_bits_o is valid from done_o to the next start_i.
module amp_zstd_huf_tab
  import amp_zstd_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Build request
    input  logic                        start_i,
    // Weights of symbols 0, 1, 2, ... (the last weight is implied)
    input  logic                        w_valid_i,
    output logic                        w_ready_o,
    input  logic       [HufWeightW-1:0] w_i,
    input  logic                        w_last_i,
    // Table entry writes
    output logic                        wr_valid_o,
    output logic       [  HufAddrW-1:0] wr_addr_o,
    output huf_entry_t                  wr_entry_o,
    // End of the build
    output logic                        done_o,
    output logic       [           3:0] max_bits_o,
    output logic                        err_o
);

  // Widths: weights given (up to 256, the count saturates there), the weight sum (255 weights
  // of 2**10 at most), table entries and rank pointers (up to 2**11).
  localparam int unsigned CountW = 9;
  localparam int unsigned SumW = 19;
  localparam int unsigned PtrW = HufAddrW + 1;
  // Weight RAM geometry: four weights (lanes) a word, 64 words
  localparam int unsigned Lanes = 4;
  localparam int unsigned WordW = Lanes * HufWeightW;
  localparam int unsigned RamWords = HufMaxSyms / Lanes;
  localparam int unsigned WordAddrW = $clog2(RamWords);
  localparam logic [CountW-1:0] CountCap = CountW'(HufMaxSyms);
  localparam logic [CountW-1:0] CountMax = CountW'(HufMaxSyms - 1);

  typedef enum logic [2:0] {
    HtIdle,
    HtIn,
    HtLog,
    HtRest,
    HtCheck,
    HtFill
  } ht_state_e;

  ht_state_e st_q, st_d;
  logic [CountW-1:0] cnt_q;
  logic [SumW-1:0] sum_q;
  logic [PtrW-1:0] rank_q[1:HufMaxWeight];
  logic one_q;
  logic bad_q;
  logic [4:0] mb_q;
  logic [HufWeightW-1:0] last_w_q;
  logic rest_bad_q;
  logic done_q;
  logic err_q;

  logic can_start;
  logic take;
  logic w_ok;
  logic [PtrW-1:0] w_span;
  logic fill_end;

  // ---------------------------------------------------------------------------------------
  // Weight input
  // ---------------------------------------------------------------------------------------
  assign can_start = st_q == HtIdle;
  assign w_ready_o = st_q == HtIn;
  assign take      = w_valid_i && w_ready_o;
  assign w_ok      = w_i != '0 && w_i <= HufWeightW'(HufMaxWeight);
  assign w_span    = PtrW'(1) << (w_i - HufWeightW'(1));

  always_ff @(posedge clk_i) begin
    if (start_i && can_start) begin
      cnt_q <= '0;
      sum_q <= '0;
      one_q <= 1'b0;
      bad_q <= 1'b0;
    end else if (take) begin
      if (cnt_q != CountCap) cnt_q <= cnt_q + CountW'(1);
      if (w_ok) sum_q <= sum_q + SumW'(w_span);
      if (w_i == HufWeightW'(1)) one_q <= 1'b1;
      if ((w_i != '0 && !w_ok) || cnt_q >= CountMax) bad_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion: max_bits from the sum; the rest and the implied weight; checks
  // ---------------------------------------------------------------------------------------
  logic [4:0] sum_len;
  logic [PtrW-1:0] rest;
  logic [HufWeightW-1:0] rest_len;

  always_comb begin
    sum_len = '0;
    for (int unsigned b = 0; b < SumW; b++) begin
      if (sum_q[b]) sum_len = 5'(b + 1);
    end
    rest = (PtrW'(1) << mb_q) - sum_q[PtrW-1:0];
    rest_len = '0;
    for (int unsigned b = 0; b < PtrW; b++) begin
      if (rest[b]) rest_len = HufWeightW'(b + 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q == HtLog) mb_q <= sum_len;
  end

  always_ff @(posedge clk_i) begin
    if (st_q == HtRest) begin
      last_w_q   <= rest_len;
      rest_bad_q <= (rest & (rest - PtrW'(1))) != '0;
    end
  end

  logic build_bad;

  assign build_bad = bad_q || sum_q == '0 || mb_q > 5'(HufMaxBits) || rest_bad_q ||
                     !(one_q || last_w_q == HufWeightW'(1));

  // ---------------------------------------------------------------------------------------
  // Rank pointers: the first entry of each weight; a weight w adds 2**(w-1) to the pointers
  // of every weight above it (input and implied weight), the fill moves its own pointer
  // ---------------------------------------------------------------------------------------
  logic rank_add;
  logic [HufWeightW-1:0] rank_w;
  logic [PtrW-1:0] rank_span;
  logic fill_load;
  logic [HufWeightW-1:0] fill_w;
  logic [PtrW-1:0] fill_span;

  always_comb begin
    rank_add  = 1'b0;
    rank_w    = w_i;
    rank_span = w_span;
    if (take && w_ok) begin
      rank_add = 1'b1;
    end else if (st_q == HtCheck) begin
      rank_add  = 1'b1;
      rank_w    = last_w_q;
      rank_span = PtrW'(1) << (last_w_q - HufWeightW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 1; w <= HufMaxWeight; w++) begin
      if (start_i && can_start) begin
        rank_q[w] <= '0;
      end else if (rank_add && HufWeightW'(w) > rank_w) begin
        rank_q[w] <= rank_q[w] + rank_span;
      end else if (fill_load && HufWeightW'(w) == fill_w) begin
        rank_q[w] <= rank_q[w] + fill_span;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Weight RAM: four weights a word, symbol 4 * word + lane in lane order; a staging register
  // collects a word, written when its fourth weight is taken; the implied last weight goes
  // into the staging word in HtCheck, which is written then. The fill reads the words with
  // one word of read-ahead.
  // ---------------------------------------------------------------------------------------
  logic [WordW-1:0] stg_q;
  logic [WordW-1:0] stg_nx;
  logic [1:0] lane_in;
  logic ram_we;
  logic [WordAddrW-1:0] ram_waddr;
  logic ram_re;
  logic [WordAddrW:0] rp_q;
  logic [WordAddrW-1:0] last_word;
  logic [WordW-1:0] ram_rdata;
  logic ram_v_q;

  assign lane_in   = cnt_q[1:0];
  assign last_word = cnt_q[WordAddrW+1:2];

  // The word being collected with the weight of this cycle in its lane (a weight over 11 is
  // kept as 0: the build ends with err_o)
  always_comb begin
    logic [HufWeightW-1:0] w_in;
    w_in = (st_q == HtCheck) ? last_w_q : (w_ok ? w_i : '0);
    stg_nx = (lane_in == 2'd0) ? '0 : stg_q;
    stg_nx[HufWeightW*lane_in+:HufWeightW] = w_in;
  end

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = last_word;
    if (take && lane_in == 2'd3 && cnt_q < CountCap) begin
      ram_we = 1'b1;
    end else if (st_q == HtCheck && !build_bad) begin
      ram_we = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) stg_q <= stg_nx;
  end

  amp_ram_2p #(
      .Words(RamWords),
      .DataW(WordW)
  ) u_weights (
      .clk_i    (clk_i),
      .rd_en_i  (ram_re),
      .rd_addr_i(rp_q[WordAddrW-1:0]),
      .rd_data_o(ram_rdata),
      .wr_en_i  (ram_we),
      .wr_addr_i(ram_waddr),
      .wr_data_i(stg_nx)
  );

  // The last word of the fill, registered in HtCheck
  logic [WordAddrW-1:0] fill_last_q;

  always_ff @(posedge clk_i) begin
    if (st_q == HtCheck) fill_last_q <= last_word;
  end

  // ---------------------------------------------------------------------------------------
  // Fill: the word register holds the word being read out and the lanes of weight above 0
  // not yet taken; the current symbol writes one entry a cycle and, when it has one left,
  // the lowest pending lane is loaded. A word with no lane left is replaced by the RAM's
  // output register.
  // ---------------------------------------------------------------------------------------
  logic [WordW-1:0] wd_q;
  logic [Lanes-1:0] wd_pend_q;
  logic [WordAddrW-1:0] wd_idx_q;
  logic cur_v_q;
  logic [7:0] cur_sym_q;
  logic [3:0] cur_nb_q;
  logic [PtrW-1:0] cur_addr_q;
  logic [PtrW-1:0] cur_left_q;
  logic cur_free;
  logic [1:0] lane_sel;
  logic [Lanes-1:0] pend_left;
  logic word_swap;
  logic ram_more;
  logic [Lanes-1:0] rd_pend;

  always_comb begin
    lane_sel = 2'd0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (wd_pend_q[l]) lane_sel = 2'(l);
    end
    for (int l = 0; l < Lanes; l++) begin
      rd_pend[l] = ram_rdata[HufWeightW*l+:HufWeightW] != '0;
    end
  end

  assign cur_free  = !cur_v_q || cur_left_q == PtrW'(1);
  assign fill_load = st_q == HtFill && cur_free && wd_pend_q != '0;
  assign fill_w    = wd_q[HufWeightW*lane_sel+:HufWeightW];
  assign fill_span = PtrW'(1) << (fill_w - HufWeightW'(1));
  assign pend_left = fill_load ? wd_pend_q & ~(Lanes'(1) << lane_sel) : wd_pend_q;
  assign word_swap = st_q == HtFill && pend_left == '0 && ram_v_q;
  assign ram_more  = rp_q <= {1'b0, fill_last_q};
  assign ram_re    = st_q == HtFill && ram_more && (!ram_v_q || word_swap);
  assign fill_end  = st_q == HtFill && cur_free && wd_pend_q == '0 && !ram_v_q && !ram_more;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_v_q   <= 1'b0;
      cur_v_q   <= 1'b0;
      wd_pend_q <= '0;
    end else if (st_q != HtFill) begin
      ram_v_q   <= 1'b0;
      cur_v_q   <= 1'b0;
      wd_pend_q <= '0;
    end else begin
      if (ram_re) ram_v_q <= 1'b1;
      else if (word_swap) ram_v_q <= 1'b0;
      if (fill_load) cur_v_q <= 1'b1;
      else if (cur_free) cur_v_q <= 1'b0;
      wd_pend_q <= word_swap ? rd_pend : pend_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q != HtFill) begin
      rp_q <= '0;
    end else if (ram_re) begin
      rp_q <= rp_q + (WordAddrW + 1)'(1);
    end
  end

  // Word index of the word register: the first swap brings word 0
  always_ff @(posedge clk_i) begin
    if (st_q != HtFill) begin
      wd_idx_q <= '1;
    end else if (word_swap) begin
      wd_idx_q <= wd_idx_q + WordAddrW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_swap) wd_q <= ram_rdata;
  end

  always_ff @(posedge clk_i) begin
    if (fill_load) begin
      cur_sym_q  <= {wd_idx_q, lane_sel};
      cur_nb_q   <= 4'(mb_q + 5'd1 - 5'(fill_w));
      cur_addr_q <= rank_q[fill_w];
      cur_left_q <= fill_span;
    end else if (cur_v_q) begin
      cur_addr_q <= cur_addr_q + PtrW'(1);
      cur_left_q <= cur_left_q - PtrW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    unique case (st_q)
      // Waiting for start_i
      HtIdle:  ;
      // Weights, one a cycle
      HtIn: begin
        if (take && w_last_i) st_d = HtLog;
      end
      // max_bits from the weight sum
      HtLog:   st_d = HtRest;
      // The rest and the implied weight
      HtRest:  st_d = HtCheck;
      // Checks; the implied weight into the weight RAM and the rank pointers
      HtCheck: st_d = build_bad ? HtIdle : HtFill;
      // Entries
      HtFill: begin
        if (fill_end) st_d = HtIdle;
      end
      default: st_d = HtIdle;
    endcase
    if (start_i && can_start) st_d = HtIn;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q   <= HtIdle;
      done_q <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      st_q   <= st_d;
      done_q <= fill_end;
      err_q  <= st_q == HtCheck && build_bad;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign wr_valid_o         = cur_v_q;
  assign wr_addr_o          = cur_addr_q[HufAddrW-1:0];
  assign wr_entry_o.sym     = cur_sym_q;
  assign wr_entry_o.nb_bits = cur_nb_q;
  assign done_o             = done_q;
  assign max_bits_o         = mb_q[3:0];
  assign err_o              = err_q;

endmodule

// amp_zstd_huf_tab: Huffman decoding table from a list of weights ("Zstandard Compression
//   Format", sections "Huffman Tree Description" and "Conversion from weights to Huffman
//   prefix codes").
// Function: takes the weights of symbols 0, 1, 2, ... and keeps the symbols of weight above 0
//   in a list RAM, the weight sum and the rank start of each weight; completes the last
//   symbol's weight to the next power of two (Max_Number_of_Bits from the sum), then writes
//   the 2**max_bits entries: a symbol of weight w fills 2**(w-1) consecutive entries
//   {sym, max_bits + 1 - w} from its weight's rank pointer (weights ascending from entry 0,
//   symbols in natural order within a weight). Errors: a weight over 11, more than 255
//   weights, no weight above 0, max_bits over 11, a rest that is not a power of two, no
//   weight of 1.
// Latency: one weight a cycle; three cycles to complete the weights, then one entry a cycle
//   after two cycles of list read: n + 2**max_bits + 6 cycles from start_i to done_o for n
//   weights given without gaps.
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
  // of 2**10 at most), table entries and rank pointers (up to 2**11), list entries.
  localparam int unsigned CountW = 9;
  localparam int unsigned SumW = 19;
  localparam int unsigned PtrW = HufAddrW + 1;
  localparam int unsigned ListWords = HufMaxSyms;
  localparam int unsigned ListAddrW = 8;
  localparam int unsigned ListW = 8 + HufWeightW;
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
  // List RAM: (symbol, weight) of the symbols of weight above 0, in symbol order; the implied
  // last symbol is written in HtCheck. The fill reads it with one entry of read-ahead.
  // ---------------------------------------------------------------------------------------
  logic [CountW-1:0] len_q;
  logic list_we;
  logic [ListAddrW-1:0] list_waddr;
  logic [ListW-1:0] list_wdata;
  logic list_re;
  logic [CountW-1:0] rp_q;
  logic [ListW-1:0] list_rdata;
  logic ram_v_q;

  always_comb begin
    list_we    = 1'b0;
    list_waddr = len_q[ListAddrW-1:0];
    list_wdata = {cnt_q[7:0], w_i};
    if (take && w_ok && cnt_q != CountCap) begin
      list_we = 1'b1;
    end else if (st_q == HtCheck && !build_bad) begin
      list_we    = 1'b1;
      list_wdata = {cnt_q[7:0], last_w_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && can_start) begin
      len_q <= '0;
    end else if (list_we) begin
      len_q <= len_q + CountW'(1);
    end
  end

  amp_ram_2p #(
      .Words(ListWords),
      .DataW(ListW)
  ) u_list (
      .clk_i    (clk_i),
      .rd_en_i  (list_re),
      .rd_addr_i(rp_q[ListAddrW-1:0]),
      .rd_data_o(list_rdata),
      .wr_en_i  (list_we),
      .wr_addr_i(list_waddr),
      .wr_data_i(list_wdata)
  );

  // ---------------------------------------------------------------------------------------
  // Fill: the current symbol writes one entry a cycle; when it has one left, the next list
  // entry (in the RAM's output register) is loaded
  // ---------------------------------------------------------------------------------------
  logic cur_v_q;
  logic [7:0] cur_sym_q;
  logic [3:0] cur_nb_q;
  logic [PtrW-1:0] cur_addr_q;
  logic [PtrW-1:0] cur_left_q;
  logic cur_free;
  logic list_more;

  assign cur_free  = !cur_v_q || cur_left_q == PtrW'(1);
  assign list_more = rp_q != len_q;
  assign fill_w    = list_rdata[HufWeightW-1:0];
  assign fill_span = PtrW'(1) << (fill_w - HufWeightW'(1));
  assign fill_load = st_q == HtFill && cur_free && ram_v_q;
  assign list_re   = st_q == HtFill && list_more && (!ram_v_q || fill_load);
  assign fill_end  = st_q == HtFill && cur_free && !ram_v_q && !list_more;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_v_q <= 1'b0;
      cur_v_q <= 1'b0;
    end else if (st_q != HtFill) begin
      ram_v_q <= 1'b0;
      cur_v_q <= 1'b0;
    end else begin
      if (list_re) ram_v_q <= 1'b1;
      else if (fill_load) ram_v_q <= 1'b0;
      if (fill_load) cur_v_q <= 1'b1;
      else if (cur_free) cur_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q != HtFill) begin
      rp_q <= '0;
    end else if (list_re) begin
      rp_q <= rp_q + CountW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_load) begin
      cur_sym_q  <= list_rdata[ListW-1:HufWeightW];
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
      // Checks; the implied weight into the list and the rank pointers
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

// amp_huff_rle: code table and run-length coding of the code lengths of one request (stage S4).
// Function: a scanner walks the length buffer in bin order, one group of K bins a word, one
//   taken symbol a cycle (the lowest non-zero length left in the word; an empty word costs one
//   cycle). Each taken symbol gets the canonical code next_code[len] of its code
//   (literal/length for bins below 286, distance above), bit-reversed; a word of K entries
//   goes to the code RAM when the scanner leaves it. The scanner also cuts the concatenated
//   length sequence len_lit[0 .. nlit-1], len_dist[0 .. ndist-1] into runs (zeros before the
//   run, value, repeat count) and queues them; the emitter makes the run-length symbols of
//   each run, one a cycle: 18 while at least 11 zeros remain (up to 138), one 17 if at least
//   3 remain, plain zeros; the value; 16 while at least 3 copies remain (up to 6), plain
//   copies. Symbols go to the run-length RAM with their extra bits; fcl and the extra-bit sum
//   are counted.
// Latency: about max(taken symbols + empty words, run-length symbols) + 4 cycles.
// Handshakes: start_i (with the request's fields held) while idle; done_o pulses at the end,
//   when fcl_o, rle_count_o and rle_extra_bits_o hold the result. len_rd_* is a
//   combinational read; code_* and rle_* are write strobes.
module amp_huff_rle
  import amp_huff_pkg::*;
#(
    parameter int unsigned K = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Request: sequence lengths and the first codes of each length of both codes
    input  logic                                                          start_i,
    input  logic [                   BinW-1:0]                            nlit_i,
    input  logic [                        1:0][      MaxLen:1][CodeW-1:0] next_code_i,
    // Length buffer, one word of K lengths
    output logic [$clog2((NumBins+K-1)/K)-1:0]                            len_rd_word_o,
    input  logic [                      K-1:0][      LenW-1:0]            len_rd_data_i,
    // Code RAM write: one word of K entries (code_rev, len) a group
    output logic                                                          code_we_o,
    output logic [$clog2((NumBins+K-1)/K)-1:0]                            code_addr_o,
    output logic [                      K-1:0][CodeW+LenW-1:0]            code_data_o,
    // Run-length RAM write: a word of RleWordSyms symbols with their extra-bit values
    output logic                                                          rle_we_o,
    output logic [               RleWordW-1:0]                            rle_word_o,
    output logic [            RleWordSyms-1:0][ RleEntryW-1:0]            rle_data_o,
    // Result
    output logic                                                          done_o,
    output logic [                 ClSyms-1:0][   ClFreqW-1:0]            fcl_o,
    output logic [                RleIdxW-1:0]                            rle_count_o,
    output logic [                  CostW-1:0]                            rle_extra_bits_o,
    output logic                                                          busy_o
);

  localparam int unsigned NumWords = (NumBins + K - 1) / K;
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned SlotW = $clog2(K);
  localparam int unsigned RunW = BinW + LenW + BinW;  // zeros before, value, count

  if (K < 2 || (K & (K - 1)) != 0) begin : gen_check_k
    $fatal(1, "amp_huff_rle: K must be a power of two, at least 2");
  end

  typedef struct packed {
    logic [BinW-1:0] zeros;
    logic [LenW-1:0] value;
    logic [BinW-1:0] count;
  } run_t;

  // ---------------------------------------------------------------------------------------
  // Scanner
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ScIdle,  // no request
    ScLoad,  // first word loaded
    ScScan,  // one taken symbol (or one empty word) a cycle
    ScLast   // last run queued
  } scan_e;

  scan_e scan_q;
  scan_e scan_d;
  logic [WordW-1:0] word_q;
  logic [K-1:0] mask_q;
  logic [K-1:0][LenW-1:0] lens_q;
  logic [K-1:0][CodeW+LenW-1:0] entries_q;
  logic [1:0][MaxLen:1][CodeW-1:0] nc_q;
  logic [BinW-1:0] nlit_q;
  logic [BinW-1:0] seq_next_q;  // sequence index after the last symbol
  logic run_active_q;
  run_t run_q;
  logic [SlotW-1:0] slot;
  logic [K-1:0] slot_bit;
  logic [BinW-1:0] bin;
  logic is_dist;
  logic [LenW-1:0] value;
  logic [CodeW-1:0] code;
  logic [BinW-1:0] seq;
  logic [BinW-1:0] gap;
  logic run_extend;
  logic need_push;
  logic sym_take;
  logic word_end;
  logic last_word;
  logic [K-1:0] load_mask;
  logic run_push;
  run_t run_push_data;
  logic run_fifo_ready;
  logic run_pop_valid;
  logic run_pop;
  logic [2:0] run_fifo_level;  // not used: the push waits for ready
  logic unused_run_fifo_level;
  run_t run_pop_data;

  // Lowest taken slot of the word (K-input priority encoder).
  always_comb begin
    slot = '0;
    for (int i = int'(K) - 1; i >= 0; i--) begin
      if (mask_q[i]) slot = SlotW'(i);
    end
    slot_bit = K'(1) << slot;
  end

  // Non-zero lengths of a word; bins past the last are never taken.
  always_comb begin
    for (int unsigned i = 0; i < K; i++) begin
      load_mask[i] = (len_rd_data_i[i] != '0);
    end
  end

  always_comb begin
    bin           = BinW'({word_q, slot});
    is_dist       = (bin >= BinW'(LitBins));
    value         = lens_q[slot];
    code          = nc_q[is_dist][value];
    seq           = is_dist ? nlit_q + (bin - BinW'(LitBins)) : bin;
    gap           = seq - seq_next_q;
    run_extend    = run_active_q && (gap == '0) && (value == run_q.value);
    need_push     = run_active_q && !run_extend;
    // A symbol is taken when its run, if it ends one, can be queued.
    sym_take      = (scan_q == ScScan) && (mask_q != '0) && (!need_push || run_fifo_ready);
    word_end      = (scan_q == ScScan) && ((mask_q == '0) || (sym_take && (mask_q == slot_bit)));
    last_word     = (word_q == WordW'(NumWords - 1));
    // The next word is read while the scanner works on this one (ScLoad reads word 0).
    len_rd_word_o = (scan_q == ScScan) ? word_q + 1'b1 : word_q;
  end

  always_comb begin
    run_push      = 1'b0;
    run_push_data = run_q;
    if (sym_take && need_push) run_push = 1'b1;
    if (scan_q == ScLast && run_active_q) run_push = 1'b1;
  end

  always_comb begin
    scan_d = scan_q;
    unique case (scan_q)
      ScIdle:  if (start_i) scan_d = ScLoad;
      ScLoad:  scan_d = ScScan;
      ScScan:  if (word_end && last_word) scan_d = ScLast;
      ScLast:  if (!run_active_q || run_fifo_ready) scan_d = ScIdle;
      default: scan_d = ScIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_q       <= ScIdle;
      run_active_q <= 1'b0;
    end else begin
      scan_q <= scan_d;
      if (start_i && scan_q == ScIdle) run_active_q <= 1'b0;
      else if (sym_take) run_active_q <= 1'b1;
      else if (scan_q == ScLast && run_fifo_ready) run_active_q <= 1'b0;
    end
  end

  // Word registers: the word index, its lengths, the slots left and the code entries built.
  always_ff @(posedge clk_i) begin
    if (scan_q == ScIdle && start_i) begin
      word_q     <= '0;
      nc_q       <= next_code_i;
      nlit_q     <= nlit_i;
      seq_next_q <= '0;
    end else if (scan_q == ScLoad) begin
      lens_q    <= len_rd_data_i;
      mask_q    <= load_mask;
      entries_q <= '0;
    end else if (scan_q == ScScan) begin
      if (word_end) begin
        word_q    <= word_q + 1'b1;
        lens_q    <= len_rd_data_i;
        mask_q    <= last_word ? '0 : load_mask;
        entries_q <= '0;
      end else if (sym_take) begin
        mask_q          <= mask_q & ~slot_bit;
        entries_q[slot] <= {code_reverse(code, value), value};
      end
      if (sym_take) begin
        nc_q[is_dist][value] <= code + 1'b1;
        seq_next_q           <= seq + 1'b1;
      end
    end
  end

  // The current run: extended, or replaced by the symbol's new run.
  always_ff @(posedge clk_i) begin
    if (sym_take) begin
      if (run_extend) begin
        run_q.count <= run_q.count + 1'b1;
      end else begin
        run_q.zeros <= gap;
        run_q.value <= value;
        run_q.count <= BinW'(1);
      end
    end
  end

  // The word's last entry is written with the word (the entry register is not yet updated).
  always_comb begin
    code_we_o   = word_end;
    code_addr_o = word_q;
    code_data_o = entries_q;
    if (sym_take) code_data_o[slot] = {code_reverse(code, value), value};
  end

  amp_fifo_sync #(
      .Width(RunW),
      .Depth(4)
  ) u_run_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(run_push),
      .wr_ready_o(run_fifo_ready),
      .wr_data_i (run_push_data),
      .rd_valid_o(run_pop_valid),
      .rd_ready_i(run_pop),
      .rd_data_o (run_pop_data),
      .level_o   (run_fifo_level)
  );

  // ---------------------------------------------------------------------------------------
  // Emitter: one run-length symbol a cycle
  // ---------------------------------------------------------------------------------------
  logic [       BinW-1:0]                em_zeros_q;
  logic                                  em_value_q;  // value still to send
  logic [       LenW-1:0]                em_v_q;
  logic [       BinW-1:0]                em_rem_q;  // copies left after the value
  logic                                  em_busy;
  logic                                  em_emit;
  logic [     ClSymW-1:0]                em_sym;
  logic [  RleExtraW-1:0]                em_extra;
  logic [            2:0]                em_extra_n;
  logic [       BinW-1:0]                em_zeros_d;
  logic                                  em_value_d;
  logic [       BinW-1:0]                em_rem_d;
  logic                                  em_last;
  logic [    RleIdxW-1:0]                rle_idx_q;
  logic [     ClSyms-1:0][  ClFreqW-1:0] fcl_q;
  logic [      CostW-1:0]                extra_sum_q;
  logic                                  done_q;
  logic                                  busy_q;
  logic [RleWordSyms-1:0][RleEntryW-1:0] rle_word_q;
  logic                                  done_cond;
  localparam int unsigned RleSlotW = $clog2(RleWordSyms);

  assign unused_run_fifo_level = ^run_fifo_level;

  always_comb begin
    em_busy    = (em_zeros_q != '0) || em_value_q || (em_rem_q != '0);
    em_emit    = em_busy;
    em_sym     = '0;
    em_extra   = '0;
    em_extra_n = '0;
    em_zeros_d = em_zeros_q;
    em_value_d = em_value_q;
    em_rem_d   = em_rem_q;
    if (em_zeros_q != '0) begin
      if (em_zeros_q >= BinW'(11)) begin
        em_sym     = ClSymW'(18);
        em_extra_n = 3'd7;
        if (em_zeros_q >= BinW'(138)) begin
          em_extra   = RleExtraW'(138 - 11);
          em_zeros_d = em_zeros_q - BinW'(138);
        end else begin
          em_extra   = RleExtraW'(em_zeros_q - BinW'(11));
          em_zeros_d = '0;
        end
      end else if (em_zeros_q >= BinW'(3)) begin
        em_sym     = ClSymW'(17);
        em_extra_n = 3'd3;
        em_extra   = RleExtraW'(em_zeros_q - BinW'(3));
        em_zeros_d = '0;
      end else begin
        em_sym     = ClSymW'(0);
        em_zeros_d = em_zeros_q - 1'b1;
      end
    end else if (em_value_q) begin
      em_sym     = ClSymW'(em_v_q);
      em_value_d = 1'b0;
    end else if (em_rem_q != '0) begin
      if (em_rem_q >= BinW'(3)) begin
        em_sym     = ClSymW'(16);
        em_extra_n = 3'd2;
        if (em_rem_q >= BinW'(6)) begin
          em_extra = RleExtraW'(6 - 3);
          em_rem_d = em_rem_q - BinW'(6);
        end else begin
          em_extra = RleExtraW'(em_rem_q - BinW'(3));
          em_rem_d = '0;
        end
      end else begin
        em_sym   = ClSymW'(em_v_q);
        em_rem_d = em_rem_q - 1'b1;
      end
    end
    em_last = (em_zeros_d == '0) && !em_value_d && (em_rem_d == '0);
    run_pop = run_pop_valid && (!em_busy || em_last);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      em_zeros_q <= '0;
      em_value_q <= 1'b0;
      em_rem_q   <= '0;
    end else if (run_pop) begin
      em_zeros_q <= run_pop_data.zeros;
      em_value_q <= 1'b1;
      em_rem_q   <= run_pop_data.count - 1'b1;
    end else begin
      em_zeros_q <= em_zeros_d;
      em_value_q <= em_value_d;
      em_rem_q   <= em_rem_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_pop) em_v_q <= run_pop_data.value;
  end

  // Counts of the request's run-length symbols.
  always_ff @(posedge clk_i) begin
    if (scan_q == ScIdle && start_i) begin
      rle_idx_q   <= '0;
      fcl_q       <= '0;
      extra_sum_q <= '0;
    end else if (em_emit) begin
      rle_idx_q     <= rle_idx_q + 1'b1;
      fcl_q[em_sym] <= fcl_q[em_sym] + 1'b1;
      extra_sum_q   <= extra_sum_q + CostW'(em_extra_n);
    end
  end

  // Done once the last run is queued and every run has been sent.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) done_q <= 1'b0;
    else done_q <= done_cond;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (scan_q == ScIdle && start_i) busy_q <= 1'b1;
    else if (done_q) busy_q <= 1'b0;
  end

  // Run-length words: symbols collect in a word register; a full word, or the last partial
  // word when the request ends, is written with the symbol that completes it.

  assign done_cond = (scan_q == ScIdle) && !run_pop_valid && !em_busy && busy_q && !done_q;

  always_ff @(posedge clk_i) begin
    if (em_emit) rle_word_q[rle_idx_q[RleSlotW-1:0]] <= {em_sym, em_extra};
  end

  always_comb begin
    rle_data_o = rle_word_q;
    if (em_emit) rle_data_o[rle_idx_q[RleSlotW-1:0]] = {em_sym, em_extra};
    rle_word_o = RleWordW'(rle_idx_q >> RleSlotW);
    rle_we_o   = (em_emit && (rle_idx_q[RleSlotW-1:0] == RleSlotW'(RleWordSyms - 1))) ||
                 (done_cond && (rle_idx_q[RleSlotW-1:0] != '0));
  end
  assign done_o           = done_q;
  assign fcl_o            = fcl_q;
  assign rle_count_o      = rle_idx_q;
  assign rle_extra_bits_o = extra_sum_q;
  assign busy_o           = busy_q;

endmodule

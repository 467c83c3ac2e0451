// amp_zstd_ncount: parser of an FSE table description ("Zstandard Compression Format", section
//   "FSE Table Description"): the accuracy log, the variable-length probabilities with the
//   "less than 1" (-1) value, the 2-bit repeat flags of zero probabilities, the byte count.
// Function: reads the forward description from win_i (bit 0 the next bit) and gives each
//   symbol's probability to the symbol store (sym_valid_o): a positive count, or lt1 for -1;
//   zero probabilities are not given. Errors: accuracy log over max_log_i, a probability for a
//   symbol over max_sym_i, a field past the block's end (win_avail_i bits short).
// Latency: one field a cycle while win_valid_i: the log, one probability, or up to four
//   repeat flags. sym_valid_o is registered (the cycle after its field); done_o comes with the
//   last sym_valid_o, err_o the cycle after the failing field.
// Handshakes: start_i (one cycle, idle unit) begins a description; max_log_i and max_sym_i are
//   taken with it (registered: adv_o does not depend on them in the cycle of a start). adv_o
//   (a function of win_i, win_valid_i, win_avail_i and registers in the same cycle) tells the
//   feeder how many bits to drop; it is 0 unless win_valid_i. al_valid_o pulses once the
//   accuracy log al_o is known (held until the next start_i); desc_bytes_o is valid from
//   done_o on.
module amp_zstd_ncount (
    // Clock and synchronous active-low reset
    input  logic        clk_i,
    input  logic        rst_ni,
    // Description request and the kind's limits
    input  logic        start_i,
    input  logic [ 3:0] max_log_i,
    input  logic [ 5:0] max_sym_i,
    // Description bit window
    input  logic [31:0] win_i,
    input  logic        win_valid_i,
    input  logic [ 5:0] win_avail_i,
    output logic [ 5:0] adv_o,
    // Accuracy log
    output logic        al_valid_o,
    output logic [ 3:0] al_o,
    // Symbols to the symbol store
    output logic        sym_valid_o,
    output logic [ 5:0] sym_idx_o,
    output logic        sym_lt1_o,
    output logic [ 9:0] sym_cnt_o,
    // End of the description
    output logic        done_o,
    output logic [ 7:0] desc_bytes_o,
    output logic        err_o
);

  // Widths: points left (0 to 512), points left plus two, value field length (up to 10 bits),
  // symbol index with room for one repeat-flag cycle past the largest alphabet, bits taken.
  localparam int unsigned RemW = 10;
  localparam int unsigned SumW = 11;
  localparam int unsigned FieldW = 10;
  localparam int unsigned IdxW = 7;
  localparam int unsigned BitsW = 11;
  localparam logic [3:0] LogBias = 4'd5;
  localparam logic [5:0] LogFieldBits = 6'd4;
  localparam int unsigned FlagsPerCycle = 4;

  typedef enum logic [1:0] {
    NcIdle,
    NcLog,
    NcVal,
    NcRep
  } nc_state_e;

  nc_state_e st_q, st_d;
  logic [RemW-1:0] rem_q, rem_d;
  logic [SumW-1:0] rp2_q, rp2_d;
  logic [3:0] nb_q, nb_d;
  logic [IdxW-1:0] idx_q, idx_d;
  logic [BitsW-1:0] bits_q, bits_d;
  logic [3:0] al_q;
  // The kind's limits, from start_i: the requester's kind comes late in its cycle (from the
  // walks' decisions on the forward window) and is kept out of adv_o
  logic [3:0] max_log_q;
  logic [5:0] max_sym_q;
  logic al_valid_q;
  logic sym_valid_q;
  logic [5:0] sym_idx_q;
  logic sym_lt1_q;
  logic [9:0] sym_cnt_q;
  logic done_q;
  logic err_q;

  logic rem_en;
  logic idx_en;
  logic sym_take;
  logic sym_lt1_d;
  logic [9:0] sym_cnt_d;
  logic done_d;
  logic err_d;
  logic al_take;
  logic [5:0] adv;

  // ---------------------------------------------------------------------------------------
  // Accuracy log field
  // ---------------------------------------------------------------------------------------
  logic [4:0] log_full;
  logic [3:0] log_val;
  logic log_over;

  always_comb begin
    log_full = {1'b0, win_i[3:0]} + {1'b0, LogBias};
    log_val  = log_full[3:0];
    log_over = log_full > {1'b0, max_log_q};
  end

  // ---------------------------------------------------------------------------------------
  // Probability field: with nb = bit length of (rem + 1), s the low nb-1 bits, the short form
  // (nb-1 bits) holds when s + rem + 2 < 2**nb; else nb bits, with the top bit adding
  // 2**(nb-1) - low. All inputs of the compare are registers or window bits.
  // ---------------------------------------------------------------------------------------
  logic [FieldW-1:0] lo_mask;
  logic [SumW-1:0] hi_mask;
  logic [FieldW-1:0] fld_win;
  logic [FieldW-1:0] fld_s;
  logic [SumW-1:0] fld_sum;
  logic fld_short;
  logic fld_top;
  logic fld_long_top;
  logic [SumW-1:0] fld_half;
  logic [SumW-1:0] fld_val;
  logic fld_lt1;
  logic fld_zero;
  logic [5:0] fld_bits;
  logic [RemW-1:0] rem_sub;
  logic [RemW-1:0] rem_inv;
  logic [RemW-1:0] rem_dec;
  logic [RemW-1:0] rem_nx;
  logic [SumW-1:0] rem_nx_p1;

  always_comb begin
    lo_mask = FieldW'((11'd1 << (nb_q - 4'd1)) - 11'd1);
    hi_mask = ~SumW'((12'd1 << nb_q) - 12'd1);
    fld_win = win_i[FieldW-1:0];
    fld_s = fld_win & lo_mask;
    fld_sum = {1'b0, fld_s} + rp2_q;
    fld_short = (fld_sum & hi_mask) == '0;
    fld_top = fld_win[nb_q-4'd1];
    fld_long_top = !fld_short && fld_top;
    fld_half = SumW'(11'd1 << (nb_q - 4'd1));
    fld_val = fld_long_top ? fld_sum - fld_half : {1'b0, fld_s};
    fld_lt1 = !fld_long_top && (fld_s == '0);
    fld_zero = !fld_long_top && (fld_s == FieldW'(1));
    fld_bits = fld_short ? {2'b00, nb_q} - 6'd1 : {2'b00, nb_q};
  end

  // Points left after the field: rem + 1 - s (rp2 + ~s), 2**(nb-1) - 1 - s for the top form,
  // rem - 1 for -1; the next field length from rem + 1.
  always_comb begin
    rem_sub = RemW'(rp2_q + ~{1'b0, fld_s});
    rem_inv = ~fld_s & lo_mask;
    rem_dec = rem_q - RemW'(1);
    if (fld_long_top) begin
      rem_nx = rem_inv;
    end else if (fld_lt1) begin
      rem_nx = rem_dec;
    end else begin
      rem_nx = rem_sub;
    end
    rem_nx_p1 = {1'b0, rem_nx} + SumW'(1);
  end

  function automatic logic [3:0] bit_length(input logic [SumW-1:0] value);
    logic [3:0] len;
    len = 4'd0;
    for (int unsigned b = 0; b < SumW; b++) begin
      if (value[b]) len = 4'(b + 1);
    end
    return len;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Repeat flags: up to four 2-bit flags a cycle; a flag below 3 ends the run.
  // ---------------------------------------------------------------------------------------
  logic [2:0] rep_end;
  logic rep_done;
  logic [3:0] rep_zeros;
  logic [5:0] rep_bits;
  logic [IdxW-1:0] rep_idx;

  always_comb begin
    rep_end = 3'(FlagsPerCycle);
    for (int k = FlagsPerCycle - 1; k >= 0; k--) begin
      if (win_i[2*k+:2] != 2'd3) rep_end = 3'(k);
    end
    rep_done = rep_end != 3'(FlagsPerCycle);
    if (rep_done) begin
      rep_zeros = 4'(3 * rep_end) + {2'b00, win_i[2*rep_end+:2]};
      rep_bits  = 6'({rep_end, 1'b0} + 4'd2);
    end else begin
      rep_zeros = 4'(3 * FlagsPerCycle);
      rep_bits  = 6'(2 * FlagsPerCycle);
    end
    rep_idx = idx_q + IdxW'(rep_zeros);
  end

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  always_comb begin
    st_d      = st_q;
    rem_d     = rem_q;
    rp2_d     = rp2_q;
    nb_d      = nb_q;
    idx_d     = idx_q;
    rem_en    = 1'b0;
    idx_en    = 1'b0;
    sym_take  = 1'b0;
    sym_lt1_d = 1'b0;
    sym_cnt_d = '0;
    done_d    = 1'b0;
    err_d     = 1'b0;
    al_take   = 1'b0;
    adv       = '0;
    unique case (st_q)
      // Waiting for a description
      NcIdle: begin
        if (start_i) st_d = NcLog;
      end
      // Accuracy log: 4 bits
      NcLog: begin
        if (win_valid_i) begin
          if (win_avail_i < LogFieldBits || log_over) begin
            err_d = 1'b1;
            st_d  = NcIdle;
          end else begin
            adv     = LogFieldBits;
            al_take = 1'b1;
            rem_en  = 1'b1;
            rem_d   = RemW'(11'd1 << log_val);
            rp2_d   = SumW'((12'd1 << log_val) + 12'd2);
            nb_d    = log_val + 4'd1;
            idx_en  = 1'b1;
            idx_d   = '0;
            st_d    = NcVal;
          end
        end
      end
      // One probability
      NcVal: begin
        if (win_valid_i) begin
          if (idx_q > {1'b0, max_sym_q} || fld_bits > win_avail_i) begin
            err_d = 1'b1;
            st_d  = NcIdle;
          end else begin
            adv       = fld_bits;
            rem_en    = 1'b1;
            rem_d     = rem_nx;
            rp2_d     = rem_nx_p1 + SumW'(1);
            nb_d      = bit_length(rem_nx_p1);
            idx_en    = 1'b1;
            idx_d     = idx_q + IdxW'(1);
            sym_take  = !fld_zero;
            sym_lt1_d = fld_lt1;
            sym_cnt_d = 10'(fld_val - SumW'(1));
            if (rem_nx == '0) begin
              done_d = 1'b1;
              st_d   = NcIdle;
            end else if (fld_zero) begin
              st_d = NcRep;
            end
          end
        end
      end
      // Repeat flags after a zero probability
      NcRep: begin
        if (win_valid_i) begin
          if (rep_bits > win_avail_i || rep_idx > {1'b0, max_sym_q}) begin
            err_d = 1'b1;
            st_d  = NcIdle;
          end else begin
            adv    = rep_bits;
            idx_en = 1'b1;
            idx_d  = rep_idx;
            if (rep_done) st_d = NcVal;
          end
        end
      end
      default: st_d = NcIdle;
    endcase
  end

  // Bits taken since the start, for the byte count
  always_comb begin
    bits_d = bits_q + BitsW'(adv);
    if (start_i) bits_d = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q        <= NcIdle;
      al_valid_q  <= 1'b0;
      sym_valid_q <= 1'b0;
      done_q      <= 1'b0;
      err_q       <= 1'b0;
    end else begin
      st_q        <= st_d;
      al_valid_q  <= al_take;
      sym_valid_q <= sym_take;
      done_q      <= done_d;
      err_q       <= err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rem_en) begin
      rem_q <= rem_d;
      rp2_q <= rp2_d;
      nb_q  <= nb_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (idx_en) idx_q <= idx_d;
  end

  always_ff @(posedge clk_i) begin
    if (start_i || adv != '0) bits_q <= bits_d;
  end

  always_ff @(posedge clk_i) begin
    if (al_take) al_q <= log_val;
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      max_log_q <= max_log_i;
      max_sym_q <= max_sym_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sym_take) begin
      sym_idx_q <= idx_q[5:0];
      sym_lt1_q <= sym_lt1_d;
      sym_cnt_q <= sym_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign adv_o        = adv;
  assign al_valid_o   = al_valid_q;
  assign al_o         = al_q;
  assign sym_valid_o  = sym_valid_q;
  assign sym_idx_o    = sym_idx_q;
  assign sym_lt1_o    = sym_lt1_q;
  assign sym_cnt_o    = sym_cnt_q;
  assign done_o       = done_q;
  assign desc_bytes_o = 8'((bits_q + BitsW'(7)) >> 3);
  assign err_o        = err_q;

endmodule

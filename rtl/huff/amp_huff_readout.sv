// amp_huff_readout: stage S1 front end of the Huffman table builder: lane arbitration and the
//   histogram read-out into sorter keys.
// Function: a round-robin arbiter (amp_arb_rr) picks a lane with a histogram; the lane keeps
//   the builder until its last beat has been read out, and the arbiter's pointer then sits
//   past it, so a waiting lane waits for at most NumLanes - 1 histograms. Each beat is held in
//   a register; its non-zero bins leave one a cycle, lowest bin first (K-input priority
//   encoder), as keys (freq, bin) of the literal/length code (bins below 286) or the distance
//   code. At the boundary to the distance bins and after the last bin, a code with fewer than
//   two taken symbols gets the lowest-numbered symbols not taken, frequency 0, and a close
//   command ends it. The fixed cost and the extra bits are accumulated from the same keys
//   (one product a cycle, then a 32-bit add). The request record, with nlit and ndist from
//   the highest taken symbols, leaves after the close of the distance code.
// Latency: one cycle a taken bin (a beat without taken bins, one cycle), plus the pads, two
//   closes and three cycles for the record.
// Handshakes: hist_* valid/ready per lane (ready only to the lane holding the builder);
//   key_* and req_* valid/ready.
module amp_huff_readout
  import amp_huff_pkg::*;
#(
    parameter int unsigned NumLanes = 4,
    parameter int unsigned K        = 8
) (
    // Clock and synchronous active-low reset
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Histogram beats of each lane
    input  logic               [NumLanes-1:0]                        hist_valid_i,
    output logic               [NumLanes-1:0]                        hist_ready_o,
    input  logic               [NumLanes-1:0][     K-1:0][FreqW-1:0] hist_freq_i,
    input  logic               [NumLanes-1:0]                        hist_last_i,
    input  amp_pkg::amp_huff_e [NumLanes-1:0]                        hist_mode_i,
    input  logic               [NumLanes-1:0]                        hist_blk_first_i,
    input  logic               [NumLanes-1:0][BytesW-1:0]            hist_blk_bytes_i,
    // Sorter keys and closes
    output logic                                                     key_valid_o,
    input  logic                                                     key_ready_i,
    output logic                                                     key_close_o,
    output logic               [   FreqW-1:0]                        key_freq_o,
    output logic               [    BinW-1:0]                        key_sym_o,
    // Request record
    output logic                                                     req_valid_o,
    input  logic                                                     req_ready_i,
    output amp_huff_req_t                                            req_o,
    // A histogram is being read out
    output logic                                                     busy_o
);

  localparam int unsigned NumBeats = (NumBins + K - 1) / K;
  localparam int unsigned BeatW = $clog2(NumBeats);
  localparam int unsigned SlotW = $clog2(K);
  localparam int unsigned IdxW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  if (K < 2 || (K & (K - 1)) != 0) begin : gen_check_k
    $fatal(1, "amp_huff_readout: K must be a power of two, at least 2");
  end

  typedef enum logic [2:0] {
    PhIdle,     // no lane holds the builder
    PhLit,      // literal/length bins of the beat
    PhLitPad,   // literal/length pads, close
    PhDist,     // distance bins of the beat
    PhDistPad,  // distance pads, close
    PhReq       // request record
  } phase_e;

  phase_e                           phase_q;
  phase_e                           phase_d;
  logic   [    IdxW-1:0]            lane_q;
  logic   [NumLanes-1:0]            grant;
  logic   [    IdxW-1:0]            grant_idx;
  logic                             grant_valid;
  logic                             grant_take;
  logic                             beat_valid_q;
  logic   [       K-1:0][FreqW-1:0] beat_freq_q;
  logic   [       K-1:0]            beat_used_q;
  logic   [   BeatW-1:0]            beat_idx_q;
  logic                             beat_last_q;
  logic                             got_last_q;  // last beat of the histogram taken
  logic   [   BeatW-1:0]            beat_cnt_q;
  logic   [       K-1:0]            lit_mask;
  logic   [       K-1:0]            dist_mask;
  logic   [       K-1:0]            eligible;
  logic   [   SlotW-1:0]            slot;
  logic   [       K-1:0]            slot_bit;
  logic   [    BinW-1:0]            bin;
  logic                             key_fire;
  logic                             phase_done;
  logic                             beat_release;
  logic                             beat_load;
  logic   [         1:0]            taken_q;  // taken symbols of the current code, up to 2
  logic                             sym0_q;  // symbol 0 of the current code taken
  logic   [         1:0]            pad_q;
  logic   [         1:0]            pads_needed;
  logic   [    BinW-1:0]            hi_q;  // highest taken bin of the current code
  logic   [    BinW-1:0]            code_base;
  logic                             pad_phase;
  logic   [   LaneW-1:0]            req_lane_q;
  logic                             req_dyn_q;
  logic                             req_first_q;
  logic   [  BytesW-1:0]            req_bytes_q;
  logic   [    BinW-1:0]            req_nlit_q;
  logic   [    BinW-1:0]            req_ndist_q;
  logic   [         4:0]            fixed_weight;
  // Fixed-cost and extra-bit pipeline: key, then products, then sums.
  logic                             fx1_valid_q;
  logic   [   FreqW-1:0]            fx1_freq_q;
  logic   [    BinW-1:0]            fx1_bin_q;
  logic                             fx2_valid_q;
  logic   [   FreqW+4:0]            fx2_fixed_q;
  logic   [   FreqW+4:0]            fx2_extra_q;
  logic   [   CostW-1:0]            fixed_sum_q;
  logic   [   CostW-1:0]            extra_sum_q;

  amp_arb_rr #(
      .N(NumLanes)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (hist_valid_i),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid),
      .accept_i     (grant_take)
  );

  assign grant_take = (phase_q == PhIdle) && grant_valid;

  // Bins of the held beat that belong to each code (bins past the last are never taken).
  always_comb begin
    for (int unsigned j = 0; j < K; j++) begin
      lit_mask[j]  = (32'(beat_idx_q) * K + j < LitBins);
      dist_mask[j] = !lit_mask[j] && (32'(beat_idx_q) * K + j < NumBins);
    end
    eligible = beat_used_q & ((phase_q == PhLit) ? lit_mask : dist_mask);
    if (!beat_valid_q || (phase_q != PhLit && phase_q != PhDist)) eligible = '0;
  end

  // Lowest eligible bin.
  always_comb begin
    slot = '0;
    for (int i = int'(K) - 1; i >= 0; i--) begin
      if (eligible[i]) slot = SlotW'(i);
    end
    slot_bit = K'(1) << slot;
    bin      = BinW'(32'(beat_idx_q) * K + 32'(slot));
  end

  // Pads: the lowest-numbered symbols not taken.
  always_comb begin
    pad_phase   = (phase_q == PhLitPad) || (phase_q == PhDistPad);
    code_base   = (phase_q == PhLitPad) ? '0 : BinW'(LitBins);
    pads_needed = (taken_q == 2'd2) ? 2'd0 : 2'd2 - taken_q;
    key_valid_o = (eligible != '0) || pad_phase;
    key_close_o = pad_phase && (pad_q == pads_needed);
    key_freq_o  = pad_phase ? '0 : beat_freq_q[slot];
    if (!pad_phase) key_sym_o = bin;
    else if (taken_q == 2'd0) key_sym_o = code_base + BinW'(pad_q);
    else key_sym_o = code_base + BinW'(sym0_q);
    key_fire = key_valid_o && key_ready_i;
  end

  // The beat's bins of this phase are done when none is left after this cycle's key.
  always_comb begin
    phase_done   = beat_valid_q && ((eligible & ~(key_fire ? slot_bit : '0)) == '0) &&
                   ((eligible == '0) || key_fire);
    beat_release = phase_done && ((phase_q == PhDist) || ((phase_q == PhLit) && dist_mask == '0));
    beat_load    = (phase_q == PhLit || phase_q == PhDist) && !got_last_q &&
                   (!beat_valid_q || beat_release) && hist_valid_i[lane_q];
    for (int unsigned l = 0; l < NumLanes; l++) begin
      hist_ready_o[l] = (phase_q == PhLit || phase_q == PhDist) && !got_last_q &&
                        (!beat_valid_q || beat_release) && (lane_q == IdxW'(l));
    end
  end

  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PhIdle:    if (grant_valid) phase_d = PhLit;
      PhLit:     if (phase_done && dist_mask != '0) phase_d = PhLitPad;
      PhLitPad:  if (key_fire && key_close_o) phase_d = PhDist;
      PhDist:    if (beat_release && beat_last_q) phase_d = PhDistPad;
      PhDistPad: if (key_fire && key_close_o) phase_d = PhReq;
      PhReq:     if (req_ready_i && !fx1_valid_q && !fx2_valid_q) phase_d = PhIdle;
      default:   phase_d = PhIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q      <= PhIdle;
      lane_q       <= '0;
      beat_valid_q <= 1'b0;
      got_last_q   <= 1'b0;
      beat_cnt_q   <= '0;
      taken_q      <= '0;
      sym0_q       <= 1'b0;
      pad_q        <= '0;
    end else begin
      phase_q <= phase_d;
      if (grant_take) begin
        lane_q     <= grant_idx;
        got_last_q <= 1'b0;
        beat_cnt_q <= '0;
      end
      if (beat_load) begin
        beat_valid_q <= 1'b1;
        beat_cnt_q   <= beat_cnt_q + 1'b1;
        if (hist_last_i[lane_q]) got_last_q <= 1'b1;
      end else if (beat_release) begin
        beat_valid_q <= 1'b0;
      end
      if (key_fire) begin
        if (key_close_o) begin
          taken_q <= '0;
          sym0_q  <= 1'b0;
          pad_q   <= '0;
        end else if (pad_phase) begin
          pad_q <= pad_q + 1'b1;
        end else begin
          if (taken_q != 2'd2) taken_q <= taken_q + 1'b1;
          if (bin == '0 || bin == BinW'(LitBins)) sym0_q <= 1'b1;
        end
      end
    end
  end

  // Beat register: frequencies, the taken bins left, beat number.
  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_freq_q <= hist_freq_i[lane_q];
      beat_idx_q  <= beat_cnt_q;
      beat_last_q <= hist_last_i[lane_q];
      for (int unsigned j = 0; j < K; j++) begin
        beat_used_q[j] <= (hist_freq_i[lane_q][j] != '0);
      end
    end else if (key_fire && !pad_phase) begin
      beat_used_q <= beat_used_q & ~slot_bit;
    end
  end

  // Request record: fields of the first beat, nlit and ndist at each code's close.
  always_ff @(posedge clk_i) begin
    if (grant_take) begin
      hi_q <= '0;
    end else if (key_fire && !pad_phase) begin
      hi_q <= bin;
    end else if (key_fire && key_close_o) begin
      hi_q <= '0;
    end
    if (beat_load && beat_cnt_q == '0) begin
      req_lane_q  <= LaneW'(lane_q);
      req_dyn_q   <= (hist_mode_i[lane_q] == amp_pkg::HuffDynamic);
      req_first_q <= hist_blk_first_i[lane_q];
      req_bytes_q <= hist_blk_bytes_i[lane_q];
    end
    if (key_fire && key_close_o && phase_q == PhLitPad) begin
      req_nlit_q <= (hi_q < BinW'(256)) ? BinW'(257) : hi_q + 1'b1;
    end
    if (key_fire && key_close_o && phase_q == PhDistPad) begin
      req_ndist_q <= (hi_q < BinW'(LitBins + 1)) ? BinW'(2) : hi_q - BinW'(LitBins - 1);
    end
  end

  // Fixed cost and extra bits, one key a cycle: f times (fixed length + extra bits), f times
  // extra bits (at most 18 and 13).
  assign fixed_weight = 5'(bin_fixed_len(fx1_bin_q)) + 5'(bin_extra(fx1_bin_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fx1_valid_q <= 1'b0;
      fx2_valid_q <= 1'b0;
    end else begin
      fx1_valid_q <= key_fire && !pad_phase;
      fx2_valid_q <= fx1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_fire && !pad_phase) begin
      fx1_freq_q <= key_freq_o;
      fx1_bin_q  <= bin;
    end
    if (fx1_valid_q) begin
      fx2_fixed_q <= fx1_freq_q * fixed_weight;
      fx2_extra_q <= fx1_freq_q * 5'(bin_extra(fx1_bin_q));
    end
    if (grant_take) begin
      fixed_sum_q <= CostW'(3);
      extra_sum_q <= '0;
    end else if (fx2_valid_q) begin
      fixed_sum_q <= fixed_sum_q + CostW'(fx2_fixed_q);
      extra_sum_q <= extra_sum_q + CostW'(fx2_extra_q);
    end
  end

  always_comb begin
    req_o.lane       = req_lane_q;
    req_o.lane_dyn   = req_dyn_q;
    req_o.blk_first  = req_first_q;
    req_o.blk_bytes  = req_bytes_q;
    req_o.nlit       = req_nlit_q;
    req_o.ndist      = req_ndist_q;
    req_o.fixed_cost = fixed_sum_q;
    req_o.extra_bits = extra_sum_q;
  end

  assign req_valid_o = (phase_q == PhReq) && !fx1_valid_q && !fx2_valid_q;
  assign busy_o      = (phase_q != PhIdle);

  logic unused_grant;
  assign unused_grant = ^grant;

endmodule

// amp_lane_compare: candidate compare of the bucket slots, per position of the window.
// Function: C1: each looking-up position (owner or sharer of its bank) selects its bank's two
//   slots (an NB:1 AND-OR under the position's bank), compares the stored W+1 bytes with
//   its own bytes (each gated by the byte's valid bit, i.e. position below E) and forms the
//   20-bit distance. C2: candidate = slot valid and distance <= WIN; len = leading equal bytes
//   over W, len2 over W+1; best slot = greater len, slot 0 on a tie; len below 3 gives 0;
//   mlen = len2 when len = W, else len; ext = (mlen = W+1). C3: positions that do not look
//   up get length 0.
// Latency: three cycles from the table's read data. Handshakes: none; each stage's registers
//   load when a window is in the stage before them (valid_i, c2_valid_i, c3_valid_i).
module amp_lane_compare #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned Win = amp_cfg_pkg::window_bytes(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned PosW = amp_pkg::LanePosW,
    localparam int unsigned OffW = $clog2(W),
    localparam int unsigned SlotBytes = W + 1,
    localparam int unsigned SlotW = 1 + PosW + SlotBytes * 8,
    localparam int unsigned LenW = $clog2(W + 1),
    localparam int unsigned MlenW = $clog2(SlotBytes + 1),
    localparam int unsigned DistW = amp_pkg::TokDistW
) (
    // Clock
    input  logic                                  clk_i,
    // A window is in C1 (with the read data), in C2, in C3
    input  logic                                  valid_i,
    input  logic                                  c2_valid_i,
    input  logic                                  c3_valid_i,
    // Bucket read results from the table (valid one cycle after the table request): slot 0
    // and slot 1 as {valid, position, bytes}
    input  logic [  NB-1:0]                       rd_req_i,
    input  logic [  NB-1:0][      1:0][SlotW-1:0] rd_slot_i,
    // The window, aligned with the read results: position of offset 0 (a multiple of W), the
    // bytes of windows k .. k+2 and their valid bits, each position's look-up flag and bank
    input  logic [PosW-1:0]                       base_pos_i,
    input  logic [ 3*W-1:0][      7:0]            ctx_i,
    input  logic [ 3*W-1:0]                       ctx_valid_i,
    input  logic [   W-1:0]                       lookup_i,
    input  logic [   W-1:0][BankW-1:0]            lookup_bank_i,
    // Per position results (registered at C3)
    output logic [   W-1:0][ LenW-1:0]            len_o,
    output logic [   W-1:0][MlenW-1:0]            mlen_o,
    output logic [   W-1:0]                       ext_o,
    output logic [   W-1:0][DistW-1:0]            dist_o
);

  localparam int unsigned MinMatch = amp_pkg::MatchLenMin;

  // Leading ones of a vector (count from bit 0 up to the first zero).
  function automatic logic [MlenW-1:0] lead_ones(input logic [SlotBytes-1:0] v,
                                                 input int unsigned n);
    logic [SlotBytes:0] therm;
    logic [  MlenW-1:0] cnt;
    therm[0] = 1'b1;
    for (int unsigned bit_idx = 0; bit_idx < SlotBytes; bit_idx++) begin
      therm[bit_idx+1] = therm[bit_idx] && v[bit_idx] && (bit_idx < n);
    end
    cnt = '0;
    for (int unsigned len = 1; len <= SlotBytes; len++) begin
      if (therm[len] && !(len < SlotBytes && therm[len+1])) cnt = cnt | MlenW'(len);
    end
    return cnt;
  endfunction

  // C1: per position, the bank's slots, byte compares and distances
  logic [W-1:0][1:0][    SlotW-1:0] pway;
  logic [W-1:0][1:0][SlotBytes-1:0] eq_d;
  logic [W-1:0][1:0][     PosW-1:0] dist_d;
  logic [W-1:0][1:0]                svalid_d;
  logic [W-1:0][1:0][SlotBytes-1:0] eq_q;
  logic [W-1:0][1:0][     PosW-1:0] dist_q;
  logic [W-1:0][1:0]                svalid_q;
  logic [W-1:0]                     lookup1_q;

  // A position's bank was read in this window (its owner made the request), so the slot
  // valid bits of an unread bank never reach a looking-up position.
  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      pway[p]     = '0;
      svalid_d[p] = '0;
      for (int unsigned b = 0; b < NB; b++) begin
        if (lookup_bank_i[p] == BankW'(b)) begin
          pway[p] = pway[p] | rd_slot_i[b];
          for (int unsigned w = 0; w < 2; w++) begin
            svalid_d[p][w] = svalid_d[p][w] | (rd_req_i[b] && rd_slot_i[b][w][SlotW-1]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        dist_d[p][w] = {base_pos_i[PosW-1:OffW], OffW'(p)} - pway[p][w][SlotW-2-:PosW];
        for (int unsigned i = 0; i < SlotBytes; i++) begin
          eq_d[p][w][i] = ctx_valid_i[p+i] && (pway[p][w][i*8+:8] == ctx_i[p+i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      eq_q      <= eq_d;
      dist_q    <= dist_d;
      svalid_q  <= svalid_d;
      lookup1_q <= lookup_i;
    end
  end

  // C2: lengths, candidate checks, best slot per position
  logic [W-1:0][      1:0][ LenW-1:0] slen;
  logic [W-1:0][      1:0][MlenW-1:0] slen2;
  logic [W-1:0][ LenW-1:0]            blen_d;
  logic [W-1:0][MlenW-1:0]            bmlen_d;
  logic [W-1:0]                       bext_d;
  logic [W-1:0][DistW-1:0]            bdist_d;
  logic [W-1:0][ LenW-1:0]            blen_q;
  logic [W-1:0][MlenW-1:0]            bmlen_q;
  logic [W-1:0]                       bext_q;
  logic [W-1:0][DistW-1:0]            bdist_q;
  logic [W-1:0]                       lookup2_q;

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        logic cand;
        cand        = svalid_q[p][w] && (dist_q[p][w] <= PosW'(Win));
        slen[p][w]  = cand ? LenW'(lead_ones(eq_q[p][w], W)) : '0;
        slen2[p][w] = cand ? lead_ones(eq_q[p][w], SlotBytes) : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      logic pick;
      pick = (slen[p][1] > slen[p][0]);
      if (slen[p][pick] < LenW'(MinMatch)) begin
        blen_d[p]  = '0;
        bmlen_d[p] = '0;
      end else begin
        blen_d[p]  = slen[p][pick];
        bmlen_d[p] = (slen[p][pick] == LenW'(W)) ? slen2[p][pick] : MlenW'(slen[p][pick]);
      end
      bext_d[p]  = (bmlen_d[p] == MlenW'(SlotBytes));
      bdist_d[p] = dist_q[p][pick][DistW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_i) begin
      blen_q    <= blen_d;
      bmlen_q   <= bmlen_d;
      bext_q    <= bext_d;
      bdist_q   <= bdist_d;
      lookup2_q <= lookup1_q;
    end
  end

  // C3: only a looking-up position has a result
  logic [W-1:0][ LenW-1:0] len_d;
  logic [W-1:0][MlenW-1:0] mlen_d;
  logic [W-1:0]            ext_d;

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      len_d[p]  = lookup2_q[p] ? blen_q[p] : '0;
      mlen_d[p] = lookup2_q[p] ? bmlen_q[p] : '0;
      ext_d[p]  = lookup2_q[p] && bext_q[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c3_valid_i) begin
      len_o  <= len_d;
      mlen_o <= mlen_d;
      ext_o  <= ext_d;
      dist_o <= bdist_q;
    end
  end

  // Window positions are multiples of W: the low bits of the base are zero.
  logic unused_base;
  assign unused_base = ^base_pos_i[OffW-1:0];

endmodule

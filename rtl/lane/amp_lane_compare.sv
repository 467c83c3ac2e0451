// amp_lane_compare: candidate compare of the bucket slots and return to positions.
// Function: C1: per bank and way, 2W+1 byte compares of the stored bytes with the owner's bytes
//   (each gated by the owner byte's valid bit, i.e. position below E) and the 20-bit distance.
//   C2: per bank, candidate = slot valid and distance <= WIN; len = leading equal bytes over W,
//   len2 over 2W+1; best slot = greater len, slot 0 on a tie; len below 3 gives 0; mlen = len2
//   when len = W, else len; ext = (mlen = 2W+1). C3: each owner position takes its bank's
//   result, other positions get length 0.
// Latency: three cycles from the table's read data. Handshakes: none; loads when adv_i is high.
module amp_lane_compare #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned NB = amp_cfg_pkg::hash_banks(Config),
    localparam int unsigned Win = amp_cfg_pkg::window_bytes(Config),
    localparam int unsigned BankW = $clog2(NB),
    localparam int unsigned PosW = 20,
    localparam int unsigned SlotBytes = 2 * W + 1,
    localparam int unsigned SlotW = 1 + PosW + SlotBytes * 8,
    localparam int unsigned LenW = $clog2(W + 1),
    localparam int unsigned MlenW = $clog2(SlotBytes + 1),
    localparam int unsigned DistW = amp_pkg::TokDistW
) (
    // Clock
    input  logic                                    clk_i,
    // Lane-wide pipeline enable
    input  logic                                    adv_i,
    // Bucket read results from the table (valid one cycle after the table request)
    input  logic [NB-1:0]                           rd_req_i,
    input  logic [NB-1:0]                           rd_live_i,
    input  logic [NB-1:0]                           rd_newest_i,
    input  logic [NB-1:0][          1:0][SlotW-1:0] rd_way_i,
    input  logic [NB-1:0][     PosW-1:0]            rd_pos_i,
    input  logic [NB-1:0][SlotBytes-1:0][      7:0] rd_bytes_i,
    input  logic [NB-1:0][SlotBytes-1:0]            rd_bvalid_i,
    // Owner flag and bank of each position, aligned with the C3 stage input
    input  logic [ W-1:0]                           own_i,
    input  logic [ W-1:0][    BankW-1:0]            own_bank_i,
    // Per position results (registered at C3)
    output logic [ W-1:0][     LenW-1:0]            len_o,
    output logic [ W-1:0][    MlenW-1:0]            mlen_o,
    output logic [ W-1:0]                           ext_o,
    output logic [ W-1:0][    DistW-1:0]            dist_o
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

  // C1: byte compares and distances
  logic [NB-1:0][1:0][SlotBytes-1:0] eq_d;
  logic [NB-1:0][1:0][     PosW-1:0] dist_d;
  logic [NB-1:0][1:0]                svalid_d;
  logic [NB-1:0][1:0][SlotBytes-1:0] eq_q;
  logic [NB-1:0][1:0][     PosW-1:0] dist_q;
  logic [NB-1:0][1:0]                svalid_q;
  logic [NB-1:0]                     newest_q;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        svalid_d[b][w] = rd_req_i[b] && rd_live_i[b] && rd_way_i[b][w][SlotW-1];
        dist_d[b][w]   = rd_pos_i[b] - rd_way_i[b][w][SlotW-2-:PosW];
        for (int unsigned i = 0; i < SlotBytes; i++) begin
          eq_d[b][w][i] = rd_bvalid_i[b][i] && (rd_way_i[b][w][i*8+:8] == rd_bytes_i[b][i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      eq_q     <= eq_d;
      dist_q   <= dist_d;
      svalid_q <= svalid_d;
      newest_q <= rd_newest_i;
    end
  end

  // C2: lengths, candidate checks, best slot per bank
  logic [NB-1:0][      1:0][ LenW-1:0] slen;
  logic [NB-1:0][      1:0][MlenW-1:0] slen2;
  logic [NB-1:0][ LenW-1:0]            blen_d;
  logic [NB-1:0][MlenW-1:0]            bmlen_d;
  logic [NB-1:0]                       bext_d;
  logic [NB-1:0][DistW-1:0]            bdist_d;
  logic [NB-1:0][ LenW-1:0]            blen_q;
  logic [NB-1:0][MlenW-1:0]            bmlen_q;
  logic [NB-1:0]                       bext_q;
  logic [NB-1:0][DistW-1:0]            bdist_q;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        logic cand;
        cand        = svalid_q[b][w] && (dist_q[b][w] <= PosW'(Win));
        slen[b][w]  = cand ? LenW'(lead_ones(eq_q[b][w], W)) : '0;
        slen2[b][w] = cand ? lead_ones(eq_q[b][w], SlotBytes) : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      logic s0;
      logic s1;
      logic pick;
      s0   = newest_q[b];
      s1   = !newest_q[b];
      pick = (slen[b][s1] > slen[b][s0]) ? s1 : s0;
      if (slen[b][pick] < LenW'(MinMatch)) begin
        blen_d[b]  = '0;
        bmlen_d[b] = '0;
      end else begin
        blen_d[b]  = slen[b][pick];
        bmlen_d[b] = (slen[b][pick] == LenW'(W)) ? slen2[b][pick] : MlenW'(slen[b][pick]);
      end
      bext_d[b]  = (bmlen_d[b] == MlenW'(SlotBytes));
      bdist_d[b] = dist_q[b][pick][DistW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      blen_q  <= blen_d;
      bmlen_q <= bmlen_d;
      bext_q  <= bext_d;
      bdist_q <= bdist_d;
    end
  end

  // C3: return to positions; only an owner position has a result
  logic [W-1:0][ LenW-1:0] len_d;
  logic [W-1:0][MlenW-1:0] mlen_d;
  logic [W-1:0]            ext_d;
  logic [W-1:0][DistW-1:0] dist_pd;

  always_comb begin
    for (int unsigned p = 0; p < W; p++) begin
      len_d[p]   = own_i[p] ? blen_q[own_bank_i[p]] : '0;
      mlen_d[p]  = own_i[p] ? bmlen_q[own_bank_i[p]] : '0;
      ext_d[p]   = own_i[p] && bext_q[own_bank_i[p]];
      dist_pd[p] = bdist_q[own_bank_i[p]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      len_o  <= len_d;
      mlen_o <= mlen_d;
      ext_o  <= ext_d;
      dist_o <= dist_pd;
    end
  end

endmodule

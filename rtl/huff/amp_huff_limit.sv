// amp_huff_limit: length limit of a code's level counts (ITU-T T.81, Annex K.3, without its
//   final step that reserves the all-ones code).
// Function: bits[d] counts the leaves at depth d. While the deepest non-zero level i is
//   deeper than Lmax: j is the deepest non-zero level below i - 1, and bits[i] -= 2,
//   bits[i-1] += 1, bits[j+1] += 2, bits[j] -= 1. The deepest level of a complete code holds an
//   even count and bits[i-1] is non-zero after a step, so i is a register that moves one level
//   up exactly when bits[i] reaches 0; j is a priority encoder over the level counts.
// Latency: two cycles plus one cycle a step; done_o pulses when bits_o holds the result.
// Handshakes: start_i loads bits_i while the unit is idle (busy_o low).
module amp_huff_limit #(
    parameter int unsigned NumDepths = 32,
    parameter int unsigned CountW    = 9,
    parameter int unsigned Lmax      = 15
) (
    // Clock and synchronous active-low reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Level counts in
    input  logic                             start_i,
    input  logic [NumDepths-1:0][CountW-1:0] bits_i,
    // Limited level counts out
    output logic                             done_o,
    output logic [NumDepths-1:0][CountW-1:0] bits_o,
    output logic                             busy_o
);

  localparam int unsigned DepthW = $clog2(NumDepths);

  if (Lmax < 1 || Lmax >= NumDepths) begin : gen_check_lmax
    $fatal(1, "amp_huff_limit: Lmax must lie in 1 .. NumDepths - 1");
  end

  typedef enum logic [1:0] {
    StIdle,  // waiting for a start
    StFind,  // deepest non-zero level
    StStep   // one step a cycle
  } state_e;

  state_e                             state_q;
  state_e                             state_d;
  logic   [NumDepths-1:0][CountW-1:0] bits_q;
  logic   [NumDepths-1:0][CountW-1:0] bits_d;
  logic   [   DepthW-1:0]             hi_q;
  logic   [NumDepths-1:0]             nonzero;
  logic   [NumDepths-1:0]             below;
  logic   [   DepthW-1:0]             hi_find;
  logic   [   DepthW-1:0]             j_idx;
  logic                               deep;

  // Index of the most significant set bit (0 for an empty vector), by halving: DepthW levels.
  function automatic logic [DepthW-1:0] msb_index(input logic [NumDepths-1:0] vec);
    logic [DepthW-1:0] idx;
    logic [NumDepths-1:0] rest;
    idx  = '0;
    rest = vec;
    for (int level = int'(DepthW) - 1; level >= 0; level--) begin
      if ((rest >> (1 << level)) != '0) begin
        idx  = idx | DepthW'(1 << level);
        rest = rest >> (1 << level);
      end
    end
    return idx;
  endfunction

  always_comb begin
    for (int unsigned d = 0; d < NumDepths; d++) begin
      nonzero[d] = (bits_q[d] != '0);
      below[d]   = nonzero[d] && (d + 1 < 32'(hi_q));
    end
    hi_find = msb_index(nonzero);
    j_idx   = msb_index(below);
    deep    = (32'(hi_q) > Lmax);
  end

  // One step: four level counts change (j + 1 may equal i - 1).
  always_comb begin
    for (int unsigned d = 0; d < NumDepths; d++) begin
      bits_d[d] = bits_q[d];
      if (d == 32'(hi_q)) bits_d[d] = bits_d[d] - CountW'(2);
      if (d + 1 == 32'(hi_q)) bits_d[d] = bits_d[d] + CountW'(1);
      if (d == 32'(j_idx) + 1) bits_d[d] = bits_d[d] + CountW'(2);
      if (d == 32'(j_idx)) bits_d[d] = bits_d[d] - CountW'(1);
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (start_i) state_d = StFind;
      StFind:  state_d = StStep;
      StStep:  if (!deep) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) state_q <= StIdle;
    else state_q <= state_d;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      bits_q <= bits_i;
    end else if (state_q == StStep && deep) begin
      bits_q <= bits_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StFind) begin
      hi_q <= hi_find;
    end else if (state_q == StStep && deep && bits_q[hi_q] == CountW'(2)) begin
      hi_q <= hi_q - 1'b1;
    end
  end

  assign done_o = (state_q == StStep) && !deep;
  assign bits_o = bits_q;
  assign busy_o = (state_q != StIdle);

endmodule

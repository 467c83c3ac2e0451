// amp_arb_wrr: weighted round-robin arbiter for N requesters.
// Function: as amp_arb_rr, but requester i keeps the priority pointer for up to weight_i[i]
//   consecutive accepted grants (weight 0 counts as 1) before the pointer moves past it. A
//   requester that drops its request ends its turn early. Weights are read at each accept, so
//   a weight change applies from the next accepted grant.
// Structure: registered thermometer mask and one parallel-prefix OR network over
//   {req_i, req_i & mask}, as in amp_arb_rr. The turn counter and the weight select sit only
//   on the accept path into the mask register, never on the combinational grant path.
// Latency: grant_o, grant_idx_o and grant_valid_o are combinational from req_i and the
//   registered mask; the mask and turn count update in the cycle after accept_i.
// Handshakes: accept_i only while grant_valid_o is high.
module amp_arb_wrr #(
    parameter int unsigned N       = 4,
    parameter int unsigned WeightW = 4
) (
    // Clock and synchronous active-low reset
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Requests and their weights (quasi-static configuration)
    input  logic [                      N-1:0]              req_i,
    input  logic [                      N-1:0][WeightW-1:0] weight_i,
    // Grant, one-hot, with its index
    output logic [                      N-1:0]              grant_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0]              grant_idx_o,
    output logic                                            grant_valid_o,
    // The granted request was taken this cycle
    input  logic                                            accept_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  // Search vector: masked requests in the lower half, all requests in the upper half.
  localparam int unsigned SearchW = 2 * N;
  localparam int unsigned CountW = WeightW + 1;

  if (N < 1) begin : gen_check_n
    $fatal(1, "amp_arb_wrr: N must be at least 1");
  end
  if (WeightW < 1) begin : gen_check_weight_w
    $fatal(1, "amp_arb_wrr: WeightW must be at least 1");
  end

  // Bit i of the result is the OR of vec[i-1:0] (bit 0 is zero), in log2(SearchW) levels.
  function automatic logic [SearchW-1:0] prefix_or_below(input logic [SearchW-1:0] vec);
    logic [SearchW-1:0] acc;
    acc = vec << 1;
    for (int unsigned shift = 1; shift < SearchW; shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  logic [      N-1:0] mask_q;
  logic [      N-1:0] mask_d;
  logic               hold_q;
  logic               hold_d;
  logic [WeightW-1:0] turn_cnt_q;
  logic [WeightW-1:0] turn_cnt_d;
  logic [      N-1:0] req_masked;
  logic               masked_any;
  logic [SearchW-1:0] search;
  logic [SearchW-1:0] search_below;
  logic [SearchW-1:0] search_first;
  logic [      N-1:0] sel_below;
  logic [   IdxW-1:0] grant_idx;
  logic [      N-1:0] holder;
  logic               grant_is_holder;
  logic [      N-1:0] turn_cont_vec;
  logic [WeightW-1:0] turn_next;
  logic               turn_continues;
  logic               accept_fire;

  // Lowest set bit of {all requests, masked requests}: it lies in the lower half when any
  // masked request exists, else in the upper half. One prefix network, no wide select.
  always_comb begin
    req_masked   = req_i & mask_q;
    search       = {req_i, req_masked};
    search_below = prefix_or_below(search);
    search_first = search & ~search_below;
    masked_any   = search_below[N];
  end

  // Grant, and the indices strictly above the granted one (sel_below): the lower-half prefix
  // when a masked request won, else the upper-half prefix, which then holds the OR of the
  // plain requests below each index.
  always_comb begin
    grant_o       = search_first[N-1:0] | search_first[SearchW-1:N];
    sel_below     = search_below[N-1:0] | (search_below[SearchW-1:N] & ~{N{masked_any}});
    grant_valid_o = |req_i;
    accept_fire   = accept_i && grant_valid_o;
  end

  // One-hot to index: an OR of the indices of the set bits
  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_idx = grant_idx | IdxW'(i);
    end
    grant_idx_o = grant_idx;
  end

  // While hold_q is set the mask starts at the requester whose turn is running, so its lowest
  // set bit marks that requester. A grant to it continues the turn; any other grant starts a
  // new turn with a count of one. turn_cont_vec[i]: after a grant to i now, i would still have
  // grants left in its turn (count below its weight, 0 counting as 1). It depends on registers
  // and weight_i only, so the grant path meets it in a single AND-OR.
  always_comb begin
    holder = mask_q & ~N'({mask_q, 1'b0});
    for (int unsigned i = 0; i < N; i++) begin
      logic [CountW-1:0] count_if_granted;
      logic [CountW-1:0] weight_eff;
      count_if_granted = (hold_q && holder[i]) ? (CountW'(turn_cnt_q) + 1'b1) : CountW'(1);
      weight_eff       = (weight_i[i] == '0) ? CountW'(1) : CountW'(weight_i[i]);
      turn_cont_vec[i] = (count_if_granted < weight_eff);
    end
  end

  always_comb begin
    grant_is_holder = hold_q && ((grant_o & holder) != '0);
    // Wraps only when the turn ends, where it is not used.
    turn_next       = grant_is_holder ? (turn_cnt_q + 1'b1) : WeightW'(1);
    turn_continues  = ((grant_o & turn_cont_vec) != '0);
  end

  // Next mask: from the granted index upwards while the turn continues, strictly above it
  // once the turn is used up (sel_below has the bits above the granted index set). The two
  // differ only at the granted bit, which is set exactly when the turn continues.
  always_comb begin
    mask_d     = sel_below | (grant_o & turn_cont_vec);
    hold_d     = turn_continues;
    turn_cnt_d = turn_continues ? turn_next : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (accept_fire) begin
      mask_q <= mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (accept_fire) begin
      hold_q <= hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_cnt_q <= '0;
    end else if (accept_fire) begin
      turn_cnt_q <= turn_cnt_d;
    end
  end

endmodule

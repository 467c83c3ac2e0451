// amp_arb_rr: round-robin arbiter for N requesters.
// Function: grants the first requester at or after the priority pointer, wrapping to index 0.
//   The pointer is a registered thermometer mask (bit i set: index i is at or after the
//   pointer). When accept_i reports that the granted request was taken, the mask moves to the
//   indices strictly above the granted one, so the granted requester has lowest priority next.
// Structure: one parallel-prefix OR network (log2(2N) levels) finds the lowest set bit of
//   {req_i, req_i & mask}; the lower half wins whenever any masked request exists, so no
//   wide select by "any masked request" sits on the grant path. No ripple chain: the grant
//   path has about log2(N) + 3 gate levels, for N up to 64.
// Latency: grant_o, grant_idx_o and grant_valid_o are combinational from req_i and the
//   registered mask; the mask moves in the cycle after accept_i.
// Handshakes: accept_i only while grant_valid_o is high. A grant may change while it is not
//   accepted (a new requester nearer the pointer); the pointer moves only on accept_i.
module amp_arb_rr #(
    parameter int unsigned N = 4
) (
    // Clock and synchronous active-low reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Requests
    input  logic [                      N-1:0] req_i,
    // Grant, one-hot, with its index
    output logic [                      N-1:0] grant_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx_o,
    output logic                               grant_valid_o,
    // The granted request was taken this cycle
    input  logic                               accept_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  // Search vector: masked requests in the lower half, all requests in the upper half.
  localparam int unsigned SearchW = 2 * N;

  if (N < 1) begin : gen_check_n
    $fatal(1, "amp_arb_rr: N must be at least 1");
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
  logic [      N-1:0] req_masked;
  logic               masked_any;
  logic [SearchW-1:0] search;
  logic [SearchW-1:0] search_below;
  logic [SearchW-1:0] search_first;
  logic [      N-1:0] sel_below;
  logic [   IdxW-1:0] grant_idx;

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
  end

  // One-hot to index: an OR of the indices of the set bits (one bit set: that index)
  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_idx = grant_idx | IdxW'(i);
    end
    grant_idx_o = grant_idx;
  end

  // Next mask: the indices strictly above the granted one. sel_below has exactly those bits
  // set (the OR below bit i includes the granted bit). Granting index N-1 clears the mask, so
  // the plain search from index 0 applies next.
  always_comb begin
    mask_d = sel_below;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (accept_i && grant_valid_o) begin
      mask_q <= mask_d;
    end
  end

endmodule

// amp_arb_rr_chk: checker for amp_arb_rr, bound by module name (also on its priority mask).
// Checks that the grant is one-hot and only to a requester, that grant_valid_o and
// grant_idx_o match it, that accept_i comes only with a grant, that the grant is the first
// requester at or after a reference pointer (reset to 0, moved just past each accepted grant)
// and the mask the thermometer of that pointer, that an accepted requester is not granted
// again next cycle while another one requests, and that a requester holding its request waits
// for at most N - 1 accepted grants to others (the covers show that N - 1 is reached).
// Each property is one expression, so the SymbiYosys harness reads this same checker.
// EnvAssume = 1 (formal harness) makes the environment rule an assumption. Inputs only.
module amp_arb_rr_chk #(
    parameter int unsigned N         = 4,
    parameter bit          EnvAssume = 1'b0
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [                      N-1:0] req_i,
    input logic [                      N-1:0] grant_o,
    input logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx_o,
    input logic                               grant_valid_o,
    input logic                               accept_i,
    // The arbiter's registered priority mask (bit i set: index i at or after the pointer)
    input logic [                      N-1:0] mask_q
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitW = $clog2(N + 1) + 1;
  localparam int unsigned SearchW = 2 * N;

  // Checks start once the checker has seen its reset low at a clock edge: out of random
  // initial state a reset that comes from a synchronizer may read high before its first
  // clock edge, while the reference state here is not yet reset. (Verification code only:
  // the armed flag is the one value set by an initial block.)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Reference pointer: index 0 after reset; an accepted grant moves it to the next index
  // (wrapping to 0), and nothing else moves it.
  logic [   IdxW-1:0] ref_ptr_q;
  logic [      N-1:0] ref_mask;
  logic [SearchW-1:0] ref_search;
  logic [SearchW-1:0] ref_first;
  logic [      N-1:0] ref_grant;
  logic               mask_ok;
  logic               past_accept_q;
  logic [      N-1:0] past_grant_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_ptr_q <= '0;
    end else if (accept_i && grant_valid_o) begin
      ref_ptr_q <= (32'(grant_idx_o) == N - 1) ? '0 : grant_idx_o + 1'b1;
    end
  end

  // Reference grant: the lowest set bit (x & -x) of {requests, requests at or after the
  // pointer}, so the first requester at or after the pointer, else the lowest requester.
  always_comb begin
    ref_mask   = {N{1'b1}} << ref_ptr_q;
    ref_search = {req_i, req_i & ref_mask};
    ref_first  = ref_search & (~ref_search + 1'b1);
    ref_grant  = ref_first[N-1:0] | ref_first[SearchW-1:N];
    // Pointer 0 is held as all ones after reset and as all zeros after a grant to N - 1.
    mask_ok    = (mask_q == ref_mask) || (ref_ptr_q == '0 && mask_q == '0);
  end

  always_ff @(posedge clk_i) begin
    past_accept_q <= accept_i && !chk_off;
    past_grant_q  <= grant_o;
  end

  // Accepted grants to other requesters while requester i holds its request, and the bound
  // that makes it provable by induction: the count plus the distance from the pointer to i
  // never exceeds N - 1 (each accepted grant to another moves the pointer towards i).
  logic [N-1:0][WaitW-1:0] wait_cnt_q;
  logic [N-1:0]            wait_at_max;

  for (genvar i = 0; i < N; i++) begin : gen_wait
    logic [IdxW:0] ptr_dist;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (accept_i && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (accept_i && 32'(wait_cnt_q[i]) < N) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1'b1;
      end
    end

    always_comb begin
      ptr_dist = (32'(ref_ptr_q) <= i) ? (IdxW + 1)'(i - 32'(ref_ptr_q)) :
          (IdxW + 1)'(i + N - 32'(ref_ptr_q));
      wait_at_max[i] = (32'(wait_cnt_q[i]) == N - 1);
    end

    WaitBound_A :
    assert property (@(posedge clk_i) disable iff (chk_off) 32'(wait_cnt_q[i]) <= N - 1);
    WaitDist_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        32'(wait_cnt_q[i]) + 32'(ptr_dist) <= N - 1);
  end

  if (EnvAssume) begin : gen_env_assume
    AcceptWithGrant_M :
    assume property (@(posedge clk_i) disable iff (chk_off) !accept_i || grant_valid_o);
  end else begin : gen_env_assert
    AcceptWithGrant_A :
    assert property (@(posedge clk_i) disable iff (chk_off) !accept_i || grant_valid_o);
  end

  GrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (grant_o & (grant_o - 1'b1)) == '0);
  GrantToRequester_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (grant_o & ~req_i) == '0);
  GrantValid_A :
  assert property (@(posedge clk_i) disable iff (chk_off) grant_valid_o == (req_i != '0));
  GrantWhenValid_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !grant_valid_o || grant_o != '0);
  GrantIdx_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !grant_valid_o || grant_o[grant_idx_o]);
  GrantModel_A :
  assert property (@(posedge clk_i) disable iff (chk_off) grant_o == ref_grant);
  MaskModel_A :
  assert property (@(posedge clk_i) disable iff (chk_off) mask_ok);
  Rotate_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      !past_accept_q || (req_i & ~past_grant_q) == '0 || (grant_o & past_grant_q) == '0);

  // The wait bound is reached (so N - 1 is the exact bound), by the first and last requesters
  WaitMaxFirst_C :
  cover property (@(posedge clk_i) disable iff (chk_off) wait_at_max[0] && accept_i);
  WaitMaxLast_C :
  cover property (@(posedge clk_i) disable iff (chk_off) wait_at_max[N-1] && accept_i);
  // A grant that changes while not accepted (a new requester nearer the pointer)
  if (N > 1) begin : gen_cover_move
    GrantMoves_C :
    cover property (@(posedge clk_i) disable iff (chk_off)
        !past_accept_q && past_grant_q != '0 && grant_o != past_grant_q && grant_o != '0);
  end
  // An accept of the last index (the pointer wraps to 0)
  WrapAccept_C :
  cover property (@(posedge clk_i) disable iff (chk_off) accept_i && grant_o[N-1]);

endmodule

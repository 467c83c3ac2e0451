// amp_arb_rr_chk: checker for amp_arb_rr, bound by module name.
// Checks that the grant is one-hot and only to a requester, that grant_valid_o and
// grant_idx_o match it, that accept_i comes only with a grant, that an accepted requester is
// not granted again next cycle while another one requests, and that a requester holding its
// request waits for at most N - 1 accepted grants to others. Inputs only.
module amp_arb_rr_chk #(
    parameter int unsigned N = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [                      N-1:0] req_i,
    input logic [                      N-1:0] grant_o,
    input logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx_o,
    input logic                               grant_valid_o,
    input logic                               accept_i
);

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


  // Accepted grants to other requesters while requester i holds its request
  logic [N-1:0][31:0] wait_cnt_q;

  for (genvar i = 0; i < N; i++) begin : gen_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (accept_i && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (accept_i) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1;
      end
    end

    WaitBound_A :
    assert property (@(posedge clk_i) disable iff (chk_off) wait_cnt_q[i] <= N - 1);
  end

  GrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(grant_o));
  GrantToRequester_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (grant_o & ~req_i) == '0);
  GrantValid_A :
  assert property (@(posedge clk_i) disable iff (chk_off) grant_valid_o == (req_i != '0));
  GrantWhenValid_A :
  assert property (@(posedge clk_i) disable iff (chk_off) grant_valid_o |-> grant_o != '0);
  GrantIdx_A :
  assert property (@(posedge clk_i) disable iff (chk_off) grant_valid_o |-> grant_o[grant_idx_o]);
  AcceptWithGrant_A :
  assert property (@(posedge clk_i) disable iff (chk_off) accept_i |-> grant_valid_o);
  Rotate_A :
  assert property (@(posedge clk_i) disable iff (chk_off) accept_i |=> ((req_i & ~$past(
      grant_o
  )) == '0) || ((grant_o & $past(
      grant_o
  )) == '0));

endmodule

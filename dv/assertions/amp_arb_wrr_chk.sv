// amp_arb_wrr_chk: checker for amp_arb_wrr, bound by module name.
// Checks that the grant is one-hot and only to a requester, that grant_valid_o and
// grant_idx_o match it, that accept_i comes only with a grant, that a requester gets at most
// its weight (0 counts as 1) of consecutive accepted grants while another one requests, and
// that a requester holding its request waits for at most (N - 1) * (2**WeightW - 1)
// accepted grants to others. Inputs only.
module amp_arb_wrr_chk #(
    parameter int unsigned N       = 4,
    parameter int unsigned WeightW = 4
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic [                      N-1:0]              req_i,
    input logic [                      N-1:0][WeightW-1:0] weight_i,
    input logic [                      N-1:0]              grant_o,
    input logic [(N > 1 ? $clog2(N) : 1)-1:0]              grant_idx_o,
    input logic                                            grant_valid_o,
    input logic                                            accept_i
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


  localparam int unsigned MaxWeight = (1 << WeightW) - 1;
  localparam int unsigned WaitMax = (N - 1) * MaxWeight;

  logic [N-1:0][       31:0] wait_cnt_q;
  logic [N-1:0][WeightW-1:0] weight_q;
  logic                      weight_changed;
  logic                      others_req;
  logic [N-1:0]              run_grant_q;
  logic [ 31:0]              run_cnt_q;
  logic [ 31:0]              run_weight;

  // Accepted grants to other requesters while requester i holds its request
  for (genvar i = 0; i < N; i++) begin : gen_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (accept_i && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (accept_i) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1;
      end
    end

    WaitBound_A :
    assert property (@(posedge clk_i) disable iff (chk_off) wait_cnt_q[i] <= WaitMax);
  end

  // Run: consecutive accepted grants to one requester, each with another requester present.
  // An accept with no other requester, a weight change or a grant to another one restarts it.
  // The run so far was granted under the weights of the previous cycle (weight_q).
  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
  end

  always_comb begin
    weight_changed = (weight_i != weight_q);
    others_req     = ((req_i & ~grant_o) != '0);
    run_weight     = 32'd1;
    for (int unsigned i = 0; i < N; i++) begin
      if (run_grant_q[i] && weight_q[i] != '0) run_weight = 32'(weight_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || weight_changed) begin
      run_grant_q <= '0;
      run_cnt_q   <= '0;
    end else if (accept_i && !others_req) begin
      run_grant_q <= '0;
      run_cnt_q   <= '0;
    end else if (accept_i && grant_o == run_grant_q) begin
      run_cnt_q <= run_cnt_q + 1;
    end else if (accept_i) begin
      run_grant_q <= grant_o;
      run_cnt_q   <= 32'd1;
    end
  end

  RunBound_A :
  assert property (@(posedge clk_i) disable iff (chk_off) run_cnt_q <= run_weight);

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

endmodule

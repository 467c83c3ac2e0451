// amp_arb_wrr_fv: formal harness for amp_arb_wrr (SymbiYosys).
// Requests and weights are free; accept_i is assumed only while a grant is valid, as
// amp_arb_wrr_chk checks. The properties are those of amp_arb_wrr_chk, written as immediate
// assertions, with the same run and wait counters.
module amp_arb_wrr_fv #(
    parameter int unsigned N       = 4,
    parameter int unsigned WeightW = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [N-1:0]              req_i,
    input logic [N-1:0][WeightW-1:0] weight_i,
    input logic                      accept_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned MaxWeight = (1 << WeightW) - 1;
  localparam int unsigned WaitMax = (N - 1) * MaxWeight;
  localparam int unsigned WaitW = $clog2(WaitMax + 2) + 1;
  localparam int unsigned RunW = WeightW + 2;

  logic [   N-1:0] grant_o;
  logic [IdxW-1:0] grant_idx_o;
  logic            grant_valid_o;

  amp_arb_wrr #(
      .N      (N),
      .WeightW(WeightW)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .weight_i     (weight_i),
      .grant_o      (grant_o),
      .grant_idx_o  (grant_idx_o),
      .grant_valid_o(grant_valid_o),
      .accept_i     (accept_i)
  );

`ifdef FORMAL
  logic                         init_q = 1'b1;
  logic [   N-1:0][  WaitW-1:0] wait_cnt_q;
  logic [   N-1:0][WeightW-1:0] weight_q;
  logic                         weight_changed;
  logic                         others_req;
  logic [   N-1:0]              run_grant_q;
  logic [RunW-1:0]              run_cnt_q;
  logic [RunW-1:0]              run_weight;

  always_ff @(posedge clk_i) begin
    init_q   <= 1'b0;
    weight_q <= weight_i;
  end

  // Accepted grants to other requesters while requester i holds its request (saturating
  // one above the bound, so a violation stays visible)
  for (genvar i = 0; i < N; i++) begin : gen_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (accept_i && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (accept_i && 32'(wait_cnt_q[i]) <= WaitMax) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1'b1;
      end
    end

    always_comb begin
      if (rst_ni && !init_q) begin
        WaitBound_A : assert (32'(wait_cnt_q[i]) <= WaitMax);
      end
    end
  end

  // Run of consecutive accepted grants to one requester with another requester present,
  // restarted as in amp_arb_wrr_chk (saturating one above the largest weight)
  always_comb begin
    weight_changed = (weight_i != weight_q);
    others_req     = ((req_i & ~grant_o) != '0);
    run_weight     = RunW'(1);
    for (int unsigned i = 0; i < N; i++) begin
      if (run_grant_q[i] && weight_q[i] != '0) run_weight = RunW'(weight_q[i]);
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
      if (32'(run_cnt_q) <= MaxWeight) run_cnt_q <= run_cnt_q + 1'b1;
    end else if (accept_i) begin
      run_grant_q <= grant_o;
      run_cnt_q   <= RunW'(1);
    end
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      AcceptWithGrant_M : assume (!accept_i || grant_valid_o);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      RunBound_A : assert (run_cnt_q <= run_weight);
      GrantOneHot_A : assert ((grant_o & (grant_o - 1'b1)) == '0);
      GrantToRequester_A : assert ((grant_o & ~req_i) == '0);
      GrantValid_A : assert (grant_valid_o == (req_i != '0));
      GrantWhenValid_A : assert (!grant_valid_o || grant_o != '0);
      GrantIdx_A : assert (!grant_valid_o || grant_o[grant_idx_o]);
    end
  end
`endif

endmodule

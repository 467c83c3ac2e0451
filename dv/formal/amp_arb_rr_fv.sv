// amp_arb_rr_fv: formal harness for amp_arb_rr (SymbiYosys).
// Requests are free; accept_i is assumed only while a grant is valid, as amp_arb_rr_chk
// checks. The properties are those of amp_arb_rr_chk, written as immediate assertions.
module amp_arb_rr_fv #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         accept_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitW = $clog2(N + 1) + 1;

  logic [   N-1:0] grant_o;
  logic [IdxW-1:0] grant_idx_o;
  logic            grant_valid_o;

  amp_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .grant_o      (grant_o),
      .grant_idx_o  (grant_idx_o),
      .grant_valid_o(grant_valid_o),
      .accept_i     (accept_i)
  );

`ifdef FORMAL
  logic                    init_q = 1'b1;
  logic                    past_rst_ni_q;
  logic                    past_accept_q;
  logic [N-1:0]            past_grant_q;
  logic                    check_past;
  logic [N-1:0][WaitW-1:0] wait_cnt_q;

  assign check_past = rst_ni && past_rst_ni_q && !init_q;

  always_ff @(posedge clk_i) begin
    init_q        <= 1'b0;
    past_rst_ni_q <= rst_ni;
    past_accept_q <= accept_i;
    past_grant_q  <= grant_o;
  end

  // Accepted grants to other requesters while requester i holds its request. The counter
  // saturates one above the bound, so a violation stays visible.
  for (genvar i = 0; i < N; i++) begin : gen_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[i] || (accept_i && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (accept_i && wait_cnt_q[i] < WaitW'(N)) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1'b1;
      end
    end

    always_comb begin
      if (rst_ni && !init_q) begin
        WaitBound_A : assert (32'(wait_cnt_q[i]) <= N - 1);
      end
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
      GrantOneHot_A : assert ((grant_o & (grant_o - 1'b1)) == '0);
      GrantToRequester_A : assert ((grant_o & ~req_i) == '0);
      GrantValid_A : assert (grant_valid_o == (req_i != '0));
      GrantWhenValid_A : assert (!grant_valid_o || grant_o != '0);
      GrantIdx_A : assert (!grant_valid_o || grant_o[grant_idx_o]);
    end
    if (check_past) begin
      Rotate_A :
      assert (!past_accept_q || (req_i & ~past_grant_q) == '0 || (grant_o & past_grant_q) == '0);
    end
  end
`endif

endmodule

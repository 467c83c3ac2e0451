// amp_arb_rr_fv: formal harness for amp_arb_rr (SymbiYosys).
// Requests and accept_i are free; the properties, their reference pointer and wait counters,
// and the environment rule (accept_i only while a grant is valid, assumed here) are those of
// amp_arb_rr_chk, instanced on the arbiter's ports and its priority mask. The run starts in
// reset.
module amp_arb_rr_fv #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         accept_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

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

  amp_arb_rr_chk #(
      .N        (N),
      .EnvAssume(1'b1)
  ) u_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .grant_o      (grant_o),
      .grant_idx_o  (grant_idx_o),
      .grant_valid_o(grant_valid_o),
      .accept_i     (accept_i),
      .mask_q       (u_dut.mask_q)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule

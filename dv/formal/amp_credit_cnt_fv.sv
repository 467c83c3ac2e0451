// amp_credit_cnt_fv: formal harness for amp_credit_cnt (SymbiYosys).
// take_i and give_i are free apart from the protocol rules of the user (no take without a
// credit, no give with all credits present), which amp_credit_cnt_chk states and, instanced
// here with EnvAssume, assumes; its properties and reference count are the proof's. The run
// starts in reset.
module amp_credit_cnt_fv #(
    parameter int unsigned MaxCredits = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input logic give_i
);

  localparam int unsigned CountW = $clog2(MaxCredits + 1);

  logic              avail_o;
  logic [CountW-1:0] count_o;

  amp_credit_cnt #(
      .MaxCredits(MaxCredits)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail_o),
      .count_o(count_o)
  );

  amp_credit_cnt_chk #(
      .MaxCredits(MaxCredits),
      .EnvAssume (1'b1)
  ) u_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail_o),
      .count_o(count_o)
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

// amp_credit_cnt_fv: formal harness for amp_credit_cnt (SymbiYosys).
// take_i and give_i are free apart from the protocol rules that amp_credit_cnt_chk checks
// (no take without a credit, no give with all credits present), assumed here. The
// properties are those of amp_credit_cnt_chk, written as immediate assertions.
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

`ifdef FORMAL
  logic              init_q = 1'b1;
  logic [CountW+1:0] ref_count_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_count_q <= (CountW + 2)'(MaxCredits);
    end else if (take_i && !give_i) begin
      ref_count_q <= ref_count_q - 1'b1;
    end else if (give_i && !take_i) begin
      ref_count_q <= ref_count_q + 1'b1;
    end
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      NoTakeEmpty_M : assume (!take_i || avail_o);
      NoGiveFull_M : assume (!give_i || 32'(count_o) != MaxCredits);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      CountMax_A : assert (32'(count_o) <= MaxCredits);
      Avail_A : assert (avail_o == (count_o != '0));
      CountModel_A : assert ((CountW + 2)'(count_o) == ref_count_q);
    end
  end
`endif

endmodule

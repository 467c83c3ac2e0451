// amp_credit_cnt_chk: checker for amp_credit_cnt, bound by module name.
// Checks that no credit is taken while none is available and none is returned while all are
// present, that the count stays within 0..MaxCredits, that avail_o matches it, and that the
// count follows a reference count that starts full at reset. Each property is one
// expression, so the SymbiYosys harness reads this same checker; EnvAssume = 1 (formal
// harness) makes the two protocol rules of the user assumptions. Inputs only.
module amp_credit_cnt_chk #(
    parameter int unsigned MaxCredits = 8,
    parameter bit          EnvAssume  = 1'b0
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            take_i,
    input logic                            give_i,
    input logic                            avail_o,
    input logic [$clog2(MaxCredits+1)-1:0] count_o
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


  logic [31:0] ref_count_q;
  logic        was_empty_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      was_empty_q <= 1'b0;
    end else if (count_o == '0) begin
      was_empty_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_count_q <= MaxCredits;
    end else if (take_i && !give_i) begin
      ref_count_q <= ref_count_q - 1;
    end else if (give_i && !take_i) begin
      ref_count_q <= ref_count_q + 1;
    end
  end

  if (EnvAssume) begin : gen_env_assume
    NoTakeEmpty_M :
    assume property (@(posedge clk_i) disable iff (chk_off) !take_i || avail_o);
    NoGiveFull_M :
    assume property (@(posedge clk_i) disable iff (chk_off) !give_i || 32'(count_o) != MaxCredits);
  end else begin : gen_env_assert
    NoTakeEmpty_A :
    assert property (@(posedge clk_i) disable iff (chk_off) !take_i || avail_o);
    NoGiveFull_A :
    assert property (@(posedge clk_i) disable iff (chk_off) !give_i || 32'(count_o) != MaxCredits);
  end

  CountMax_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(count_o) <= MaxCredits);
  Avail_A :
  assert property (@(posedge clk_i) disable iff (chk_off) avail_o == (count_o != '0));
  CountModel_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(count_o) == ref_count_q);

  // All credits taken; all returned after that; a take and a give in one cycle (needs
  // a count strictly between 0 and MaxCredits)
  Empty_C :
  cover property (@(posedge clk_i) disable iff (chk_off) count_o == '0);
  RefilledAfterEmpty_C :
  cover property (@(posedge clk_i) disable iff (chk_off) was_empty_q && 32'(count_o) == MaxCredits);
  if (MaxCredits > 1) begin : gen_cover_both
    TakeGiveTogether_C :
    cover property (@(posedge clk_i) disable iff (chk_off) take_i && give_i);
  end

endmodule

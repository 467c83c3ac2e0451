// amp_inf_adv_chk: checker of the inflate lane's bit-buffer advance, bound by module name
// (amp_inf_bind.sv) to amp_inf_lane. The lane takes the advance of one unit, chosen by the
// controller's registered owner select, instead of an OR of every unit's advance. The
// contracts asserted: the owner select is one-hot, and the advance taken never passes the
// bits the window holds (avail) except at input end, where a token that does not fit still
// advances and ends the job with INPUT_END. Inputs only.
module amp_inf_adv_chk #(
    parameter int unsigned AvailW = 10,
    parameter int unsigned Owners = 5
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [Owners-1:0] owner,
    input logic [       7:0] adv,
    input logic [AvailW-1:0] avail,
    input logic              in_end
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  OwnerOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot(owner));

  AdvanceWithinWindow_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !in_end |-> (AvailW + 1)'(adv) <=
                   (AvailW + 1)'(avail));

  AdvanceAtMost128_A :
  assert property (@(posedge clk_i) disable iff (chk_off) adv <= 8'd128);

endmodule

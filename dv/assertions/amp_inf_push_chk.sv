// amp_inf_push_chk: checker of a FIFO written without back-pressure, bound by module name
// (amp_inf_bind.sv) to the inflate lane's command FIFO (amp_inf_lane) and the copy engine's
// chunk FIFO (amp_copy_engine). Their writers push without looking at wr_ready: the decode
// loop advances only under a registered room compare, the copy engine's C0 only while the
// chunk FIFO holds 2 entries or fewer. The contract asserted: no push while the FIFO is full,
// so no command or chunk is ever lost.
// Inputs only.
module amp_inf_push_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic push,
    input logic ready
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

  NoPushWhenFull_A :
  assert property (@(posedge clk_i) disable iff (chk_off) push |-> ready);

endmodule

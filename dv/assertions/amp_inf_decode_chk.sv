// amp_inf_decode_chk: checker of the command sources of amp_inf_decode, bound by module name
// (amp_inf_bind.sv). The command output has one slot a cycle, taken in the order T2 token,
// stored or context chunk, end marker, and the lower ones are not held: a chunk or end marker
// that met a T2 push would be dropped. The contract asserted: at most one of the three offers
// a command in a cycle (chunks and the end marker come only while the loop and the token
// stages are idle). Inputs only.
module amp_inf_decode_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic t2_push,
    input logic chunk_valid,
    input logic end_valid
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

  OneCommandSource_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      {t2_push, chunk_valid, end_valid}
  ));

endmodule

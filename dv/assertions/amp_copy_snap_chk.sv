// amp_copy_snap_chk: checker of the checksum snapshots of amp_copy_cksum, bound by module name
// (amp_inf_bind.sv). A snapshot that finds the snapshot FIFO full is dropped; the unit rests on
// the FIFO filling only once the write DMA's responses have stopped (after an error response),
// when no later snapshot is wanted. Asserted: after a dropped snapshot no snapshot leaves the
// FIFO until the job's end (the reset input, which the job start drives), so a drop never
// shifts the snapshot that a later response takes. Inputs only.
module amp_copy_snap_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic drop,
    input logic pop
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;
  logic dropped_q;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  always @(posedge clk_i) begin
    if (!rst_ni) dropped_q <= 1'b0;
    else if (drop) dropped_q <= 1'b1;
  end

  NoPopAfterDrop_A :
  assert property (@(posedge clk_i) disable iff (chk_off) dropped_q |-> !pop);

endmodule

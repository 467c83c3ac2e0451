// amp_inf_block_hold: block-boundary hold and step of an inflate lane (amp_dbg_blk_if.lane).
// Function: after a block end, and before the first block of a job, the next block header
//   waits while hold is set and no step is pending; held once every command of the ended block
//   is through the copy engine. An idle lane is held; a step it gets is kept for the first
//   block of its next job (so a job that reaches it runs one block), and a step still unused
//   when hold falls is dropped. doc/units/inflate_lane.rst, "Block-boundary hold".
// Latency: held_o is a function of registers and of the controller's state flags; wait_o
//   holds the block header in the cycle the hold applies.
// Handshakes: step_i is a one-cycle pulse, taken while held_o is high.
module amp_inf_block_hold (
    // Clock and synchronous active-low reset
    input  logic clk_i,
    input  logic rst_ni,
    // Controller: idle, at a block header, a block ended (not the final one), lane drained
    input  logic idle_i,
    input  logic at_header_i,
    input  logic block_end_i,
    input  logic drained_i,
    // Hold and step (amp_dbg_blk_if.lane), held
    input  logic hold_i,
    input  logic step_i,
    output logic held_o,
    // The block header waits this cycle
    output logic wait_o
);

  logic bnd_q;
  logic step_q;

  always_comb begin
    wait_o = bnd_q && hold_i && !step_q;
    held_o = idle_i || (at_header_i && wait_o && drained_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bnd_q  <= 1'b0;
      step_q <= 1'b0;
    end else if (idle_i) begin
      // The next job starts at a block boundary
      bnd_q <= 1'b1;
      if (!hold_i) begin
        step_q <= 1'b0;
      end else if (step_i) begin
        step_q <= 1'b1;
      end
    end else if (at_header_i && !wait_o) begin
      // The header is parsed from this cycle on (or the job ends): the step is used
      bnd_q  <= 1'b0;
      step_q <= 1'b0;
    end else begin
      if (block_end_i) bnd_q <= 1'b1;
      if (!hold_i) begin
        step_q <= 1'b0;
      end else if (step_i && held_o && at_header_i) begin
        step_q <= 1'b1;
      end
    end
  end

endmodule

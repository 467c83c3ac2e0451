// Block-boundary hold of one lane (doc/units/debug_perf.rst, "Halt and step"). While hold is
// high the lane finishes the Deflate block it is in and then starts no new block: a compression
// lane's token buffer accepts no token of the next block, an inflate lane parses no next block
// header. held is high while the lane stands at such a boundary (or is idle) with everything of
// the finished block passed on: for a compression lane, its token buffer stands at the boundary
// and its encoder has coded and issued every block it has taken. A one-cycle step pulse while
// held lets exactly one more block go; held falls while it runs and rises again at its end.
// Dropping hold resumes the lane. busy is high while the lane has a job: running it, or
// standing before one of its blocks (for a compression lane also a segment command waiting at
// the held token buffer); the debug unit steps only a lane that is held and busy. Holding never
// changes what the lane computes, only when.
interface amp_dbg_blk_if (
    input logic clk_i,
    input logic rst_ni
);
  logic hold;  // stop at the next block boundary
  logic step;  // one-cycle pulse: let one block go while held
  logic held;  // standing at a block boundary, or idle
  logic busy;  // has a job (running, or standing before one of its blocks)

  modport ctrl(output hold, output step, input held, input busy);

  modport lane(input hold, input step, output held, output busy);

  modport monitor(input clk_i, input rst_ni, input hold, input step, input held, input busy);
endinterface

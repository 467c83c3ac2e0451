// amp_seg_sched_chk: checker for amp_seg_sched, bound by module name (amp_seg_bind.sv). Checks
// that a lane's match-search command follows the segment the lane took: in the cycle after the
// take, the match-search lane's command is pending exactly when the taken segment's coding is
// not stored (never the coding of another job's pending request), and that the command, once
// offered, stays offered until the unit takes it.
// Inputs only.
module amp_seg_sched_chk #(
    parameter int unsigned NumLanes = 4,
    parameter int unsigned NumUnits = 4,
    parameter int unsigned UnitLane = 1
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic              [NumLanes-1:0]               lane_take,
    input logic              [NumLanes-1:0][NumUnits-1:0] fork_q,
    input logic              [NumLanes-1:0][NumUnits-1:0] seg_ready,
    input amp_pkg::amp_seg_t [NumLanes-1:0]               seg_q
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

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    LaneCmdFollowsSeg_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     lane_take[l] |=>
                     (fork_q[l][UnitLane] == (seg_q[l].huff != amp_pkg::HuffStored)));
    LaneCmdHold_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     fork_q[l][UnitLane] && !seg_ready[l][UnitLane] && !lane_take[l] |=>
                     fork_q[l][UnitLane]);
  end

endmodule

// amp_seg_sched_chk: checker for amp_seg_sched, bound by module name (amp_seg_bind.sv). Checks
// that a lane's match-search command follows the segment the lane took: in the cycle after the
// take, the match-search lane's command is pending exactly when the taken segment's coding is
// not stored (never the coding of another job's pending request), and that the command, once
// offered, stays offered until the unit takes it. Job table: a new multi-segment job enters
// one entry only; the younger job's segment is never dispatched while the older job has a
// segment to dispatch; a whole job is accepted whenever two lanes are free (or one, with no
// segment offered or about to be), and the whole-job class readiness that the queue manager
// picks on is high then too, whether or not a job is presented; at most one lane takes a
// release in a cycle; a read error of a feeder that took a segment of an entry's job stops
// that entry's job in the next cycle.
// Inputs only.
module amp_seg_sched_chk #(
    parameter int unsigned NumLanes   = 4,
    parameter int unsigned NumUnits   = 4,
    parameter int unsigned UnitFeeder = 0,
    parameter int unsigned UnitLane   = 1
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                 [NumLanes-1:0]               lane_take,
    input logic                 [NumLanes-1:0][NumUnits-1:0] fork_q,
    input logic                 [NumLanes-1:0][NumUnits-1:0] seg_ready,
    input amp_pkg::amp_seg_t    [NumLanes-1:0]               seg_q,
    input logic                                              whole_ready,
    input logic                                              job_whole_valid,
    input logic                                              job_valid,
    input amp_pkg::amp_opcode_e                              job_opcode,
    input logic                                              job_ready,
    input logic                 [NumLanes-1:0]               lane_free,
    input logic                                              seg_soon,
    input logic                                              seg_fire,
    input logic                                              seg_young,
    input logic                                              old_want,
    input logic                 [         1:0]               new_valid,
    input logic                 [NumLanes-1:0]               rel_take,
    input logic                 [NumLanes-1:0]               lane_seg,
    input logic                 [NumLanes-1:0]               lane_ent,
    input amp_pkg::amp_err_e    [NumLanes-1:0]               fd_err,
    input logic                 [         1:0]               ent_stop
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

  // The queue manager routes by opcode: only compress jobs reach the compression path
  CompressOnly_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   job_valid |-> job_opcode == amp_pkg::OpCompress);
  NewOneEntry_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(new_valid));
  OlderFirst_A :
  assert property (@(posedge clk_i) disable iff (chk_off) seg_young |-> !old_want);
  WholeNotHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) job_whole_valid && (($countones(
      lane_free
  ) >= 2) || ((lane_free != '0) && !seg_fire && !seg_soon)) |-> job_ready);
  WholeClassReady_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (($countones(
      lane_free
  ) >= 2) || ((lane_free != '0) && !seg_fire && !seg_soon)) |-> whole_ready);
  RelOneLane_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(rel_take));
  TakeOneLane_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $countones(
      lane_take
  ) <= 2 && ((lane_take & ~lane_free) == '0));

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    LaneCmdFollowsSeg_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     lane_take[l] |=>
                     (fork_q[l][UnitLane] == (seg_q[l].huff != amp_pkg::HuffStored)));
    LaneCmdHold_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     fork_q[l][UnitLane] && !seg_ready[l][UnitLane] && !lane_take[l] |=>
                     fork_q[l][UnitLane]);
    // The lane runs a segment of a job-table entry and its feeder has taken the command.
    RdErrStop_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     !lane_free[l] && lane_seg[l] && !fork_q[l][UnitFeeder] &&
                     (fd_err[l] != amp_pkg::ErrNone) |=> ent_stop[lane_ent[l]]);
  end

endmodule

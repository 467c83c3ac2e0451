// amp_dbg_halt_chk: checker of the halt and step control, bound by module name to
// amp_dbg_halt. Steps are one-cycle pulses; a block step goes to one lane at most, and only to
// a lane that was held and busy (standing before a block of its job) in the cycle before,
// while hold is up; the block hold always comes with the dispatch halt; halted is reported
// only while the dispatch is halted.
module amp_dbg_halt_chk #(
    parameter int unsigned NumLanes = 6
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                halt_o,
    input logic                step_o,
    input logic                blk_hold_o,
    input logic [NumLanes-1:0] blk_step_o,
    input logic [NumLanes-1:0] blk_held_i,
    input logic [NumLanes-1:0] blk_busy_i,
    input logic                halted_o
);

  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  logic [NumLanes-1:0] ready_q;

  always @(posedge clk_i) begin
    ready_q <= blk_held_i & blk_busy_i;
  end

  JobStepPulse_A :
  assert property (@(posedge clk_i) disable iff (chk_off) step_o |=> !step_o);
  JobStepWhileHalt_A :
  assert property (@(posedge clk_i) disable iff (chk_off) step_o |-> halt_o);
  BlkStepPulse_A :
  assert property (@(posedge clk_i) disable iff (chk_off) |blk_step_o |=> blk_step_o == '0);
  BlkStepWhileHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off) |blk_step_o |-> blk_hold_o);
  BlkStepOneLane_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(blk_step_o));
  BlkStepToStandingLane_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (blk_step_o & ~ready_q) == '0);
  HoldHaltsDispatch_A :
  assert property (@(posedge clk_i) disable iff (chk_off) blk_hold_o |-> halt_o);
  HaltedWhileHalted_A :
  assert property (@(posedge clk_i) disable iff (chk_off) halted_o |-> halt_o);

endmodule

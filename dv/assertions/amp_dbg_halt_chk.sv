// amp_dbg_halt_chk: checker of the halt and step control, bound by module name to
// amp_dbg_halt. Steps are one-cycle pulses; a block step goes only to a lane that is held
// while hold is up; the dispatch halt and the block hold are never both up; halted is
// reported only while one of them is.
module amp_dbg_halt_chk #(
    parameter int unsigned NumLanes = 6
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                halt_o,
    input logic                step_o,
    input logic                blk_hold_o,
    input logic [NumLanes-1:0] blk_step_o,
    input logic                halted_o
);

  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  JobStepPulse_A :
  assert property (@(posedge clk_i) disable iff (chk_off) step_o |=> !step_o);
  JobStepWhileHalt_A :
  assert property (@(posedge clk_i) disable iff (chk_off) step_o |-> halt_o);
  BlkStepPulse_A :
  assert property (@(posedge clk_i) disable iff (chk_off) |blk_step_o |=> blk_step_o == '0);
  BlkStepWhileHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off) |blk_step_o |-> blk_hold_o);
  HaltOrHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !(halt_o && blk_hold_o));
  HaltedWhileHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) halted_o |-> halt_o || blk_hold_o);

endmodule

// amp_dbg_chk: checker of the debug and performance unit, bound by module name to amp_dbg.
// Register port: one answer per request, only while the request is up, never two in a row.
// Trace ring requester: command and data valid are held until ready with stable payload.
// Halt: the unit reports halted only while it holds the dispatch or the lanes. Inputs only.
module amp_dbg_chk (
    input logic        clk_i,
    input logic        rst_ni,
    // Register port
    input logic        csr_req_valid,
    input logic        csr_rsp_valid,
    // Trace ring requester
    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic [47:0] cmd_addr,
    input logic        dat_valid,
    input logic        dat_ready,
    input logic        dat_last,
    // Halt
    input logic        halt_o,
    input logic        blk_hold,
    input logic        halted_o
);

  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  CsrRspWithReq_A :
  assert property (@(posedge clk_i) disable iff (chk_off) csr_rsp_valid |-> csr_req_valid);
  CsrRspPulse_A :
  assert property (@(posedge clk_i) disable iff (chk_off) csr_rsp_valid |=> !csr_rsp_valid);
  CmdHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_addr
  ));
  DatHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
      dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_last
  ));
  CmdDatApart_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !(cmd_valid && dat_valid));
  HaltedHolds_A :
  assert property (@(posedge clk_i) disable iff (chk_off) halted_o |-> halt_o || blk_hold);

endmodule

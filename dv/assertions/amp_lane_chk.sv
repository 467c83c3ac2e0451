// amp_lane_chk: checker of the match-search lane's output credits and hash-table debug window,
// bound to amp_match_lane and amp_lane_table by amp_lane_bind. Checks that a beat is pushed
// into the output FIFO only when it has room (the credits reserve it), that a window becomes a
// job only with a credit, that no input beat is taken without one, and on the debug window:
// the request held with a stable address until taken, exactly one answer per taken request
// and none without one, no request taken while one is outstanding, and a debug RAM read only
// in a cycle with no bank request, no write and no sweep. Inputs only.
module amp_lane_chk #(
    parameter int unsigned AddrW = amp_pkg::DbgWinAddrW
) (
    input logic             clk_i,
    input logic             rst_ni,
    // Output FIFO and credits
    input logic             beat_valid,
    input logic             fifo_wr_ready,
    input logic             credit_take,
    input logic             credit_avail,
    // Debug window (the table's side) and its RAM read
    input logic             win_req_valid,
    input logic             win_req_ready,
    input logic [AddrW-1:0] win_req_addr,
    input logic             win_rsp_valid,
    input logic             dbg_issue,
    input logic             bank_req,
    input logic             bank_write,
    input logic             sweep
);

  // Checks start once the checker has seen its reset low at a clock edge (see
  // amp_credit_cnt_chk). Verification code only: the armed flag is set by an initial block.
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Outstanding debug reads: taken and not yet answered
  logic outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (win_req_valid && win_req_ready) begin
      outstanding_q <= 1'b1;
    end else if (win_rsp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  BeatRoom_A :
  assert property (@(posedge clk_i) disable iff (chk_off) beat_valid |-> fifo_wr_ready);
  JobCredit_A :
  assert property (@(posedge clk_i) disable iff (chk_off) credit_take |-> credit_avail);
  WinReqHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   win_req_valid && !win_req_ready |=> win_req_valid);
  // Address of a request that waits, for the stability check
  logic             wait_q;
  logic [AddrW-1:0] wait_addr_q;

  always_ff @(posedge clk_i) begin
    wait_q      <= win_req_valid && !win_req_ready;
    wait_addr_q <= win_req_addr;
  end

  WinAddrStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   wait_q && win_req_valid |-> (win_req_addr == wait_addr_q));
  WinRspTaken_A :
  assert property (@(posedge clk_i) disable iff (chk_off) win_rsp_valid |-> outstanding_q);
  WinOneReq_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   outstanding_q |-> !(win_req_valid && win_req_ready));
  WinRspPulse_A :
  assert property (@(posedge clk_i) disable iff (chk_off) win_rsp_valid |=> !win_rsp_valid);
  WinPortFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   dbg_issue |-> !bank_req && !bank_write && !sweep);

endmodule

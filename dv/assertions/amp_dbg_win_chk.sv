// amp_dbg_win_chk: checker of the debug window's requester side, bound by module name to
// amp_dbg_win. Every port per amp_dbg_win_if: req_valid held with a stable address until
// req_ready; at most one port requests, and none while a read is outstanding; rsp_valid only
// on the port with a read outstanding, from the cycle after its request was taken.
module amp_dbg_win_chk #(
    parameter int unsigned NumPorts = 14,
    parameter int unsigned AddrW    = 24
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumPorts-1:0] req_valid_o,
    input logic [NumPorts-1:0] req_ready_i,
    input logic [   AddrW-1:0] req_addr_o,
    input logic [NumPorts-1:0] rsp_valid_i
);

  logic                chk_armed_q;
  logic                chk_off;
  logic [NumPorts-1:0] chk_pending_q;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Reads taken and not answered yet, per port
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      chk_pending_q <= '0;
    end else begin
      chk_pending_q <= (chk_pending_q & ~rsp_valid_i) | (req_valid_o & req_ready_i);
    end
  end

  ReqOneHot_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(req_valid_o));
  ReqAddrHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) |(req_valid_o & ~req_ready_i) |=> $stable(
      req_addr_o
  ));
  ReqNotWhilePending_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !(|chk_pending_q && |req_valid_o));
  RspOnlyPending_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (rsp_valid_i & ~chk_pending_q) == '0);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    ReqHeld_A :
    assert property (@(posedge clk_i) disable iff (chk_off)
        req_valid_o[p] && !req_ready_i[p] |=> req_valid_o[p]);
  end

endmodule

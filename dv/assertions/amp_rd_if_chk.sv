// amp_rd_if_chk: protocol checker of one read-DMA requester port (amp_rd_if), flat inputs.
// Requester side: req_valid held until req_ready with address and length stable, length at
// least 1. DMA side: rsp_valid held until rsp_ready with a stable beat, except that an abort
// pulse may clear the beat in the next cycle; rsp_bytes is DataW / 8 on every beat but the
// last and never above it; an error beat is the last beat of its range and carries no bytes;
// no beat is offered while idle is high; valid, ready, abort and idle are known out of reset.
// Inputs only.
module amp_rd_if_chk #(
    parameter  int unsigned DataW  = 256,
    parameter  int unsigned AddrW  = 48,
    parameter  int unsigned LenW   = 32,
    localparam int unsigned Bytes  = DataW / 8,
    localparam int unsigned BytesW = $clog2(Bytes + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    // Request
    input logic              req_valid,
    input logic              req_ready,
    input logic [ AddrW-1:0] req_addr,
    input logic [  LenW-1:0] req_len,
    // Data return
    input logic              rsp_valid,
    input logic              rsp_ready,
    input logic [ DataW-1:0] rsp_data,
    input logic [BytesW-1:0] rsp_bytes,
    input logic              rsp_last,
    input logic [       1:0] rsp_err,
    // Cancellation
    input logic              abort,
    input logic              idle
);

  if (DataW % 8 != 0 || Bytes < 2) begin : gen_param_check
    initial $fatal(1, "amp_rd_if_chk: data width %0d not supported", DataW);
  end

  ReqValidHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid && !req_ready |=> req_valid);
  ReqStable_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid && !req_ready |=> $stable(
      {req_addr, req_len}
  ));
  ReqLen_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> req_len != '0);

  RspValidHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid && !rsp_ready && !abort |=> rsp_valid);
  RspStable_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid && !rsp_ready && !abort |=> $stable(
      {rsp_data, rsp_bytes, rsp_last, rsp_err}
  ));
  RspBytes_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid |-> 32'(rsp_bytes) <= Bytes && (rsp_last || 32'(rsp_bytes) == Bytes));
  RspErrLast_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid && rsp_err != 2'b00 |-> rsp_last && rsp_bytes == '0);
  RspDataBytes_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid && rsp_err == 2'b00 |-> rsp_bytes != '0);
  IdleNoBeat_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle |-> !rsp_valid);
  Known_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid, req_ready, rsp_valid, rsp_ready, abort, idle}
  ));

  // Cover points: a stalled beat, an error beat, an abort with a beat offered
  RspStall_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid && !rsp_ready);
  RspErr_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid && rsp_err != 2'b00);
  AbortBeat_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && rsp_valid);

endmodule

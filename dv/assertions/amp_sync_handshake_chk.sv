// amp_sync_handshake_chk: checker for amp_sync_handshake, bound by module name.
// Source side: request valid and data held until accepted, at most one transfer outstanding,
// one response pulse per request carrying the response given on the destination side.
// Destination side: request valid and data held until the response pulse, response only
// with a request, the request data equal to the data accepted on the source side, and one
// destination transfer per source request. Inputs only; the two domains are checked on
// their own clocks and resets.
module amp_sync_handshake_chk #(
    parameter int unsigned ReqWidth = 32,
    parameter int unsigned RspWidth = 32
) (
    input logic                src_clk_i,
    input logic                src_rst_ni,
    input logic                src_req_valid_i,
    input logic                src_req_ready_o,
    input logic [ReqWidth-1:0] src_req_data_i,
    input logic                src_rsp_valid_o,
    input logic [RspWidth-1:0] src_rsp_data_o,
    input logic                dst_clk_i,
    input logic                dst_rst_ni,
    input logic                dst_req_valid_o,
    input logic [ReqWidth-1:0] dst_req_data_o,
    input logic                dst_rsp_valid_i,
    input logic [RspWidth-1:0] dst_rsp_data_i
);

  // Checks start once the checker has seen its reset low at a clock edge: out of random
  // initial state a reset that comes from a synchronizer may read high before its first
  // clock edge, while the reference state here is not yet reset. (Verification code only:
  // the armed flag is the one value set by an initial block.)
  logic src_chk_armed_q;
  logic src_chk_off;

  initial src_chk_armed_q = 1'b0;

  always @(posedge src_clk_i) begin
    if (!src_rst_ni) src_chk_armed_q <= 1'b1;
  end

  assign src_chk_off = !src_rst_ni || !src_chk_armed_q;

  logic dst_chk_armed_q;
  logic dst_chk_off;

  initial dst_chk_armed_q = 1'b0;

  always @(posedge dst_clk_i) begin
    if (!dst_rst_ni) dst_chk_armed_q <= 1'b1;
  end

  assign dst_chk_off = !dst_rst_ni || !dst_chk_armed_q;


  logic                src_req_fire;
  logic                src_outstanding_q;
  logic [ReqWidth-1:0] src_last_req_q;
  logic [        31:0] src_req_cnt_q;
  logic [        31:0] src_rsp_cnt_q;
  logic [RspWidth-1:0] dst_last_rsp_q;
  logic [        31:0] dst_rsp_cnt_q;

  assign src_req_fire = src_req_valid_i && src_req_ready_o;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_outstanding_q <= 1'b0;
      src_req_cnt_q     <= '0;
      src_rsp_cnt_q     <= '0;
    end else begin
      if (src_req_fire) begin
        src_outstanding_q <= 1'b1;
        src_req_cnt_q     <= src_req_cnt_q + 1;
      end else if (src_rsp_valid_o) begin
        src_outstanding_q <= 1'b0;
      end
      if (src_rsp_valid_o) src_rsp_cnt_q <= src_rsp_cnt_q + 1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_req_fire) src_last_req_q <= src_req_data_i;
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_rsp_cnt_q <= '0;
    end else if (dst_rsp_valid_i) begin
      dst_rsp_cnt_q <= dst_rsp_cnt_q + 1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_rsp_valid_i) dst_last_rsp_q <= dst_rsp_data_i;
  end

  // Source domain
  SrcReqHeld_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_req_valid_i && !src_req_ready_o |=> src_req_valid_i);
  SrcReqStable_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_req_valid_i && !src_req_ready_o |=> $stable(
      src_req_data_i
  ));
  SrcOneOutstanding_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_req_fire |-> !src_outstanding_q);
  SrcRspOutstanding_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_rsp_valid_o |-> src_outstanding_q);
  SrcRspPulse_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_rsp_valid_o |=> !src_rsp_valid_o);
  SrcRspData_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_rsp_valid_o |-> src_rsp_data_o == dst_last_rsp_q);
  SrcRspCount_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off)
    src_rsp_valid_o |-> dst_rsp_cnt_q == src_rsp_cnt_q + 1);

  // Destination domain
  DstReqHeld_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_req_valid_o && !dst_rsp_valid_i |=> dst_req_valid_o);
  DstReqStable_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_req_valid_o && !dst_rsp_valid_i |=> $stable(
      dst_req_data_o
  ));
  DstRspWithReq_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_rsp_valid_i |-> dst_req_valid_o);
  DstRspPulse_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_rsp_valid_i |=> !dst_rsp_valid_i);
  DstReqData_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_req_valid_o |-> dst_req_data_o == src_last_req_q);
  DstRspCount_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_rsp_valid_i |-> dst_rsp_cnt_q + 1 == src_req_cnt_q);

endmodule

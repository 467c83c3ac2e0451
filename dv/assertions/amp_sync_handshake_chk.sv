// amp_sync_handshake_chk: checker for amp_sync_handshake, bound by module name.
// Source side: request valid and data held until accepted, at most one transfer outstanding,
// one response pulse per request; a response without the abort flag carries the answer the
// destination gave to that same request. Destination side: request valid and data held until
// the response pulse (unless the source has reset meanwhile), response only with a request
// (or to a request whose source has reset), the request data equal to the latest data
// accepted on the source side, and no request presented twice (no replay), across resets of
// either side alone. The two domains are checked on their own clocks and resets; the request
// numbers that link them are cleared only by a reset of both sides together. Inputs only.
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
    input logic                src_rsp_abort_o,
    input logic                dst_clk_i,
    input logic                dst_rst_ni,
    input logic                dst_req_valid_o,
    input logic [ReqWidth-1:0] dst_req_data_o,
    input logic                dst_rsp_valid_i,
    input logic [RspWidth-1:0] dst_rsp_data_i
);

  // Checks start once the checker has seen its reset low at a clock edge: out of random
  // initial state a reset that comes from a synchronizer may read high before its first
  // clock edge, while the reference state here is not yet reset. The checks that link the
  // two sides wait for a reset of both together. (Verification code only: the armed flags
  // are the values set by an initial block.)
  logic src_chk_armed_q;
  logic src_chk_off;
  logic dst_chk_armed_q;
  logic dst_chk_off;
  logic joint_rst;
  logic src_joint_armed_q;
  logic dst_joint_armed_q;

  initial src_chk_armed_q = 1'b0;
  initial dst_chk_armed_q = 1'b0;
  initial src_joint_armed_q = 1'b0;
  initial dst_joint_armed_q = 1'b0;

  assign joint_rst = !src_rst_ni && !dst_rst_ni;

  always @(posedge src_clk_i) begin
    if (!src_rst_ni) src_chk_armed_q <= 1'b1;
    if (joint_rst) src_joint_armed_q <= 1'b1;
  end

  always @(posedge dst_clk_i) begin
    if (!dst_rst_ni) dst_chk_armed_q <= 1'b1;
    if (joint_rst) dst_joint_armed_q <= 1'b1;
  end

  assign src_chk_off = !src_rst_ni || !src_chk_armed_q;
  assign dst_chk_off = !dst_rst_ni || !dst_chk_armed_q;

  logic                src_req_fire;
  logic                src_outstanding_q;
  logic [ReqWidth-1:0] src_last_req_q;
  logic [        31:0] src_req_cnt_q;
  logic                dst_valid_prev_q;
  logic                dst_present;
  logic                dst_fire;
  logic [        31:0] dst_last_idx_q;
  logic [        31:0] dst_ans_idx_q;
  logic [RspWidth-1:0] dst_last_rsp_q;
  logic                dst_src_rst_seen_q;

  assign src_req_fire = src_req_valid_i && src_req_ready_o;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_outstanding_q <= 1'b0;
    end else if (src_req_fire) begin
      src_outstanding_q <= 1'b1;
    end else if (src_rsp_valid_o) begin
      src_outstanding_q <= 1'b0;
    end
  end

  // Requests accepted, numbered from 1; kept across a reset of one side.
  always_ff @(posedge src_clk_i) begin
    if (joint_rst) begin
      src_req_cnt_q <= '0;
    end else if (src_req_fire && src_rst_ni) begin
      src_req_cnt_q <= src_req_cnt_q + 1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_req_fire) src_last_req_q <= src_req_data_i;
  end

  // A presentation starts when dst_req_valid_o rises; it is the latest accepted request.
  assign dst_present = dst_req_valid_o && !dst_valid_prev_q;
  assign dst_fire    = dst_req_valid_o && dst_rsp_valid_i;

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_valid_prev_q <= 1'b0;
    end else begin
      dst_valid_prev_q <= dst_req_valid_o && !dst_rsp_valid_i;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (joint_rst) begin
      dst_last_idx_q <= '0;
      dst_ans_idx_q  <= '0;
    end else if (dst_rst_ni) begin
      if (dst_present) dst_last_idx_q <= src_req_cnt_q;
      if (dst_fire) dst_ans_idx_q <= dst_present ? src_req_cnt_q : dst_last_idx_q;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_fire) dst_last_rsp_q <= dst_rsp_data_i;
  end

  // The source has reset since the destination's last answer: the request in flight may fall.
  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_src_rst_seen_q <= 1'b0;
    end else if (!src_rst_ni) begin
      dst_src_rst_seen_q <= 1'b1;
    end else if (dst_rsp_valid_i) begin
      dst_src_rst_seen_q <= 1'b0;
    end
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
  // A response is the answer to the request it returns for, or an abort.
  SrcRspData_A :
  assert property (@(posedge src_clk_i) disable iff (src_chk_off || !src_joint_armed_q)
    src_rsp_valid_o && !src_rsp_abort_o |-> src_rsp_data_o == dst_last_rsp_q &&
        dst_ans_idx_q == src_req_cnt_q);

  // Destination domain
  DstReqHeld_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off || dst_src_rst_seen_q ||
      !src_rst_ni)
    dst_req_valid_o && !dst_rsp_valid_i |=> dst_req_valid_o);
  DstReqStable_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off || dst_src_rst_seen_q ||
      !src_rst_ni)
    dst_req_valid_o && !dst_rsp_valid_i |=> $stable(
      dst_req_data_o
  ));
  DstRspWithReq_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_rsp_valid_i |-> dst_req_valid_o || dst_src_rst_seen_q);
  DstRspPulse_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_rsp_valid_i |=> !dst_rsp_valid_i);
  DstReqData_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off)
    dst_req_valid_o |-> dst_req_data_o == src_last_req_q);
  // No replay: each presentation is of a request accepted after the last one presented.
  DstNoReplay_A :
  assert property (@(posedge dst_clk_i) disable iff (dst_chk_off || !dst_joint_armed_q)
    dst_present |-> src_req_cnt_q != dst_last_idx_q);

endmodule

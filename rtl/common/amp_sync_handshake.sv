// amp_sync_handshake: four-phase request/acknowledge crossing with request and response data.
// Function: a request accepted on the source side raises src_req_q, which reaches the
//   destination through an amp_sync_2ff; the destination presents it on dst_req_valid_o until
//   dst_rsp_valid_i, then captures the response and raises dst_ack_q, which returns through a
//   second amp_sync_2ff. The source captures the response, pulses src_rsp_valid_o and lowers
//   its request; the destination lowers its acknowledge; the source waits for that before it
//   accepts the next request. One transfer at a time, as the register interface needs.
// Latency: 2 to 3 dst_clk_i cycles from accept to dst_req_valid_o, and 3 to 4 src_clk_i
//   cycles from dst_rsp_valid_i to src_rsp_valid_o; the return to zero adds 2 to 3 per side.
// Handshakes: src_req_valid_i/src_req_ready_o valid/ready; src_rsp_valid_o one-cycle pulse,
//   with src_rsp_abort_o; dst_req_valid_o held until the one-cycle dst_rsp_valid_i, except
//   after a source reset, which lowers it: the answer that then still comes is dropped (below).
// Resets: either side may reset alone. A request that is high when the destination leaves
//   reset is answered with src_rsp_abort_o and never presented, so a destination reset neither
//   replays nor answers an access with another's response. After a source reset the source
//   waits for the acknowledge to fall before its first request; the destination drops the
//   answer of a request whose source went away and presents nothing until that answer is in.
// Hazards: the payloads cross as plain register outputs without synchronizers: each payload
//   register is written before its control flop toggles and held until the other side has
//   seen the toggle through two flops. The timing constraints bound these paths (max delay).
module amp_sync_handshake #(
    parameter int unsigned ReqWidth = 32,
    parameter int unsigned RspWidth = 32
) (
    // Source domain: request in, response out
    input  logic                src_clk_i,
    input  logic                src_rst_ni,
    input  logic                src_req_valid_i,
    output logic                src_req_ready_o,
    input  logic [ReqWidth-1:0] src_req_data_i,
    output logic                src_rsp_valid_o,
    output logic [RspWidth-1:0] src_rsp_data_o,
    output logic                src_rsp_abort_o,
    // Destination domain: request out, response in
    input  logic                dst_clk_i,
    input  logic                dst_rst_ni,
    output logic                dst_req_valid_o,
    output logic [ReqWidth-1:0] dst_req_data_o,
    input  logic                dst_rsp_valid_i,
    input  logic [RspWidth-1:0] dst_rsp_data_i
);

  // Cycles after a reset before a synchronizer output reflects the other side: the chain
  // flops reset to 0 and refill in Stages cycles.
  localparam int unsigned SyncStages = 2;
  localparam int unsigned SettleCycles = SyncStages + 1;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  if (ReqWidth < 1 || RspWidth < 1) begin : gen_check_width
    $fatal(1, "amp_sync_handshake: ReqWidth and RspWidth must be at least 1");
  end

  typedef enum logic [1:0] {
    SrcSettle,
    SrcIdle,
    SrcReq,
    SrcAckLow
  } src_state_e;

  src_state_e                src_state_q;
  src_state_e                src_state_d;
  logic       [ SettleW-1:0] src_settle_q;
  logic                      src_settled;
  logic                      src_req_q;
  logic                      src_req_d;
  logic                      src_rsp_valid_q;
  logic                      src_ack_sync;
  logic       [ReqWidth-1:0] src_req_data_q;
  logic       [  RspWidth:0] src_rsp_data_q;
  logic                      src_req_fire;
  logic                      src_rsp_fire;
  logic                      dst_req_sync;
  logic       [ SettleW-1:0] dst_settle_q;
  logic                      dst_settled;
  logic                      dst_armed_q;
  logic                      dst_armed_d;
  logic                      dst_orphan_q;
  logic                      dst_orphan_d;
  logic                      dst_taken_q;
  logic                      dst_taken_d;
  logic                      dst_abort;
  logic                      dst_ack_q;
  logic                      dst_ack_d;
  logic       [  RspWidth:0] dst_rsp_data_q;
  logic                      dst_rsp_fire;

  // ---------------------------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------------------------
  // Settle counter: after a source reset the acknowledge synchronizer reads 0 until it has
  // refilled, whatever the destination's acknowledge is.
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_settle_q <= '0;
    end else if (!src_settled) begin
      src_settle_q <= src_settle_q + 1'b1;
    end
  end

  assign src_settled = (src_settle_q == SettleW'(SettleCycles));

  always_comb begin
    src_state_d = src_state_q;
    unique case (src_state_q)
      // After reset: wait for the synchronizer, then for the acknowledge to be low
      SrcSettle: begin
        if (src_settled) src_state_d = SrcAckLow;
      end
      // No transfer: accept a request
      SrcIdle: begin
        if (src_req_valid_i) src_state_d = SrcReq;
      end
      // Request raised: wait for the acknowledge
      SrcReq: begin
        if (src_ack_sync) src_state_d = SrcAckLow;
      end
      // Request lowered: wait for the acknowledge to fall before the next transfer
      SrcAckLow: begin
        if (!src_ack_sync) src_state_d = SrcIdle;
      end
      default: src_state_d = SrcIdle;
    endcase
  end

  always_comb begin
    src_req_ready_o = (src_state_q == SrcIdle);
    src_req_fire    = src_req_valid_i && src_req_ready_o;
    src_rsp_fire    = (src_state_q == SrcReq) && src_ack_sync;
    src_req_d       = (src_state_d == SrcReq);
  end

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_state_q <= SrcSettle;
    end else begin
      src_state_q <= src_state_d;
    end
  end

  // Request payload: written on accept, then held until the next accept, which comes only
  // after the destination has lowered its acknowledge and so no longer reads it.
  always_ff @(posedge src_clk_i) begin
    if (src_req_fire) src_req_data_q <= src_req_data_i;
  end

  // Response payload and abort flag, captured from the destination register once the
  // acknowledge has passed the synchronizer (the register was written at least two source
  // cycles before).
  always_ff @(posedge src_clk_i) begin
    if (src_rsp_fire) src_rsp_data_q <= dst_rsp_data_q;
  end

  // The request level has its own flop so that the synchronizer sees a glitch-free signal.
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
    end
  end

  // The response pulse is delayed by one cycle to line up with the captured response.
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_rsp_valid_q <= 1'b0;
    end else begin
      src_rsp_valid_q <= src_rsp_fire;
    end
  end

  amp_sync_2ff #(
      .Width (1),
      .Stages(SyncStages)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  amp_sync_2ff #(
      .Width (1),
      .Stages(SyncStages)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_settle_q <= '0;
    end else if (!dst_settled) begin
      dst_settle_q <= dst_settle_q + 1'b1;
    end
  end

  assign dst_settled = (dst_settle_q == SettleW'(SettleCycles));

  // Armed: the request has been seen low since the destination's reset. A request already high
  // then may have been served before the reset: it is acknowledged with the abort flag and not
  // presented. Taken: the consumer holds the presented request (it samples it in the first
  // cycle and answers once). Orphan: the request fell while taken (source reset); the answer
  // still comes and is dropped, and no request is presented before it.
  always_comb begin
    dst_abort       = dst_settled && !dst_armed_q && dst_req_sync && !dst_ack_q;
    dst_req_valid_o = dst_armed_q && dst_req_sync && !dst_ack_q && !dst_orphan_q;
    dst_rsp_fire    = dst_req_valid_o && dst_rsp_valid_i;
  end

  always_comb begin
    dst_armed_d = dst_armed_q;
    if (dst_settled && !dst_req_sync) dst_armed_d = 1'b1;
    dst_taken_d = dst_taken_q;
    if (dst_rsp_valid_i) begin
      dst_taken_d = 1'b0;
    end else if (dst_req_valid_o) begin
      dst_taken_d = 1'b1;
    end
    dst_orphan_d = dst_orphan_q;
    if (dst_rsp_valid_i) begin
      dst_orphan_d = 1'b0;
    end else if (dst_taken_q && !dst_req_sync) begin
      dst_orphan_d = 1'b1;
    end
    dst_ack_d = dst_ack_q;
    if (dst_rsp_fire || dst_abort) begin
      dst_ack_d = 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_d = 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_armed_q  <= 1'b0;
      dst_taken_q  <= 1'b0;
      dst_orphan_q <= 1'b0;
      dst_ack_q    <= 1'b0;
    end else begin
      dst_armed_q  <= dst_armed_d;
      dst_taken_q  <= dst_taken_d;
      dst_orphan_q <= dst_orphan_d;
      dst_ack_q    <= dst_ack_d;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_rsp_fire || dst_abort) begin
      dst_rsp_data_q <= {dst_abort, dst_abort ? RspWidth'(0) : dst_rsp_data_i};
    end
  end

  assign dst_req_data_o  = src_req_data_q;
  assign src_rsp_valid_o = src_rsp_valid_q;
  assign src_rsp_data_o  = src_rsp_data_q[RspWidth-1:0];
  assign src_rsp_abort_o = src_rsp_data_q[RspWidth];

endmodule

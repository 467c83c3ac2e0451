// amp_gather_chk: checker of one source-gather translator (amp_gather), bound by module name.
// Both amp_rd_if sides: valid held until ready with a stable payload (an abort may clear
// them), no zero-length request downstream, full beats but the last to the requester, an
// error beat last and empty, no beat to the requester in the cycle after an abort or while
// idle. Order FIFO: pushed only with room, popped only when holding a record; no downstream
// beat reaches the translator without a record for it. Entry buffer: written only with room
// (the reservation holds), reserved beats within the buffer, beats in flight within the
// reserved ones. Inputs only.
module amp_gather_chk #(
    parameter  int unsigned DataW    = 256,
    parameter  int unsigned EntBeats = 8,
    localparam int unsigned BeatCntW = $clog2(EntBeats + 1) + 1,
    localparam int unsigned Bytes    = DataW / 8,
    localparam int unsigned BytesW   = $clog2(Bytes + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                bypass,
    // Requester side
    input logic                up_abort,
    input logic                up_idle,
    input logic                up_rsp_valid,
    input logic                up_rsp_ready,
    input logic [   DataW-1:0] up_rsp_data,
    input logic [  BytesW-1:0] up_rsp_bytes,
    input logic                up_rsp_last,
    input logic [         1:0] up_rsp_err,
    // Read-DMA side
    input logic                dn_req_valid,
    input logic                dn_req_ready,
    input logic [        47:0] dn_req_addr,
    input logic [        31:0] dn_req_len,
    input logic                dn_rsp_valid,
    // Order FIFO and entry buffer
    input logic                ord_wr_valid,
    input logic                ord_wr_ready,
    input logic                ord_pop,
    input logic                ord_valid,
    input logic                ent_wr,
    input logic                ent_wr_ready,
    input logic [BeatCntW-1:0] committed,
    input logic [BeatCntW-1:0] lbeats_out
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state). Verification code only: the armed flag is the one value set by an initial block.
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  UpRspHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    up_rsp_valid && !up_rsp_ready && !up_abort |=> up_rsp_valid);
  UpRspStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    up_rsp_valid && !up_rsp_ready && !up_abort |=> $stable(
      {up_rsp_data, up_rsp_bytes, up_rsp_last, up_rsp_err}
  ));
  UpRspBytes_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    up_rsp_valid |-> 32'(up_rsp_bytes) <= Bytes && (up_rsp_last || 32'(up_rsp_bytes) == Bytes));
  UpRspErr_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    up_rsp_valid && up_rsp_err != 2'b00 |-> up_rsp_last && up_rsp_bytes == '0);
  UpNoRspAfterAbort_A :
  assert property (@(posedge clk_i) disable iff (chk_off) up_abort |=> !up_rsp_valid);
  UpNoRspIdle_A :
  assert property (@(posedge clk_i) disable iff (chk_off) up_idle |-> !up_rsp_valid);

  DnReqHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    !bypass && dn_req_valid && !dn_req_ready && !up_abort |=> dn_req_valid);
  DnReqStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    !bypass && dn_req_valid && !dn_req_ready && !up_abort |=> $stable(
      {dn_req_addr, dn_req_len}
  ));
  DnReqLen_A :
  assert property (@(posedge clk_i) disable iff (chk_off) dn_req_valid |-> dn_req_len != '0);
  DnRspHasRecord_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !bypass && dn_rsp_valid |-> ord_valid);

  OrdPush_A :
  assert property (@(posedge clk_i) disable iff (chk_off) ord_wr_valid |-> ord_wr_ready);
  OrdPop_A :
  assert property (@(posedge clk_i) disable iff (chk_off) ord_pop |-> ord_valid);

  EntWrite_A :
  assert property (@(posedge clk_i) disable iff (chk_off) ent_wr |-> ent_wr_ready);
  EntReserved_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(committed) <= EntBeats);
  EntInFlight_A :
  assert property (@(posedge clk_i) disable iff (chk_off) lbeats_out <= committed);

endmodule

// amp_qm_ring_chk: checker for the ring-word port of amp_qm_ring, bound by module name to its
// internal signals. At most one op is granted a cycle; the held head advance is never
// overwritten; register-stage writes, doorbells and abort starts come only with a register op
// in O1, of its queue; the reset sweep runs alone; waiting requests hold their queue; a
// register request is granted within RegWaitMax cycles. A shadow copy of the ring words,
// updated by every RAM write, checks the word each op sees (RAM plus forwarding) and the
// non-empty flags. Inputs only.
module amp_qm_ring_chk #(
    parameter int unsigned NumQueues  = 64,
    parameter int unsigned QIdxW      = 6,
    parameter int unsigned WordW      = 76,
    parameter int unsigned RegWaitMax = 24
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 init_i,
    input logic                 rew_gnt,
    input logic                 adv_gnt,
    input logic                 fetch_gnt,
    input logic                 reg_gnt,
    input logic                 adv_pend_q,
    input logic                 adv_valid_i,
    input logic [          1:0] o1_op_q,
    input logic [    QIdxW-1:0] o1_queue_q,
    input logic [    WordW-1:0] o1_word,
    input logic                 wr_en,
    input logic [    QIdxW-1:0] wr_addr,
    input logic [    WordW-1:0] wr_word,
    input logic                 reg_wr_base_lo_i,
    input logic                 reg_wr_base_hi_i,
    input logic                 reg_wr_size_i,
    input logic                 db_valid_i,
    input logic [    QIdxW-1:0] db_queue_i,
    input logic                 abort_start_valid_i,
    input logic [    QIdxW-1:0] abort_start_queue_i,
    input logic                 fetch_req_i,
    input logic [    QIdxW-1:0] fetch_queue_i,
    input logic                 reg_req_i,
    input logic [    QIdxW-1:0] reg_queue_i,
    input logic [NumQueues-1:0] nonempty_q
);

  // O1 op encodings of amp_qm_ring.
  localparam logic [1:0] OpNone = 2'd0;
  localparam logic [1:0] OpReg = 2'd1;
  // Head and tail: the two low 15-bit fields of the word.
  localparam int unsigned IdxW = 15;

  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Shadow words, written like the RAM; known once the reset sweep has written every word.
  logic [    WordW-1:0] shadow_q       [NumQueues];
  logic [NumQueues-1:0] shadow_known_q;
  logic [NumQueues-1:0] ne_ok;
  logic                 reg_stage_wr;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_known_q <= '0;
    end else if (wr_en) begin
      shadow_q[wr_addr]       <= wr_word;
      shadow_known_q[wr_addr] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      ne_ok[q] = !shadow_known_q[q] ||
                 (nonempty_q[q] == (shadow_q[q][2*IdxW-1:IdxW] != shadow_q[q][IdxW-1:0]));
    end
    reg_stage_wr = reg_wr_base_lo_i || reg_wr_base_hi_i || reg_wr_size_i || db_valid_i ||
                   abort_start_valid_i;
  end

  OneGrant_A :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      {rew_gnt, adv_gnt, fetch_gnt, reg_gnt}
  ));
  AdvHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_valid_i |-> !adv_pend_q);
  RegStageOp_A :
  assert property (@(posedge clk_i) disable iff (chk_off) reg_stage_wr |-> o1_op_q == OpReg);
  DoorbellQueue_A :
  assert property (@(posedge clk_i) disable iff (chk_off) db_valid_i |-> db_queue_i == o1_queue_q);
  AbortQueue_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    abort_start_valid_i |-> abort_start_queue_i == o1_queue_q);
  SweepAlone_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    init_i |-> o1_op_q == OpNone && !(rew_gnt || adv_gnt || fetch_gnt || reg_gnt));
  FetchReqHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    fetch_req_i && !fetch_gnt |=> fetch_req_i && $stable(
      fetch_queue_i
  ));
  RegReqHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    reg_req_i && !reg_gnt |=> reg_req_i && $stable(
      reg_queue_i
  ));
  RegNoStarve_A :
  assert property (@(posedge clk_i) disable iff (chk_off) reg_req_i |-> ##[0:RegWaitMax] reg_gnt);
  WordSeen_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    o1_op_q != OpNone && shadow_known_q[o1_queue_q] |-> o1_word == shadow_q[o1_queue_q]);
  NonEmpty_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &ne_ok);

  RegWaited_C :
  cover property (@(posedge clk_i) disable iff (chk_off) reg_req_i && !reg_gnt);
  Forwarded_C :
  cover property (@(posedge clk_i) disable iff (chk_off) o1_op_q != OpNone && $past(
      wr_en
  ) && $past(
      wr_addr
  ) == o1_queue_q);

endmodule

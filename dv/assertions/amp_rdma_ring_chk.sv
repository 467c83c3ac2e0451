// amp_rdma_ring_chk: checker for the replay ring of amp_rdma_align, bound by module name to
// its internal signals. The slots in use never exceed the ring; the replay pointer lies
// between the head and the tail; a grant only meets an offer, and a new beat is offered only
// while allowed; nothing is offered while the abort state drains; every ID release is
// announced by the registered hold of the order logic's drops; a replay of the head starts
// only with the response register empty, and that head beat is taken when it lands.
// Inputs only.
module amp_rdma_ring_chk #(
    parameter int unsigned PtrW      = 3,
    parameter int unsigned RingDepth = 4
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            flush_i,
    input logic [PtrW-1:0] head_q,
    input logic [PtrW-1:0] tail_q,
    input logic [PtrW-1:0] replay_q,
    input logic            new_ok_o,
    input logic            new_req_i,
    input logic            rd_req_o,
    input logic            rd_grant_i,
    input logic            replaying,
    input logic            in_valid,
    input logic            pop,
    input logic            rel_o,
    input logic            rel_hold_o,
    input logic            o_valid_q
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

  logic [PtrW-1:0] used;
  logic [PtrW-1:0] replay_off;
  logic            head_replay;

  always_comb begin
    used        = tail_q - head_q;
    replay_off  = replay_q - head_q;
    head_replay = rd_grant_i && replaying && (replay_q == head_q);
  end

  RingUsed_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(used) <= RingDepth);
  ReplayInRing_A :
  assert property (@(posedge clk_i) disable iff (chk_off) replay_off <= used);
  GrantOffer_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rd_grant_i |-> rd_req_o);
  NewAllowed_A :
  assert property (@(posedge clk_i) disable iff (chk_off) new_req_i |-> new_ok_o);
  NoOfferInFlush_A :
  assert property (@(posedge clk_i) disable iff (chk_off) flush_i |-> !rd_req_o);
  ReleaseHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rel_o |-> rel_hold_o);
  // A replayed head is granted with the response register empty and lands two cycles later
  // in the head slot, where it is taken (unless an abort drains the requester meanwhile).
  HeadReplayEmpty_A :
  assert property (@(posedge clk_i) disable iff (chk_off) head_replay |-> !o_valid_q);
  HeadReplayTaken_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   head_replay ##2 !flush_i |-> in_valid && pop);

  RingFull_C :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(used) == RingDepth);
  HeadReplay_C :
  cover property (@(posedge clk_i) disable iff (chk_off) head_replay);
  Dropped_C :
  cover property (@(posedge clk_i) disable iff (chk_off) in_valid && !pop);

endmodule

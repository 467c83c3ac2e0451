// amp_qm_fetch_chk: checker for the slot caps and the class reserve of amp_qm_fetch, bound by
// module name to its internal signals. Every queue holds at most SlotCap slots; the slots
// held by all queues equal the slots not free as credits (one more for the cycle after a pop,
// which the per-queue counts charge a cycle later); a class-0 fetch leaves HiReserved
// credits free; credits stay within the cache size. Inputs only.
module amp_qm_fetch_chk #(
    parameter int unsigned NumQueues  = 64,
    parameter int unsigned Slots      = 16,
    parameter int unsigned CredW      = 5,
    parameter int unsigned SlotCap    = 8,
    parameter int unsigned HiReserved = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [NumQueues-1:0][4:0] qslots_q,
    input logic [    CredW-1:0]      credits_q,
    input logic                      freed_q,
    input logic                      f2_issue,
    input logic                      f2_hi_q,
    input logic [    CredW-1:0]      f2_count
);

  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  logic        [NumQueues-1:0] cap_ok;
  logic                        any_at_cap;
  int unsigned                 held;

  always_comb begin
    held       = 0;
    any_at_cap = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      cap_ok[q]  = (32'(qslots_q[q]) <= SlotCap);
      any_at_cap = any_at_cap || (32'(qslots_q[q]) == SlotCap);
      held       = held + 32'(qslots_q[q]);
    end
  end

  SlotCap_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &cap_ok);
  Credits_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(credits_q) <= Slots);
  HeldMatchesCredits_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    held == Slots - 32'(credits_q) + 32'(freed_q));
  Reserve_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    f2_issue && !f2_hi_q |-> 32'(credits_q) >= 32'(f2_count) + HiReserved);

  CapReached_C :
  cover property (@(posedge clk_i) disable iff (chk_off) any_at_cap);
  ReserveHeld_C :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(credits_q) == HiReserved);

endmodule

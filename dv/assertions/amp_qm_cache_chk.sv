// amp_qm_cache_chk: checker for the fairness and fence state of amp_qm_cache, bound by module
// name to its internal signals. Fence: the fence depth of every cached slot equals the number
// of nops of its queue that arrived before it and are still cached plus those of its queue
// whose records are being written (pending nops not in the cache), and no fenced slot is
// dispatched. Round: a dispatch never follows in the cycle its predecessor is charged, the
// dispatches left per queue never exceed 15, and a slot's eligibility equals its queue having
// dispatches left (while the queue's class is the slot's). Fault: no slot of a queue whose
// fault flag is set is picked for dispatch. Job class: no compress slot is picked while the
// compression path's readiness for its class (one segment, or more) is low. Inputs only.
module amp_qm_cache_chk #(
    parameter int unsigned NumQueues = 64,
    parameter int unsigned Slots     = 16,
    parameter int unsigned SlotW     = 4,
    parameter int unsigned QIdxW     = 6
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic [                 Slots-1:0]            valid_q,
    input logic [                 Slots-1:0]            nop_q,
    input logic [                 Slots-1:0][QIdxW-1:0] queue_q,
    input logic [                 Slots-1:0][Slots-1:0] older_q,
    input logic [                 Slots-1:0][  SlotW:0] fence_q,
    input logic [                 Slots-1:0]            prio_q,
    input logic [                 Slots-1:0]            elig_q,
    input logic [             NumQueues-1:0][      3:0] rem_q,
    input logic [             NumQueues-1:0]            q_prio_i,
    input logic [             NumQueues-1:0]            q_fault_i,
    input logic [             NumQueues-1:0][  SlotW:0] nop_pend_q,
    input logic                                         disp_valid_i,
    input logic [                 SlotW-1:0]            disp_slot_i,
    input logic                                         ev_valid_q,
    input logic [                 Slots-1:0]            is_cmp_q,
    input logic [                 Slots-1:0]            multi_q,
    input logic [amp_pkg::NumJobClasses-1:0]            cmp_class_ok_i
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

  logic [Slots-1:0] fence_ok;
  logic [Slots-1:0] elig_ok;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      int unsigned ahead;
      int unsigned cached;
      ahead  = 0;
      cached = 0;
      for (int unsigned t = 0; t < Slots; t++) begin
        if (valid_q[t] && nop_q[t] && (queue_q[t] == queue_q[s])) begin
          cached++;
          if (older_q[t][s]) ahead++;
        end
      end
      fence_ok[s] = !valid_q[s] || nop_q[s] ||
                    (32'(fence_q[s]) + cached == ahead + 32'(nop_pend_q[queue_q[s]]));
      elig_ok[s]  = !valid_q[s] || (prio_q[s] != q_prio_i[queue_q[s]]) ||
                    (elig_q[s] == (rem_q[queue_q[s]] != '0));
    end
  end

  FenceDepth_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &fence_ok);
  NoFencedDispatch_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    disp_valid_i |-> valid_q[disp_slot_i] && fence_q[disp_slot_i] == '0);
  NoFaultedDispatch_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    disp_valid_i |-> !q_fault_i[queue_q[disp_slot_i]]);
  ClassReadyDispatch_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    disp_valid_i && is_cmp_q[disp_slot_i] |->
      cmp_class_ok_i[multi_q[disp_slot_i] ? amp_pkg::JobMulti : amp_pkg::JobWhole]);
  NoDispatchWhileCharged_A :
  assert property (@(posedge clk_i) disable iff (chk_off) disp_valid_i |-> !ev_valid_q);
  Eligible_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &elig_ok);

  FenceSeen_C :
  cover property (@(posedge clk_i) disable iff (chk_off) fence_q != '0);
  RoundRefill_C :
  cover property (@(posedge clk_i) disable iff (chk_off) disp_valid_i && !elig_q[disp_slot_i]);

endmodule

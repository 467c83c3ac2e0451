// amp_qm_sched: queue scheduler of the queue manager.
// Function: a queue is ready when it is enabled, has no fault and no abort running, its head
//   differs from its tail, no fetch of it is in progress and it holds fewer cache slots than
//   its cap. One round-robin arbiter per priority class picks among the ready queues of its
//   class, among those short of waiting descriptors (fewer than their weight) when there are
//   any; class 1 is granted strictly before class 0. Only the arbiter of the granted class
//   moves. (The QCTRL weights act at dispatch, amp_qm_cache; the short flags give the slots
//   to the queues that the dispatch round needs.)
// Latency: grant_valid_o and grant_queue_o are combinational from the registered queue state;
//   the arbiter pointers move in the cycle after accept_i.
// Handshakes: accept_i only while grant_valid_o is high (the fetch issue stage takes the
//   grant when it is empty and a cache slot and a fetch FIFO entry are free).
module amp_qm_sched #(
    parameter int unsigned NumQueues = 64
) (
    // Clock and synchronous active-low reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Queue state
    input  logic [                              NumQueues-1:0] q_enable_i,
    input  logic [                              NumQueues-1:0] q_fault_i,
    input  logic [                              NumQueues-1:0] q_abort_busy_i,
    input  logic [                              NumQueues-1:0] q_prio_i,
    input  logic [                              NumQueues-1:0] q_nonempty_i,
    input  logic [                              NumQueues-1:0] fetch_busy_i,
    input  logic [                              NumQueues-1:0] q_full_i,
    input  logic [                              NumQueues-1:0] q_short_i,
    // Grant to the fetch issue stage, and its class (1: high)
    output logic                                               grant_valid_o,
    output logic [(NumQueues > 1 ? $clog2(NumQueues) : 1)-1:0] grant_queue_o,
    output logic                                               grant_hi_o,
    output logic                                               grant_short_o,
    input  logic                                               accept_i
);

  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  logic [NumQueues-1:0] ready;
  logic [NumQueues-1:0] ready_hi;
  logic [NumQueues-1:0] ready_lo;
  logic [NumQueues-1:0] short_hi;
  logic [NumQueues-1:0] short_lo;
  logic [NumQueues-1:0] req_hi;
  logic [NumQueues-1:0] req_lo;
  logic [NumQueues-1:0] grant_hi;
  logic [NumQueues-1:0] grant_lo;
  logic [    QIdxW-1:0] grant_idx_hi;
  logic [    QIdxW-1:0] grant_idx_lo;
  logic                 grant_valid_hi;
  logic                 grant_valid_lo;
  logic                 accept_hi;
  logic                 accept_lo;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      ready[q] = q_enable_i[q] && !q_fault_i[q] && !q_abort_busy_i[q] && !fetch_busy_i[q] &&
                 !q_full_i[q] && q_nonempty_i[q];
    end
    ready_hi = ready & q_prio_i;
    ready_lo = ready & ~q_prio_i;
    short_hi = ready_hi & q_short_i;
    short_lo = ready_lo & q_short_i;
    // Inside a class, queues short of waiting descriptors first (fetch follows the weights).
    req_hi   = (short_hi != '0) ? short_hi : ready_hi;
    req_lo   = (short_lo != '0) ? short_lo : ready_lo;
  end

  amp_arb_rr #(
      .N(NumQueues)
  ) u_arb_hi (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_hi),
      .grant_o      (grant_hi),
      .grant_idx_o  (grant_idx_hi),
      .grant_valid_o(grant_valid_hi),
      .accept_i     (accept_hi)
  );

  amp_arb_rr #(
      .N(NumQueues)
  ) u_arb_lo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_lo),
      .grant_o      (grant_lo),
      .grant_idx_o  (grant_idx_lo),
      .grant_valid_o(grant_valid_lo),
      .accept_i     (accept_lo)
  );

  // Class 1 strictly first; the class-0 pointer moves only when class 0 is granted.
  always_comb begin
    grant_valid_o = grant_valid_hi || grant_valid_lo;
    grant_queue_o = grant_valid_hi ? grant_idx_hi : grant_idx_lo;
    grant_hi_o    = grant_valid_hi;
    grant_short_o = grant_valid_hi ? (short_hi != '0) : (short_lo != '0);
    accept_hi     = accept_i && grant_valid_hi;
    accept_lo     = accept_i && !grant_valid_hi && grant_valid_lo;
  end

  // The one-hot grants are checked by the bound checker; the index carries the choice here.
  logic unused_grants;
  assign unused_grants = ^{grant_hi, grant_lo};

endmodule

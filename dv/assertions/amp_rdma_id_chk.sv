// amp_rdma_id_chk: checker of the read DMA's ID allocation, bound to amp_rdma by module name.
// Observes the AR issue (request waiting, AR slice ready, the ID rule's alloc_ok, the grant and
// its ID), the R channel and the bursts finished by the order logic, and keeps a reference of
// the IDs in use from them, as the unit page states the life of an ID: busy from its AR grant
// until its RLAST has been received (R input register, one cycle) and the order logic has
// finished with the burst, then released one a cycle, lowest first. Checks that every grant
// takes an ID not in use (so at most MaxOut IDs are ever in use, each once), that no
// requester holds more than IdCap = MaxOut / 2 IDs, that no requester at or above its
// guaranteed IdMin IDs (MaxOut / (2 NumReq), 1 to 4) is granted while a requester with a
// request waiting holds fewer (it is short), and that a short requester is granted within
// NumReq - 1 grants to others (so within NumReq cycles in which the AR slice takes a burst;
// with no ID free no one is granted, and the bound in time is that of the IDs released).
// Each property is one expression, so the SymbiYosys harness reads this same checker.
// Inputs only.
module amp_rdma_id_chk #(
    parameter  int unsigned NumReq  = 12,
    parameter  int unsigned MaxOut  = 64,
    parameter  int unsigned IdW     = 6,
    localparam int unsigned IdxW    = $clog2(MaxOut),
    localparam int unsigned ReqIdxW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    // AR issue: a burst waiting with room in its order FIFO, per requester; the AR slice
    // ready; the ID rule; the grant (requester and ID)
    input logic [ NumReq-1:0] want_i,
    input logic               ar_ready_i,
    input logic [ NumReq-1:0] alloc_ok_i,
    input logic               alloc_i,
    input logic [ReqIdxW-1:0] alloc_req_i,
    input logic [   IdxW-1:0] alloc_id_i,
    // AXI R channel (rready is always high)
    input logic               rvalid_i,
    input logic [    IdW-1:0] rid_i,
    input logic               rlast_i,
    // Bursts finished by the order logic of each requester
    input logic [ NumReq-1:0] pop_i,
    input logic [   IdxW-1:0] pop_id_i   [NumReq]
);

  localparam int unsigned CountW = $clog2(MaxOut + 1);
  localparam int unsigned IdCap = MaxOut / 2;
  localparam int unsigned IdMinRaw = MaxOut / (2 * NumReq);
  localparam int unsigned IdMin = (IdMinRaw < 1) ? 1 : ((IdMinRaw > 4) ? 4 : IdMinRaw);
  localparam int unsigned WaitW = $clog2(NumReq + 1) + 1;
  // The most IDs one requester can hold: no ID is held back for the others, so the cap
  localparam int unsigned HeldMost = IdCap;

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state). Verification code only: the armed flag is the one value set by an initial block.
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  // Reference of the IDs in use
  logic                            r_valid_q;
  logic [   IdxW-1:0]              r_id_q;
  logic                            r_last_q;
  logic [ MaxOut-1:0]              alloc_hit;
  logic [ MaxOut-1:0]              rlast_hit;
  logic [ MaxOut-1:0]              pop_hit;
  logic [ MaxOut-1:0]              busy_q;
  logic [ MaxOut-1:0]              rlast_seen_q;
  logic [ MaxOut-1:0]              popped_q;
  logic [ MaxOut-1:0][ReqIdxW-1:0] owner_q;
  logic [ MaxOut-1:0]              rel_cand;
  logic [ MaxOut-1:0]              rel_vec;
  logic [ReqIdxW-1:0]              rel_owner;
  logic [ NumReq-1:0][ CountW-1:0] held_q;
  logic [ NumReq-1:0]              cap_ok;
  logic [ NumReq-1:0]              most_at;
  logic [ NumReq-1:0]              waiting;
  logic                            grant_above;
  logic [ NumReq-1:0]              granted;
  logic [ NumReq-1:0]              wait_ok;
  logic [ NumReq-1:0]              wait_at_max;
  logic [ NumReq-1:0]              min_refused;
  logic [ NumReq-1:0][  WaitW-1:0] wait_cnt_q;
  logic [    IdW-1:0]              unused_rid;

  assign unused_rid = rid_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i) begin
      r_id_q   <= rid_i[IdxW-1:0];
      r_last_q <= rlast_i;
    end
  end

  always_comb begin
    alloc_hit = '0;
    if (alloc_i) alloc_hit[alloc_id_i] = 1'b1;
    rlast_hit = '0;
    if (r_valid_q && r_last_q) rlast_hit[r_id_q] = 1'b1;
    pop_hit = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (pop_i[r]) pop_hit[pop_id_i[r]] = 1'b1;
    end
    // Release: the lowest busy ID with RLAST seen and the burst finished
    rel_cand = busy_q & rlast_seen_q & popped_q;
    rel_vec  = '0;
    for (int unsigned i = MaxOut; i > 0; i--) begin
      if (rel_cand[i-1]) rel_vec = MaxOut'(1) << (i - 1);
    end
    rel_owner = '0;
    for (int unsigned i = 0; i < MaxOut; i++) begin
      if (rel_vec[i]) rel_owner = owner_q[i];
    end
  end

  for (genvar i = 0; i < MaxOut; i++) begin : gen_id
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        busy_q[i]       <= 1'b0;
        rlast_seen_q[i] <= 1'b0;
        popped_q[i]     <= 1'b0;
      end else if (alloc_hit[i]) begin
        busy_q[i]       <= 1'b1;
        rlast_seen_q[i] <= 1'b0;
        popped_q[i]     <= 1'b0;
      end else begin
        if (rel_vec[i]) busy_q[i] <= 1'b0;
        if (rlast_hit[i]) rlast_seen_q[i] <= 1'b1;
        if (pop_hit[i]) popped_q[i] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_hit[i]) owner_q[i] <= alloc_req_i;
    end
  end

  // IDs held per requester (granted and not yet released), and the guarantee: accepted
  // grants to others while requester r has a request waiting and holds fewer than IdMin IDs
  // (it gains IDs only by its own grants)
  for (genvar r = 0; r < NumReq; r++) begin : gen_held
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q[r] <= '0;
      end else begin
        held_q[r] <= held_q[r] + CountW'(granted[r]) -
            CountW'(rel_vec != '0 && rel_owner == ReqIdxW'(r));
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      cap_ok[r] = (32'(held_q[r]) <= IdCap);
      most_at[r] = (32'(held_q[r]) == HeldMost);
      waiting[r] = want_i[r] && (32'(held_q[r]) < IdMin);
      granted[r] = alloc_i && (alloc_req_i == ReqIdxW'(r));
      wait_ok[r] = (32'(wait_cnt_q[r]) <= NumReq - 1);
      wait_at_max[r] = (32'(wait_cnt_q[r]) == NumReq - 1) && granted[r];
      // A requester at or above IdMin refused by the ID rule while IDs are free
      min_refused[r] = want_i[r] && !alloc_ok_i[r] && (32'(held_q[r]) >= IdMin) &&
          (32'(held_q[r]) < IdCap) && (busy_q != '1);
    end
    grant_above = alloc_i && (32'(held_q[alloc_req_i]) >= IdMin);
  end

  for (genvar r = 0; r < NumReq; r++) begin : gen_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !waiting[r] || granted[r]) begin
        wait_cnt_q[r] <= '0;
      end else if (alloc_i && 32'(wait_cnt_q[r]) < NumReq) begin
        wait_cnt_q[r] <= wait_cnt_q[r] + 1'b1;
      end
    end
  end

  AllocFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !alloc_i || !busy_q[alloc_id_i]);
  IdCap_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &cap_ok);
  ShortFirst_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !grant_above || waiting == '0);
  MinGranted_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &wait_ok);

  // The most IDs held (the cap); every ID in use; a
  // requester below IdMin granted after NumReq - 1 grants to others (the bound is reached);
  // the ID rule refusing a requester at its minimum while IDs are free (the guarantee at
  // work); an ID reused after its release
  HeldMost_C :
  cover property (@(posedge clk_i) disable iff (chk_off) |most_at);
  AllBusy_C :
  cover property (@(posedge clk_i) disable iff (chk_off) busy_q == '1);
  MinWaitMax_C :
  cover property (@(posedge clk_i) disable iff (chk_off) |wait_at_max);
  MinRefused_C :
  cover property (@(posedge clk_i) disable iff (chk_off) ar_ready_i && |min_refused);
  Reused_C :
  cover property (@(posedge clk_i) disable iff (chk_off) alloc_i && rlast_seen_q[alloc_id_i]);

endmodule

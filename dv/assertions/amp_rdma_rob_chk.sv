// amp_rdma_rob_chk: checker for the ID cap and the guaranteed IDs of amp_rdma_rob, bound by
// module name to its internal signals. No requester holds more than IdCap IDs; the rule's
// registered flags equal the comparisons of the counts (an ID free, fewer than IdMin, fewer
// than IdCap); no requester at or above IdMin takes an ID while a requester is short (a burst
// waiting, fewer than IdMin IDs); a short requester may take any free ID; an ID is allocated
// only to a requester whose alloc_ok_o is high; the held counts and the free count add up to
// MaxOut. Inputs only.
module amp_rdma_rob_chk #(
    parameter int unsigned NumReq  = 7,
    parameter int unsigned MaxOut  = 64,
    parameter int unsigned HeldW   = 7,
    parameter int unsigned ReqIdxW = 3,
    parameter int unsigned IdCap   = 32,
    parameter int unsigned IdMin   = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [  HeldW-1:0] held_q     [NumReq],
    input logic [  HeldW-1:0] free_cnt_q,
    input logic               free_any_q,
    input logic [ NumReq-1:0] below_min_q,
    input logic [ NumReq-1:0] below_cap_q,
    input logic               alloc_i,
    input logic [ReqIdxW-1:0] alloc_req_i,
    input logic [ NumReq-1:0] wait_i,
    input logic [ NumReq-1:0] alloc_ok_o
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

  logic        [NumReq-1:0] cap_ok;
  logic        [NumReq-1:0] cap_at;
  logic        [NumReq-1:0] flag_ok;
  logic        [NumReq-1:0] short_req;
  logic        [NumReq-1:0] min_ok;
  logic        [NumReq-1:0] held_none;
  logic        [NumReq-1:0] above_refused;
  int unsigned              held_sum;

  always_comb begin
    held_sum = 0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      cap_ok[r] = (32'(held_q[r]) <= IdCap);
      cap_at[r] = (32'(held_q[r]) == IdCap);
      flag_ok[r] = (below_min_q[r] == (32'(held_q[r]) < IdMin)) &&
          (below_cap_q[r] == (32'(held_q[r]) < IdCap));
      short_req[r] = wait_i[r] && (32'(held_q[r]) < IdMin);
      min_ok[r] = !short_req[r] || (free_cnt_q == '0) || alloc_ok_o[r];
      held_none[r] = !wait_i[r] && (held_q[r] == '0);
      above_refused[r] = wait_i[r] && !alloc_ok_o[r] && (32'(held_q[r]) >= IdMin) &&
          (32'(held_q[r]) < IdCap) && (free_cnt_q != '0);
      held_sum = held_sum + 32'(held_q[r]);
    end
  end

  IdCap_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &cap_ok);
  Flags_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   (&flag_ok) && (free_any_q == (free_cnt_q != '0)));
  ShortFirst_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   alloc_i && (32'(held_q[alloc_req_i]) >= IdMin) |-> short_req == '0);
  MinGuaranteed_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &min_ok);
  AllocOk_A :
  assert property (@(posedge clk_i) disable iff (chk_off) alloc_i |-> alloc_ok_o[alloc_req_i]);
  IdsAddUp_A :
  assert property (@(posedge clk_i) disable iff (chk_off) held_sum + 32'(free_cnt_q) == MaxOut);

  // The cap reached; every ID in use while a requester with no burst waiting holds none (no ID
  // held back for it); a requester above its minimum refused with IDs free while one is short
  CapReached_C :
  cover property (@(posedge clk_i) disable iff (chk_off) |cap_at);
  NoneHeldBack_C :
  cover property (@(posedge clk_i) disable iff (chk_off) free_cnt_q == '0 && |held_none);
  ShortFirst_C :
  cover property (@(posedge clk_i) disable iff (chk_off) |above_refused);

endmodule

// amp_rdma_list_chk: checker for the issue-order lists of amp_rdma_list, bound by module name
// to its ports. A reference of the IDs in some list (set at the push, cleared at the pop of
// the head) checks that a push takes an ID in no list and that every head shown is in a list;
// a pop only meets a valid head. Inputs only.
module amp_rdma_list_chk #(
    parameter int unsigned NumReq = 12,
    parameter int unsigned MaxOut = 64,
    parameter int unsigned IdxW   = 6
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input logic [  IdxW-1:0] push_id_i,
    input logic [NumReq-1:0] head_valid_o,
    input logic [  IdxW-1:0] head_id_o   [NumReq],
    input logic [NumReq-1:0] pop_i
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

  logic [MaxOut-1:0] in_list_q;
  logic [MaxOut-1:0] in_list_d;
  logic [NumReq-1:0] head_ok;

  always_comb begin
    in_list_d = in_list_q;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (pop_i[r] && head_valid_o[r]) in_list_d[head_id_o[r]] = 1'b0;
      head_ok[r] = !head_valid_o[r] || in_list_q[head_id_o[r]];
    end
    if (push_i) in_list_d[push_id_i] = 1'b1;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_list_q <= '0;
    end else begin
      in_list_q <= in_list_d;
    end
  end

  PopValid_A :
  assert property (@(posedge clk_i) disable iff (chk_off) (pop_i & ~head_valid_o) == '0);
  PushFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off) push_i |-> !in_list_q[push_id_i]);
  HeadInList_A :
  assert property (@(posedge clk_i) disable iff (chk_off) &head_ok);

  PushPop_C :
  cover property (@(posedge clk_i) disable iff (chk_off) push_i && |pop_i);

endmodule

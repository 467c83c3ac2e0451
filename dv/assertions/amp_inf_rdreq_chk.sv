// amp_inf_rdreq_chk: checker of an inflate lane's read requests (amp_inf_rdreq), bound by
// module name (amp_inf_bind.sv). Inputs only. The credit count stays within the cap, a chunk
// is requested only with a credit free, a returned chunk was requested, a request is held
// until taken with its payload stable (a far read's last beat returns no credit), and the end
// of the input comes with the last credit.
// The AXI bursts of the outstanding chunks stay within the lane's burst cap.

module amp_inf_rdreq_chk #(
    parameter int unsigned Chunks   = 4,
    parameter int unsigned BurstCap = 5,
    parameter int unsigned BcntW    = 3
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        clear_i,
    input logic                        req_valid_o,
    input logic                        req_ready_i,
    input logic [                47:0] req_addr_o,
    input logic [                31:0] req_len_o,
    input logic                        rsp_take_i,
    input logic                        rsp_last_i,
    input logic                        in_last_o,
    input logic [$clog2(Chunks+1)-1:0] credits_o,
    input logic                        rsp_far_o,
    input logic [           BcntW-1:0] bursts
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; the armed flag is the one value set by an initial block)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  a_credits_cap :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(credits_o) <= Chunks);

  a_req_credit :
  assert property (@(posedge clk_i) disable iff (chk_off) req_valid_o |-> 32'(credits_o) < Chunks);

  a_return_taken :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   rsp_take_i && rsp_last_i && !clear_i && !rsp_far_o |-> credits_o != '0);

  a_req_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   req_valid_o && !req_ready_i && !clear_i |=> req_valid_o);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   req_valid_o && !req_ready_i && !clear_i |=> $stable(
      {req_addr_o, req_len_o}
  ));

  a_req_len :
  assert property (@(posedge clk_i) disable iff (chk_off) req_valid_o |-> req_len_o != '0);

  a_end_last_credit :
  assert property (@(posedge clk_i) disable iff (chk_off) in_last_o |-> credits_o == 1);

  BurstCap_A :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(bursts) <= BurstCap);

endmodule

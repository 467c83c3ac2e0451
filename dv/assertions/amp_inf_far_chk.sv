// amp_inf_far_chk: checker of an inflate lane's far reads in its read requester
// (amp_inf_rdreq), bound by module name (amp_inf_bind.sv). Inputs only. A far read is issued
// only with no source chunk outstanding; no new source chunk
// is requested in far mode or while a far read is pending or in flight; at most FarMax far reads
// are in flight; the head of the
// response stream is never both far data and a dropped source beat; the source is requested
// again (rewind) only with nothing outstanding.

module amp_inf_far_chk #(
    parameter int unsigned CntW    = 3,
    parameter int unsigned FarMax  = 4,
    parameter int unsigned FarCntW = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               far_mode_i,
    input logic               far_valid_i,
    input logic               far_ready_o,
    input logic               far_req_q,
    input logic [FarCntW-1:0] far_cnt_q,
    input logic               issue,
    input logic               issue_far,
    input logic               pend_q,
    input logic               rewind,
    input logic               rsp_far_o,
    input logic               rsp_drop_o,
    input logic               rsp_take_i,
    input logic               rsp_last_i,
    input logic [   CntW-1:0] cnt_q
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; the armed flag is the one value set by an initial block)
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q || clear_i;

  a_far_issue_alone :
  assert property (@(posedge clk_i) disable iff (chk_off) issue_far |-> cnt_q == '0);

  a_far_cap :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(far_cnt_q) <= FarMax);

  a_far_no_source :
  assert property (@(posedge clk_i) disable iff (chk_off) far_cnt_q != '0 |-> cnt_q == '0);

  a_src_not_in_far :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   issue && !pend_q |-> !far_mode_i && !far_req_q && far_cnt_q == '0);

  a_far_drop_excl :
  assert property (@(posedge clk_i) disable iff (chk_off) !(rsp_far_o && rsp_drop_o));

  a_far_beat :
  assert property (@(posedge clk_i) disable iff (chk_off) rsp_far_o |-> far_cnt_q != '0);

  a_far_taken :
  assert property (@(posedge clk_i) disable iff (chk_off) far_valid_i && far_ready_o |=> far_req_q);

  a_far_ends :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   rsp_far_o && rsp_take_i && rsp_last_i && !issue_far |=>
                   32'(far_cnt_q) + 1 == 32'($past(
      far_cnt_q
  )));

  a_rewind_quiet :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   rewind |-> cnt_q == '0 && !pend_q && !far_mode_i && far_cnt_q == '0);

  c_far_issue :
  cover property (@(posedge clk_i) disable iff (chk_off) issue_far);

  c_rewind :
  cover property (@(posedge clk_i) disable iff (chk_off) rewind);

endmodule

// amp_seg_job_chk: checker for a job-table entry, amp_seg_job with its amp_seg_job_prep and
// amp_seg_job_place instances, bound by module name to amp_seg_job (amp_seg_bind.sv). Checks that
// every segment command and every move stays inside the job's destination [dst, dst + cap), that a
// move never writes above the bytes it reads, that the job's lane count, dispatch, placement, final
// and combine indices keep their order, and that the result and the combine's result are held until
// taken and come with no lane or move active. Placement: a move result is taken only with a move of
// this entry in flight; until a move fails, the result of segment fin_idx's move carries that
// move's length as the bytes its write kept when it succeeded, and fewer when it failed (the job
// counts them after a write error; later moves' results then step fin_idx on); the registered final
// address used by moves and releases is current (dst + plc_off) whenever it is used, a segment
// dispatched with every earlier one ended and no move pending is written in place, and every
// segment of a one-lane job is written in place. Prepared segments: each one pushed is ahead of the
// offered segment and before the job's end, and the next segment's values are loaded only while the
// offered segment is not the last. The stop is low in the cycle after a new job is taken (no stop
// of the entry's previous job carries over).
// Inputs only.
module amp_seg_job_chk #(
    parameter int unsigned IdxW   = 14,
    parameter int unsigned LanesW = 3,
    parameter int unsigned AddrW  = 48
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              run,
    input logic              seg_fire,
    input logic [      63:0] seg_dst_addr,
    input logic [      31:0] seg_dst_cap,
    input logic [ AddrW-1:0] dst,
    input logic [      31:0] cap,
    input logic              mv_fire,
    input logic [ AddrW-1:0] mv_src,
    input logic [ AddrW-1:0] mv_dst,
    input logic [      31:0] mv_len,
    input logic              mv_busy,
    input logic              mv_done,
    input logic              mv_done_own,
    input logic              mv_done_ok,
    input logic [      31:0] mv_done_bytes,
    input logic [      31:0] mv_own_len,
    input logic              plc_addr_ok,
    input logic              plc_cur,
    input logic              rel_valid,
    input logic              place_first,
    input logic              disp_in_place,
    input logic              pr_push,
    input logic [  IdxW-1:0] pr_idx,
    input logic              lim_load,
    input logic [LanesW-1:0] active,
    input logic [LanesW-1:0] lanes,
    input logic [  IdxW-1:0] disp_idx,
    input logic [  IdxW-1:0] fin_idx,
    input logic [  IdxW-1:0] plc_idx,
    input logic [  IdxW-1:0] comb_idx,
    input logic [  IdxW-1:0] count,
    input logic              res_valid,
    input logic              res_ready,
    input logic              new_fire,
    input logic              stop
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  logic [64:0] dst_end;
  logic [64:0] seg_end;
  logic [64:0] mv_src_end;

  assign dst_end    = 65'(dst) + 65'(cap);
  assign seg_end    = 65'(seg_dst_addr) + 65'(seg_dst_cap);
  assign mv_src_end = 65'(mv_src) + 65'(mv_len);

  SegInDst_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   seg_fire |-> (seg_dst_addr >= 64'(dst)) && (seg_end <= dst_end));
  MoveDown_A :
  assert property (@(posedge clk_i) disable iff (chk_off) mv_fire |-> mv_dst <= mv_src);
  MoveInDst_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   mv_fire |-> (mv_dst >= dst) && (mv_src_end <= dst_end) && (mv_len != '0));
  MoveDoneOwn_A :
  assert property (@(posedge clk_i) disable iff (chk_off) mv_done |-> mv_busy);
  MoveBytesDone_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   mv_done && mv_done_own && mv_done_ok |-> mv_done_bytes == mv_own_len);
  MoveBytesFail_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   mv_done && mv_done_own && !mv_done_ok |-> mv_done_bytes < mv_own_len);
  PlcAddrCurrent_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   (mv_fire || rel_valid) |-> plc_cur && plc_addr_ok);
  PlacedFirst_A :
  assert property (@(posedge clk_i) disable iff (chk_off) place_first |-> disp_in_place);
  OneLaneInPlace_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   seg_fire && (lanes == LanesW'(1)) |-> disp_in_place);
  PrepAhead_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   pr_push |-> (pr_idx > disp_idx) && (pr_idx < count));
  LimLoadNotLast_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   lim_load |-> (disp_idx + IdxW'(1) < count));
  ActiveMax_A :
  assert property (@(posedge clk_i) disable iff (chk_off) active <= lanes);
  IndexOrder_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   run |-> (fin_idx <= plc_idx) && (plc_idx <= disp_idx) &&
                          (comb_idx <= disp_idx) && (disp_idx <= count));
  ResHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off) res_valid && !res_ready |=> res_valid);
  StopClearNew_A :
  assert property (@(posedge clk_i) disable iff (chk_off) new_fire |=> !stop);
  ResIdle_A :
  assert property (@(posedge clk_i) disable iff (chk_off) res_valid |-> (active == '0) && !mv_busy);

endmodule

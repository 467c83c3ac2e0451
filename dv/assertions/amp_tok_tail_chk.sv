// amp_tok_tail_chk: checker of the token buffer's tail-boundary stage, bound to amp_tok_tail by
// amp_tok_buf_bind. Checks the output handshake (valid held until ready, beat stable), that a
// beat marked close carries at least one token, that a beat passes at most one boundary (after
// a pass the next boundary is still ahead of the next beat's first token) and that the bytes
// to the boundary ahead are never zero. Inputs only.
module amp_tok_tail_chk #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned W        = amp_cfg_pkg::lane_bytes(Config),
    localparam int unsigned CountW   = $clog2(W + 1),
    localparam int unsigned InBytesW = $clog2(W * amp_pkg::MatchLenMax + 1)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // Output beat
    input logic                                   out_valid,
    input logic                                   out_ready,
    input logic [W*$bits(amp_pkg::amp_tok_t)-1:0] out_tok,
    input logic [                     CountW-1:0] out_count,
    input logic [                   InBytesW-1:0] out_bytes,
    input logic                                   out_last,
    input logic                                   out_close,
    // Boundary state at a taken input beat
    input logic                                   in_fire,
    input logic [                   InBytesW-1:0] in_bytes,
    input logic                                   on,
    input logic                                   pass,
    input logic [                           31:0] dist_ahead,
    input logic [                           31:0] gap,
    input logic [                            1:0] bnd
);

  // Checks start once the checker has seen its reset low at a clock edge (see
  // amp_credit_cnt_chk). Verification code only: the armed flag is set by an initial block.
  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  OutValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) out_valid && !out_ready |=> out_valid);
  OutStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) out_valid && !out_ready |=> $stable(
      {out_tok, out_count, out_bytes, out_last, out_close}
  ));
  CloseHasToken_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    out_valid && out_close |-> out_count != '0);
  DistAhead_A :
  assert property (@(posedge clk_i) disable iff (chk_off) on |-> dist_ahead != '0);
  OnePass_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
    in_fire && pass && bnd != '0 |-> 33'(in_bytes) < 33'(dist_ahead) + 33'(gap));

  CoverPass_C :
  cover property (@(posedge clk_i) disable iff (chk_off) in_fire && pass);
  CoverSplit_C :
  cover property (@(posedge clk_i) disable iff (chk_off)
    out_valid && out_ready && out_close && !out_last ##1 out_valid && !out_close);

endmodule

// amp_cksum_comb_chk: checker for amp_cksum_comb, bound by module name (amp_seg_bind.sv).
// Checks the request and result handshakes of doc/units/checksum.rst: one combine in flight,
// the result 65 cycles after its request unless cleared, and held stable until taken.
// Inputs only.
module amp_cksum_comb_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        clear_i,
    input logic        req_valid_i,
    input logic        req_ready_o,
    input logic        res_valid_o,
    input logic        res_ready_i,
    input logic [31:0] res_crc_o,
    input logic [31:0] res_adler_o
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; verification code only: the armed flag is the one value set by an initial block).
  logic chk_armed_q;
  logic chk_off;
  logic req_fire;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off  = !rst_ni || !chk_armed_q;
  assign req_fire = req_valid_i && req_ready_o;

  OneInFlight_A :
  assert property (@(posedge clk_i) disable iff (chk_off) req_fire |=> !req_ready_o);
  NoReadyWithResult_A :
  assert property (@(posedge clk_i) disable iff (chk_off) res_valid_o |-> !req_ready_o);
  Latency_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   req_fire ##1 (!clear_i [* 64]) |=> res_valid_o);
  ResHold_A :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   res_valid_o && !res_ready_i && !clear_i |=>
                   res_valid_o && $stable(
      res_crc_o
  ) && $stable(
      res_adler_o
  ));

endmodule

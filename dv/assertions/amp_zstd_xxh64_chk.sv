// amp_zstd_xxh64_chk: checker of the XXH64 unit (amp_zstd_xxh64), bound by module name
// (amp_zstd_bind.sv). Inputs only. Beats of 1 to 16 bytes and none after final_i until the
// next clear; stripes leave the packer at least two cycles apart, so that the two-cycle round
// loop keeps pace and a lane product is never overwritten before its round has used it.

module amp_zstd_xxh64_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       in_valid_i,
    input logic [4:0] in_bytes_i,
    input logic       final_q,
    input logic       st_v_q,
    input logic       mp_v_q,
    input logic       m_v_q,
    input logic       m_take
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

  a_in_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   in_valid_i |-> in_bytes_i != 5'd0 && in_bytes_i <= 5'd16);

  a_no_beat_after_final :
  assert property (@(posedge clk_i) disable iff (chk_off) final_q && !clear_i |-> !in_valid_i);

  a_stripe_spacing :
  assert property (@(posedge clk_i) disable iff (chk_off) st_v_q && !clear_i |=> !st_v_q);

  a_lane_product_kept :
  assert property (@(posedge clk_i) disable iff (chk_off) mp_v_q |-> !m_v_q || m_take);

endmodule

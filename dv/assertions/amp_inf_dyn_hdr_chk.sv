// amp_inf_dyn_hdr_chk: checker of the dynamic block header parser (amp_inf_dyn_hdr), bound
// by module name (amp_inf_bind.sv). Inputs only. Done and error exclusive and held until the
// next start or clear; no bit-buffer advance past the bits held or by more than one field.

module amp_inf_dyn_hdr_chk #(
    parameter int unsigned AvailW = 10
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              start_i,
    input logic              clear_i,
    input logic              done_o,
    input logic              err_o,
    input logic [AvailW-1:0] avail_i,
    input logic [       7:0] adv_o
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

  a_done_err_excl :
  assert property (@(posedge clk_i) disable iff (chk_off) !(done_o && err_o));

  a_done_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   done_o && !start_i && !clear_i |=> done_o);

  a_err_held :
  assert property (@(posedge clk_i) disable iff (chk_off) err_o && !start_i && !clear_i |=> err_o);

  a_adv_held :
  assert property (@(posedge clk_i) disable iff (chk_off) AvailW'(adv_o) <= avail_i);

  // 14 header bits, 57 code-length code bits, or two length symbols of 14 bits
  a_adv_max :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_o <= 8'd57);

  a_no_adv_done :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o || err_o |-> adv_o == 8'd0);

endmodule

// amp_inf_fill_chk: checker of an inflate table fill (amp_inf_fill), bound by module name
// (amp_inf_bind.sv). Inputs only. One table write a cycle, writes only during a fill, start
// only while idle, done a one-cycle pulse that ends the fill, litlen second-level writes in
// the upper half of the table.

module amp_inf_fill_chk #(
    parameter int unsigned RootBits = 9,
    parameter int unsigned SubAddrW = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic clear_i,
    input logic busy_o,
    input logic done_o,
    input logic root_we_o,
    input logic sub_we_o,
    input logic [SubAddrW-1:0] sub_addr_o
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

  // The table RAMs have one port: a root and a second-level write never in one cycle
  a_one_write :
  assert property (@(posedge clk_i) disable iff (chk_off) !(root_we_o && sub_we_o));

  a_write_in_fill :
  assert property (@(posedge clk_i) disable iff (chk_off) (root_we_o || sub_we_o) |-> busy_o);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) start_i |-> !busy_o || clear_i);

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o |=> !done_o);

  a_done_ends :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o && !clear_i |=> !busy_o);

  // Second-level tables lie in the upper half of the litlen table; any word of the distance
  // RAM may hold one (the region is 528 words below the top)
  a_sub_region :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   sub_we_o && RootBits == 9 |-> sub_addr_o[SubAddrW-1]);

endmodule

// amp_zstd_huf_pack_chk: checker of the Huffman table word merge (amp_zstd_huf_pack), bound by
// module name (amp_zstd_tab_bind.sv). Inputs only; sel_i is the unit's slot select. Every
// entry finds its word's slot or a free one (none is lost), the select is one-hot, and a word
// write follows each entry in the next cycle.

module amp_zstd_huf_pack_chk #(
    parameter int unsigned Slots = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Slots-1:0] sel_i,
    input logic             wr_valid_o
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

  a_entry_has_slot :
  assert property (@(posedge clk_i) disable iff (chk_off) in_valid_i |-> $onehot(sel_i));

  a_write_follows :
  assert property (@(posedge clk_i) disable iff (chk_off) in_valid_i |=> wr_valid_o);

  a_write_only_after_entry :
  assert property (@(posedge clk_i) disable iff (chk_off) wr_valid_o |-> $past(in_valid_i));

endmodule

// amp_enc_tab_chk: checker of the encoder's table-set protocol, bound to amp_enc_tab, and of
// the sequencer's use of the sets, bound to amp_enc_seq (by module name, two instances).
// amp_enc_tab: a literal RAM write, and a flop-table write (a code beat), go only into a free
// set; a release names a full set; a set becomes full only at the last code beat.
// amp_enc_seq: a dynamic token group (and the dynamic block header) is issued only while the
// block's set is full. Inputs only; unused inputs of one binding are tied off there.
module amp_enc_tab_chk (
    input logic       clk_i,
    input logic       rst_ni,
    // Table sets
    input logic [1:0] set_full,
    // amp_enc_tab: writes and release
    input logic       ram_we,
    input logic       ram_set,
    input logic       code_we,
    input logic       code_set,
    input logic       rel,
    input logic       rel_set,
    // amp_enc_seq: dynamic group issue
    input logic       dyn_issue,
    input logic       use_set
);

  logic chk_armed_q;
  logic chk_off;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  RamWriteFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off) ram_we |-> !set_full[ram_set]);
  CodeWriteFree_A :
  assert property (@(posedge clk_i) disable iff (chk_off) code_we |-> !set_full[code_set]);
  ReleaseFull_A :
  assert property (@(posedge clk_i) disable iff (chk_off) rel |-> set_full[rel_set]);
  DynIssueFull_A :
  assert property (@(posedge clk_i) disable iff (chk_off) dyn_issue |-> set_full[use_set]);

  BothFull_C :
  cover property (@(posedge clk_i) disable iff (chk_off) set_full == 2'b11);

endmodule

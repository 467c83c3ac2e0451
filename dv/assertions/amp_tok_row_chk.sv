// amp_tok_row_chk: protocol checker of the token buffer's block records and token rows
// (amp_tok_row_if), bound to amp_encoder's rows port by amp_tok_row_bind. On each of the two
// handshakes: valid held until ready with the payload stable; the row count at most N; valid
// and ready known out of reset. While the encoder reports standing between blocks (blk_wait,
// the debug unit's block hold) it takes no block record and no token row. Inputs only.
module amp_tok_row_chk #(
    parameter  int unsigned N      = 8,
    localparam int unsigned CountW = $clog2(N + 1)
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // Block records
    input logic                                         blk_valid,
    input logic                                         blk_ready,
    input logic                                         blk_seg_end,
    input logic              [amp_pkg::BlockBytesW-1:0] blk_bytes,
    // Token rows
    input logic                                         row_valid,
    input logic                                         row_ready,
    input amp_pkg::amp_tok_t [                   N-1:0] row_tok,
    input logic              [              CountW-1:0] row_count,
    input logic                                         row_blk_end,
    input logic                                         row_seg_end,
    // Encoder standing between blocks
    input logic                                         blk_wait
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

  BlkValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) blk_valid && !blk_ready |=> blk_valid);
  BlkStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) blk_valid && !blk_ready |=> $stable(
      {blk_seg_end, blk_bytes}
  ));
  RowValidHeld_A :
  assert property (@(posedge clk_i) disable iff (chk_off) row_valid && !row_ready |=> row_valid);
  RowStable_A :
  assert property (@(posedge clk_i) disable iff (chk_off) row_valid && !row_ready |=> $stable(
      {row_tok, row_count, row_blk_end, row_seg_end}
  ));
  RowCount_A :
  assert property (@(posedge clk_i) disable iff (chk_off) row_valid |-> 32'(row_count) <= N);
  WaitTakesNothing_A :
  assert property (@(posedge clk_i) disable iff (chk_off) blk_wait |-> !(blk_valid && blk_ready)
      && !(row_valid && row_ready));
  Known_A :
  assert property (@(posedge clk_i) disable iff (chk_off) !$isunknown(
      {blk_valid, blk_ready, row_valid, row_ready}
  ));

  // Cover points: a stalled record, a stalled row
  BlkStall_C :
  cover property (@(posedge clk_i) disable iff (chk_off) blk_valid && !blk_ready);
  RowStall_C :
  cover property (@(posedge clk_i) disable iff (chk_off) row_valid && !row_ready);

endmodule

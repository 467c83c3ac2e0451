// amp_zstd_chk: checker of the Zstandard frame walk (amp_zstd_frame), bound by module name
// (amp_zstd_bind.sv). Inputs only. Done and fail exclusive; the bit-buffer advance is whole
// bytes, at most 16, never past the bytes held; a command only with room in the FIFO, a LIT
// command of 1 to 16 bytes, a COPY command (compressed blocks) of length 1 to 256 and distance
// 1 to 32768; nothing moves while the walk is held; a raw or RLE block's size, added into the
// frame's content count the cycle after its header, is never pending when the count is read.

module amp_zstd_chk
  import amp_inf_pkg::*;
#(
    parameter int unsigned AvailW = 10
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      run_i,
    input logic         [AvailW-1:0] avail_i,
    input logic         [       7:0] adv_o,
    input logic                      chunk_valid_o,
    input amp_copy_op_e              chunk_op_o,
    input logic         [     127:0] chunk_data_o,
    input logic         [       4:0] chunk_bytes_o,
    input logic                      cmd_room_i,
    input logic                      done_o,
    input logic                      fail_o,
    // Content count: the block size pending, a read (a compressed block's start, the check)
    input logic                      size_pend_q,
    input logic                      content_rd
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

  a_done_fail_excl :
  assert property (@(posedge clk_i) disable iff (chk_off) !(done_o && fail_o));

  a_adv_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_o[2:0] == 3'd0 && adv_o <= 8'd128);

  a_adv_held :
  assert property (@(posedge clk_i) disable iff (chk_off) AvailW'(adv_o) <= avail_i);

  a_chunk_room :
  assert property (@(posedge clk_i) disable iff (chk_off) chunk_valid_o |-> cmd_room_i);

  a_chunk_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   chunk_valid_o && chunk_op_o == CmdLit |->
                   chunk_bytes_o != 5'd0 && chunk_bytes_o <= 5'd16);

  a_chunk_copy :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   chunk_valid_o && chunk_op_o != CmdLit |->
                   chunk_op_o == CmdCopy && chunk_data_o[8:0] != 9'd0 &&
                   chunk_data_o[8:0] <= 9'd256 && chunk_data_o[31:16] != 16'd0 &&
                   chunk_data_o[31:16] <= 16'd32768);

  a_held_quiet :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   !run_i |-> adv_o == 8'd0 && !chunk_valid_o && !done_o && !fail_o);

  a_content_pend :
  assert property (@(posedge clk_i) disable iff (chk_off) size_pend_q |-> !content_rd);

  // Only the COPY fields of the command data are checked here
  logic unused_data;
  assign unused_data = ^{chunk_data_o[127:32], chunk_data_o[15:9]};

endmodule

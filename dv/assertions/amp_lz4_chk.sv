// amp_lz4_chk: checker of the LZ4 block decoder (amp_lz4_dec; pos_q its bytes written), bound
// by module name (amp_lz4_bind.sv). Inputs only. Commands only with the FIFO's room: LIT of 1
// to 16 bytes, COPY of 1 to 256 bytes at a distance of 1 to 32768. The advance is whole bytes,
// at most 128 and, before the source's end, within the bits held; nothing moves while run_i is
// low. done_o and fail_o never together. A far request is raised only in far mode, is 1 to 256
// bytes within the acknowledged bytes and the bytes written, and is held stable until taken
// unless the job stops (a failure, clear_i, run_i low); far data is taken only in far mode.

module amp_lz4_chk #(
    parameter int unsigned AvailW = 10
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   clear_i,
    input logic                                   run_i,
    input logic                      [AvailW-1:0] avail_i,
    input logic                                   in_end_i,
    input logic                      [       7:0] adv_o,
    input logic                                   chunk_valid_o,
    input amp_inf_pkg::amp_copy_op_e              chunk_op_o,
    // A COPY command's length and distance fields
    input logic                      [       8:0] copy_len,
    input logic                      [      15:0] copy_dist,
    input logic                      [       4:0] chunk_bytes_o,
    input logic                                   cmd_room_i,
    input logic                                   done_o,
    input logic                                   fail_o,
    input logic                                   far_mode_o,
    input logic                                   far_valid_o,
    input logic                                   far_ready_i,
    input logic                      [      31:0] far_off_o,
    input logic                      [      31:0] far_len_o,
    input logic                                   far_dvalid_i,
    input logic                                   far_dready_o,
    input logic                      [      31:0] acked_i,
    input logic                      [      31:0] pos_q,
    // A length scan that took a whole view of 255 bytes
    input logic                                   scan_full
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

  a_cmd_room :
  assert property (@(posedge clk_i) disable iff (chk_off) chunk_valid_o |-> cmd_room_i);

  a_lit_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   chunk_valid_o && chunk_op_o == amp_inf_pkg::CmdLit |->
                   chunk_bytes_o != '0 && chunk_bytes_o <= 5'd16);

  a_copy_piece :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   chunk_valid_o && chunk_op_o == amp_inf_pkg::CmdCopy |->
                   copy_len != '0 && copy_len <= 9'd256 && copy_dist != '0 &&
                   copy_dist <= 16'd32768);

  a_adv_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_o[2:0] == 3'd0 && adv_o <= 8'd128);

  a_adv_avail :
  assert property (@(posedge clk_i) disable iff (chk_off) !in_end_i |-> 32'(adv_o) <= 32'(avail_i));

  a_hold :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   !run_i |-> adv_o == '0 && !chunk_valid_o && !done_o && !fail_o);

  a_end_one :
  assert property (@(posedge clk_i) disable iff (chk_off) !(done_o && fail_o));

  a_far_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o && !far_ready_i && !fail_o && !clear_i |=>
                   !run_i || (far_valid_o && $stable(
      {far_off_o, far_len_o}
  )));

  a_far_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o |-> far_len_o != '0 && far_len_o <= 32'd256);

  a_far_acked :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o |-> 33'(far_off_o) + 33'(far_len_o) <= 33'(acked_i));

  a_far_pushed :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o |-> 33'(far_off_o) + 33'(far_len_o) <= 33'(pos_q));

  a_far_mode :
  assert property (@(posedge clk_i) disable iff (chk_off) far_valid_o |-> far_mode_o);

  a_far_data_mode :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_dvalid_i && far_dready_o |-> far_mode_o);

  c_far_req :
  cover property (@(posedge clk_i) disable iff (chk_off) far_valid_o && far_ready_i);

  c_copy_full :
  cover property (@(posedge clk_i) disable iff (chk_off)
                  chunk_valid_o && chunk_op_o == amp_inf_pkg::CmdCopy &&
                  copy_len == 9'd256);

  c_scan_full :
  cover property (@(posedge clk_i) disable iff (chk_off) scan_full);

endmodule

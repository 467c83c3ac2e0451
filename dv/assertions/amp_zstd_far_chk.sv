// amp_zstd_far_chk: checker of the far reads of the Zstandard sequence executor
// (amp_zstd_exec; pos_q from its resolve stage, amp_zstd_resolve), bound by module name
// (amp_zstd_bind.sv). Inputs only. A far request is held until taken with its offset and
// length stable, or withdrawn by the block's end (done_o or fail_o, which also ends far mode);
// it is 1 to 256 bytes, reads only destination bytes that are acknowledged and were pushed by
// this job, and is raised only in far mode; far data is taken only in far mode. In far mode
// the acknowledged count never runs ahead of the bytes the job has pushed.

module amp_zstd_far_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        far_mode_o,
    input logic        far_valid_o,
    input logic        far_ready_i,
    input logic [31:0] far_off_o,
    input logic [31:0] far_len_o,
    input logic        far_dvalid_i,
    input logic        far_dready_o,
    input logic [31:0] produced_i,
    input logic [31:0] acked_i,
    input logic [31:0] pos_q,
    // The block's end
    input logic        done_o,
    input logic        fail_o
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

  a_far_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o && !far_ready_i && !(done_o || fail_o) |=> far_valid_o && $stable(
      {far_off_o, far_len_o}
  ));

  // Withdrawn at the block's end: no request remains after it
  a_far_end :
  assert property (@(posedge clk_i) disable iff (chk_off) done_o || fail_o |=> !far_valid_o);

  a_far_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o |-> far_len_o != '0 && far_len_o <= 32'd256);

  a_far_acked :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o |-> 33'(far_off_o) + 33'(far_len_o) <= 33'(acked_i));

  a_far_pushed :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_valid_o |-> 33'(far_off_o) + 33'(far_len_o) <= 33'(pos_q));

  // In far mode (a Zstandard job's output command, the only write command of the job) the bytes
  // acknowledged are bytes this job pushed, up to the padding of the beat that holds its last
  // pushed byte (at most 31 of a 32-byte beat): a count left from the previous job's write
  // command breaks it
  a_acked_pushed :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_mode_o |-> 33'(acked_i) <= 33'(produced_i) + 33'd31);

  a_far_mode :
  assert property (@(posedge clk_i) disable iff (chk_off) far_valid_o |-> far_mode_o);

  a_far_data_mode :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   far_dvalid_i && far_dready_o |-> far_mode_o);

  c_far_req :
  cover property (@(posedge clk_i) disable iff (chk_off) far_valid_o && far_ready_i);

  c_far_withdrawn :
  cover property (@(posedge clk_i) disable iff (chk_off)
                  far_valid_o && !far_ready_i && (done_o || fail_o));

endmodule

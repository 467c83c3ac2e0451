// amp_zstd_fwd_chk: checker of the Zstandard forward window (amp_zstd_fwd), bound by module
// name (amp_zstd_bind.sv). Inputs only. A consumer advances only while the view is valid, by
// at most 64 bits; the window registers its requests, and the position it shows while valid
// is the one its requests name (a shadow position: a seek's byte, plus every advance after
// it, applied at once; a seek wins over an advance in its cycle). A block-RAM word arrives
// only for the one read outstanding.

module amp_zstd_fwd_chk
  import amp_zstd_blk_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                seek_i,
    input logic [BlkByteW-1:0] seek_byte_i,
    input logic                adv_i,
    input logic [         6:0] adv_n_i,
    input logic                ram_rvalid_i,
    input logic                valid_o,
    input logic [ BlkBitW-1:0] pos_o,
    // Internal state
    input logic                busy_q
);

  // Checks start once the checker has seen its reset low at a clock edge (random initial
  // state; the armed flag is the one value set by an initial block)
  logic               chk_armed_q;
  logic               chk_off;
  // Shadow position, known from the first seek after the reset
  logic               exp_ok_q;
  logic [BlkBitW-1:0] exp_q;

  initial chk_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed_q <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      exp_ok_q <= 1'b0;
    end else if (seek_i) begin
      exp_ok_q <= 1'b1;
      exp_q    <= {seek_byte_i, 3'b000};
    end else if (adv_i) begin
      exp_q <= exp_q + BlkBitW'(adv_n_i);
    end
  end

  a_fwd_adv_valid :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_i |-> valid_o);

  a_fwd_adv_n :
  assert property (@(posedge clk_i) disable iff (chk_off) adv_i |-> adv_n_i <= 7'd64);

  a_fwd_pos :
  assert property (@(posedge clk_i) disable iff (chk_off) valid_o && exp_ok_q |-> pos_o == exp_q);

  a_fwd_word :
  assert property (@(posedge clk_i) disable iff (chk_off) ram_rvalid_i |-> busy_q);

  c_fwd_adv_carry :
  cover property (@(posedge clk_i) disable iff (chk_off)
                  adv_i && 8'(pos_o[6:0]) + 8'(adv_n_i) >= 8'd128);

endmodule

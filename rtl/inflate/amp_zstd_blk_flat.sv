// amp_zstd_blk_flat: amp_zstd_blk as a top of its own, for unit synthesis and timing.
// Function: instantiates the Zstandard block decoder; its ports are those of amp_zstd_blk,
//   passed through. The block decoder is the same in every configuration; Config is taken
//   so that the synthesis flow can set it like on the other unit wrappers, and checked.
// Latency: none added (wires only).
// Handshakes: those of amp_zstd_blk, unchanged.
module amp_zstd_blk_flat
  import amp_inf_pkg::*;
  import amp_zstd_blk_pkg::*;
#(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer
) (
    // Clock, synchronous active-low reset, job start
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    // Frame and block start
    input  logic                                frame_start_i,
    input  logic                                start_i,
    input  logic              [   BlkByteW-1:0] bsz_i,
    input  logic              [           31:0] hdr_abs_i,
    input  logic              [   BlkByteW-1:0] bmax_i,
    input  logic              [           23:0] window_i,
    input  logic              [           31:0] frame_bytes_i,
    input  logic              [           31:0] room_i,
    // Bit buffer (byte-aligned view at the pointer)
    input  logic              [          127:0] bytes_i,
    input  logic              [            7:0] nb_i,
    input  logic                                in_end_i,
    input  logic              [           31:0] abs_i,
    output logic              [            7:0] adv_o,
    // Commands to the copy engine
    output logic                                cmd_valid_o,
    output amp_copy_op_e                        cmd_op_o,
    output logic              [   CopyCntW-1:0] cmd_bytes_o,
    output logic              [CopyBytes*8-1:0] cmd_data_o,
    input  logic                                cmd_room_i,
    // End of the block
    output logic                                done_o,
    output logic              [   BlkByteW-1:0] out_bytes_o,
    output logic                                fail_o,
    output amp_pkg::amp_err_e                   fail_code_o,
    output logic              [           31:0] fail_off_o
);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_zstd_blk_flat: Config %0d is not a configuration", Config);
  end

  amp_zstd_blk u_blk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .frame_start_i(frame_start_i),
      .start_i      (start_i),
      .bsz_i        (bsz_i),
      .hdr_abs_i    (hdr_abs_i),
      .bmax_i       (bmax_i),
      .window_i     (window_i),
      .frame_bytes_i(frame_bytes_i),
      .room_i       (room_i),
      .bytes_i      (bytes_i),
      .nb_i         (nb_i),
      .in_end_i     (in_end_i),
      .abs_i        (abs_i),
      .adv_o        (adv_o),
      .cmd_valid_o  (cmd_valid_o),
      .cmd_op_o     (cmd_op_o),
      .cmd_bytes_o  (cmd_bytes_o),
      .cmd_data_o   (cmd_data_o),
      .cmd_room_i   (cmd_room_i),
      .done_o       (done_o),
      .out_bytes_o  (out_bytes_o),
      .fail_o       (fail_o),
      .fail_code_o  (fail_code_o),
      .fail_off_o   (fail_off_o)
  );

endmodule

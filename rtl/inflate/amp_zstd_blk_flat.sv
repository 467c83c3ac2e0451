// amp_zstd_blk_flat: amp_zstd_blk as a top of its own, for unit synthesis and timing.
// Function: instantiates the Zstandard block decoder; its ports are those of amp_zstd_blk,
//   passed through. The block decoder is the same in every configuration but for the width
//   of its far-history read data (the configuration's AXI data width); Config sets it and is
//   checked.
// Latency: none added (wires only).
// Handshakes: those of amp_zstd_blk, unchanged.
module amp_zstd_blk_flat
  import amp_inf_pkg::*;
  import amp_zstd_blk_pkg::*;
#(
    parameter  int unsigned Config    = amp_cfg_pkg::ConfigServer,
    localparam int unsigned FarDataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned FarBytesW = $clog2(FarDataW / 8 + 1)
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
    // Far history read back from the destination
    input  logic                                far_ok_i,
    input  logic              [           31:0] produced_i,
    input  logic              [           31:0] acked_i,
    output logic                                far_mode_o,
    output logic                                far_valid_o,
    input  logic                                far_ready_i,
    output logic              [           31:0] far_off_o,
    output logic              [           31:0] far_len_o,
    input  logic                                far_dvalid_i,
    output logic                                far_dready_o,
    input  logic              [   FarDataW-1:0] far_data_i,
    input  logic              [  FarBytesW-1:0] far_bytes_i,
    input  logic                                far_last_i,
    input  logic              [            1:0] far_err_i,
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

  amp_zstd_blk #(
      .FarDataW(FarDataW)
  ) u_blk (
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
      .far_ok_i     (far_ok_i),
      .produced_i   (produced_i),
      .acked_i      (acked_i),
      .far_mode_o   (far_mode_o),
      .far_valid_o  (far_valid_o),
      .far_ready_i  (far_ready_i),
      .far_off_o    (far_off_o),
      .far_len_o    (far_len_o),
      .far_dvalid_i (far_dvalid_i),
      .far_dready_o (far_dready_o),
      .far_data_i   (far_data_i),
      .far_bytes_i  (far_bytes_i),
      .far_last_i   (far_last_i),
      .far_err_i    (far_err_i),
      .done_o       (done_o),
      .out_bytes_o  (out_bytes_o),
      .fail_o       (fail_o),
      .fail_code_o  (fail_code_o),
      .fail_off_o   (fail_off_o)
  );

endmodule

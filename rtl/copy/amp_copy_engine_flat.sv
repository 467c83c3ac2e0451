// amp_copy_engine_flat: amp_copy_engine with flat ports, for unit synthesis and timing.
// Function: instantiates the copy engine of the bus width of configuration Config; its write
//   requester (amp_wr_if) becomes the wr_* ports and its debug window into the history
//   (amp_dbg_win_if target) the win_* ports. The other ports are passed through.
// Latency: none added (wires only).
// Handshakes: those of amp_copy_engine, amp_wr_if and amp_dbg_win_if, unchanged.
module amp_copy_engine_flat
  import amp_inf_pkg::*;
#(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW    = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned BytesW   = $clog2(DataW / 8 + 1),
    localparam int unsigned DbgAddrW = amp_pkg::DbgWinAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Job start: output position 0, checksum cleared, destination for the write
    input  logic                             start_i,
    input  logic              [        47:0] dst_addr_i,
    input  logic              [        31:0] dst_cap_i,
    // Further write on the same requester (history, position and checksum kept)
    input  logic                             wopen_i,
    input  logic              [        47:0] wopen_addr_i,
    input  logic              [        31:0] wopen_cap_i,
    // Checksum state load (continued stream), with no chunk in flight
    input  logic                             ck_load_i,
    input  logic              [        31:0] ck_load_crc_i,
    input  logic              [        31:0] ck_load_adler_i,
    input  logic                             ck_adler_i,
    // Commands
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  amp_copy_cmd_t                    cmd_i,
    // Status and output checksum
    output logic                             idle_o,
    output logic              [        31:0] crc_o,
    output logic              [        31:0] adler_o,
    output logic                             ck_busy_o,
    output logic              [        31:0] ck_snap_o,
    // XXH64 of the output (Zstandard frames)
    input  logic                             xxh_clear_i,
    input  logic                             xxh_final_i,
    output logic                             xxh_done_o,
    output logic              [        63:0] xxh_value_o,
    // End of the job's write
    output logic                             done_valid_o,
    output amp_pkg::amp_err_e                done_err_o,
    output logic              [        31:0] done_bytes_o,
    output logic                             wr_open_o,
    output logic                             wr_err_o,
    // Destination writes (amp_wr_if requester)
    output logic                             wr_cmd_valid_o,
    input  logic                             wr_cmd_ready_i,
    output logic              [        47:0] wr_cmd_addr_o,
    output logic              [        31:0] wr_cmd_cap_o,
    output logic                             wr_dat_valid_o,
    input  logic                             wr_dat_ready_i,
    output logic              [   DataW-1:0] wr_dat_data_o,
    output logic              [  BytesW-1:0] wr_dat_bytes_o,
    output logic                             wr_dat_last_o,
    input  logic                             wr_done_valid_i,
    output logic                             wr_done_ready_o,
    input  amp_pkg::amp_err_e                wr_done_err_i,
    input  logic              [        31:0] wr_done_bytes_i,
    input  logic              [        31:0] wr_ack_beats_i,
    input  logic                             wr_ack_err_i,
    // Debug window into the history (amp_dbg_win_if target), served while win_en_i is high
    input  logic                             win_en_i,
    input  logic                             win_req_valid_i,
    output logic                             win_req_ready_o,
    input  logic              [DbgAddrW-1:0] win_req_addr_i,
    output logic                             win_rsp_valid_o,
    output logic                             win_rsp_err_o,
    output logic              [        31:0] win_rsp_data_o
);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_copy_engine_flat: unknown Config %0d", Config);
  end

  amp_wr_if #(
      .DataW(DataW)
  ) wr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_win_if win_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign wr_cmd_valid_o   = wr_if.cmd_valid;
  assign wr_if.cmd_ready  = wr_cmd_ready_i;
  assign wr_cmd_addr_o    = wr_if.cmd_addr;
  assign wr_cmd_cap_o     = wr_if.cmd_cap;
  assign wr_dat_valid_o   = wr_if.dat_valid;
  assign wr_if.dat_ready  = wr_dat_ready_i;
  assign wr_dat_data_o    = wr_if.dat_data;
  assign wr_dat_bytes_o   = wr_if.dat_bytes;
  assign wr_dat_last_o    = wr_if.dat_last;
  assign wr_if.done_valid = wr_done_valid_i;
  assign wr_done_ready_o  = wr_if.done_ready;
  assign wr_if.done_err   = wr_done_err_i;
  assign wr_if.done_bytes = wr_done_bytes_i;
  assign wr_if.ack_beats  = wr_ack_beats_i;
  assign wr_if.ack_err    = wr_ack_err_i;

  assign win_if.req_valid = win_req_valid_i;
  assign win_req_ready_o  = win_if.req_ready;
  assign win_if.req_addr  = win_req_addr_i;
  assign win_rsp_valid_o  = win_if.rsp_valid;
  assign win_rsp_err_o    = win_if.rsp_err;
  assign win_rsp_data_o   = win_if.rsp_data;

  amp_copy_engine #(
      .DataW   (DataW),
      .MaxWrOut(amp_cfg_pkg::max_wr_outstanding(Config))
  ) u_copy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .dst_addr_i     (dst_addr_i),
      .dst_cap_i      (dst_cap_i),
      .wopen_i        (wopen_i),
      .wopen_addr_i   (wopen_addr_i),
      .wopen_cap_i    (wopen_cap_i),
      .ck_load_i      (ck_load_i),
      .ck_load_crc_i  (ck_load_crc_i),
      .ck_load_adler_i(ck_load_adler_i),
      .ck_adler_i     (ck_adler_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .idle_o         (idle_o),
      .crc_o          (crc_o),
      .adler_o        (adler_o),
      .ck_busy_o      (ck_busy_o),
      .ck_snap_o      (ck_snap_o),
      .xxh_clear_i    (xxh_clear_i),
      .xxh_final_i    (xxh_final_i),
      .xxh_done_o     (xxh_done_o),
      .xxh_value_o    (xxh_value_o),
      .done_valid_o   (done_valid_o),
      .done_err_o     (done_err_o),
      .done_bytes_o   (done_bytes_o),
      .wr_open_o      (wr_open_o),
      .wr_err_o       (wr_err_o),
      .wr             (wr_if),
      .win_en_i       (win_en_i),
      .win            (win_if)
  );

endmodule

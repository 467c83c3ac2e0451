// amp_seg_sched_flat: amp_seg_sched (with its two-entry job table, amp_seg_job each, and the
//   shared mover) with flat ports, for unit synthesis and timing and for integrations that do
//   not use SystemVerilog interfaces.
// Function: instantiates the segment scheduler of configuration Config; each interface port of
//   amp_seg_sched becomes a group of ports named after its signals: job_* (amp_job_if, engine
//   side), mv_rd_* (amp_rd_if, requester side) and mv_wr_* (amp_wr_if, requester side); the
//   other ports are those of amp_seg_sched.
// Latency: none added (wires only).
// Handshakes: those of amp_seg_sched, unchanged.
module amp_seg_sched_flat #(
    parameter  int unsigned Config   = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumLanes = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned NumUnits = 4,
    localparam int unsigned DataW    = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW    = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned DBytesW  = $clog2(DataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input logic clk_i,
    input logic rst_ni,
    // Jobs from the queue manager (amp_job_if, engine side)
    input logic job_req_valid_i,
    output logic job_req_ready_o,
    output logic [amp_pkg::NumJobClasses-1:0] job_req_class_ready_o,
    input amp_pkg::amp_desc_t job_req_desc_i,
    input amp_pkg::amp_job_tag_t job_req_tag_i,
    output logic job_done_valid_o,
    input logic job_done_ready_i,
    output amp_pkg::amp_job_tag_t job_done_tag_o,
    output amp_pkg::amp_job_result_t job_done_result_o,
    input logic job_abort_valid_i,
    input logic [amp_pkg::QueueIdxW-1:0] job_abort_queue_i,
    // Segment commands, per lane and unit (unit order: feeder, lane, token buffer, encoder)
    output logic [NumLanes-1:0][NumUnits-1:0] seg_valid_o,
    input logic [NumLanes-1:0][NumUnits-1:0] seg_ready_i,
    output amp_pkg::amp_seg_t [NumLanes-1:0] seg_o,
    // Abort mark per lane
    output logic [NumLanes-1:0] abort_o,
    // Encoder results per lane
    input logic [NumLanes-1:0] enc_done_valid_i,
    output logic [NumLanes-1:0] enc_done_ready_o,
    input amp_pkg::amp_err_e [NumLanes-1:0] enc_done_err_i,
    input logic [NumLanes-1:0][31:0] enc_done_bytes_i,
    // Feeder status per lane
    input logic [NumLanes-1:0] fd_done_i,
    input amp_pkg::amp_err_e [NumLanes-1:0] fd_err_i,
    input logic [NumLanes-1:0][31:0] fd_crc_i,
    input logic [NumLanes-1:0][31:0] fd_adler_i,
    input logic [NumLanes-1:0][31:0] fd_bytes_i,
    // Trailer values per lane's encoder (level once final)
    output logic [NumLanes-1:0] trl_valid_o,
    output logic [NumLanes-1:0][31:0] trl_checksum_o,
    output logic [NumLanes-1:0][31:0] trl_isize_o,
    // Output hold per lane and release of a held command
    output logic [NumLanes-1:0] hold_o,
    output logic [NumLanes-1:0] rel_valid_o,
    input logic [NumLanes-1:0] rel_ready_i,
    output logic [AddrW-1:0] rel_addr_o,
    output logic [31:0] rel_cap_o,
    // Output mover's read-DMA requester (amp_rd_if)
    output logic mv_rd_req_valid_o,
    input logic mv_rd_req_ready_i,
    output logic [AddrW-1:0] mv_rd_req_addr_o,
    output logic [31:0] mv_rd_req_len_o,
    input logic mv_rd_rsp_valid_i,
    output logic mv_rd_rsp_ready_o,
    input logic [DataW-1:0] mv_rd_rsp_data_i,
    input logic [DBytesW-1:0] mv_rd_rsp_bytes_i,
    input logic mv_rd_rsp_last_i,
    input logic [1:0] mv_rd_rsp_err_i,
    output logic mv_rd_abort_o,
    input logic mv_rd_idle_i,
    // Output mover's write-DMA requester (amp_wr_if)
    output logic mv_wr_cmd_valid_o,
    input logic mv_wr_cmd_ready_i,
    output logic [AddrW-1:0] mv_wr_cmd_addr_o,
    output logic [31:0] mv_wr_cmd_cap_o,
    output logic mv_wr_dat_valid_o,
    input logic mv_wr_dat_ready_i,
    output logic [DataW-1:0] mv_wr_dat_data_o,
    output logic [DBytesW-1:0] mv_wr_dat_bytes_o,
    output logic mv_wr_dat_last_o,
    input logic mv_wr_done_valid_i,
    output logic mv_wr_done_ready_o,
    input amp_pkg::amp_err_e mv_wr_done_err_i,
    input logic [31:0] mv_wr_done_bytes_i,
    // Status
    output logic busy_o
);

  amp_job_if job_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (32)
  ) mv_rd_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_wr_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (32)
  ) mv_wr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign job_if.req_valid      = job_req_valid_i;
  assign job_req_ready_o       = job_if.req_ready;
  assign job_req_class_ready_o = job_if.req_class_ready;
  assign job_if.req_desc       = job_req_desc_i;
  assign job_if.req_tag        = job_req_tag_i;
  assign job_done_valid_o      = job_if.done_valid;
  assign job_if.done_ready     = job_done_ready_i;
  assign job_done_tag_o        = job_if.done_tag;
  assign job_done_result_o     = job_if.done_result;
  assign job_if.abort_valid    = job_abort_valid_i;
  assign job_if.abort_queue    = job_abort_queue_i;

  assign mv_rd_req_valid_o     = mv_rd_if.req_valid;
  assign mv_rd_if.req_ready    = mv_rd_req_ready_i;
  assign mv_rd_req_addr_o      = mv_rd_if.req_addr;
  assign mv_rd_req_len_o       = mv_rd_if.req_len;
  assign mv_rd_if.rsp_valid    = mv_rd_rsp_valid_i;
  assign mv_rd_rsp_ready_o     = mv_rd_if.rsp_ready;
  assign mv_rd_if.rsp_data     = mv_rd_rsp_data_i;
  assign mv_rd_if.rsp_bytes    = mv_rd_rsp_bytes_i;
  assign mv_rd_if.rsp_last     = mv_rd_rsp_last_i;
  assign mv_rd_if.rsp_err      = mv_rd_rsp_err_i;
  assign mv_rd_abort_o         = mv_rd_if.abort;
  assign mv_rd_if.idle         = mv_rd_idle_i;

  assign mv_wr_cmd_valid_o     = mv_wr_if.cmd_valid;
  assign mv_wr_if.cmd_ready    = mv_wr_cmd_ready_i;
  assign mv_wr_cmd_addr_o      = mv_wr_if.cmd_addr;
  assign mv_wr_cmd_cap_o       = mv_wr_if.cmd_cap;
  assign mv_wr_dat_valid_o     = mv_wr_if.dat_valid;
  assign mv_wr_if.dat_ready    = mv_wr_dat_ready_i;
  assign mv_wr_dat_data_o      = mv_wr_if.dat_data;
  assign mv_wr_dat_bytes_o     = mv_wr_if.dat_bytes;
  assign mv_wr_dat_last_o      = mv_wr_if.dat_last;
  assign mv_wr_if.done_valid   = mv_wr_done_valid_i;
  assign mv_wr_done_ready_o    = mv_wr_if.done_ready;
  assign mv_wr_if.done_err     = mv_wr_done_err_i;
  assign mv_wr_if.done_bytes   = mv_wr_done_bytes_i;

  amp_seg_sched #(
      .Config(Config)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job             (job_if),
      .seg_valid_o     (seg_valid_o),
      .seg_ready_i     (seg_ready_i),
      .seg_o           (seg_o),
      .abort_o         (abort_o),
      .enc_done_valid_i(enc_done_valid_i),
      .enc_done_ready_o(enc_done_ready_o),
      .enc_done_err_i  (enc_done_err_i),
      .enc_done_bytes_i(enc_done_bytes_i),
      .fd_done_i       (fd_done_i),
      .fd_err_i        (fd_err_i),
      .fd_crc_i        (fd_crc_i),
      .fd_adler_i      (fd_adler_i),
      .fd_bytes_i      (fd_bytes_i),
      .trl_valid_o     (trl_valid_o),
      .trl_checksum_o  (trl_checksum_o),
      .trl_isize_o     (trl_isize_o),
      .hold_o          (hold_o),
      .rel_valid_o     (rel_valid_o),
      .rel_ready_i     (rel_ready_i),
      .rel_addr_o      (rel_addr_o),
      .rel_cap_o       (rel_cap_o),
      .mv_rd           (mv_rd_if),
      .mv_wr           (mv_wr_if),
      .busy_o          (busy_o)
  );

endmodule

// amp_qm_flat: amp_qm with flat ports, for unit synthesis and timing and for integrations that
//   do not use SystemVerilog interfaces.
// Function: instantiates the queue manager of configuration Config; each interface of amp_qm
//   becomes a group of ports named after its signals (csr_*, desc_rd_*, cmpl_wr_*, cmp_*,
//   inf_*), with the records as packed structs of amp_pkg.
// Latency: none added (wires only).
// Handshakes: those of amp_csr_if, amp_rd_if, amp_wr_if and amp_job_if, unchanged.
module amp_qm_flat #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW  = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned LenW   = 32,
    localparam int unsigned BytesW = $clog2(DataW / 8 + 1),
    localparam int unsigned QIdxW  = amp_pkg::QueueIdxW
) (
    // Clock and synchronous active-low reset
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Queue registers
    input  logic                                                  csr_req_valid_i,
    input  amp_pkg::amp_csr_req_t                                 csr_req_i,
    output logic                                                  csr_rsp_valid_o,
    output amp_pkg::amp_csr_rsp_t                                 csr_rsp_o,
    // Cycle counter
    input  logic                     [                      63:0] cycle_i,
    // Descriptor fetch (read DMA requester)
    output logic                                                  desc_rd_req_valid_o,
    input  logic                                                  desc_rd_req_ready_i,
    output logic                     [                 AddrW-1:0] desc_rd_req_addr_o,
    output logic                     [                  LenW-1:0] desc_rd_req_len_o,
    input  logic                                                  desc_rd_rsp_valid_i,
    output logic                                                  desc_rd_rsp_ready_o,
    input  logic                     [                 DataW-1:0] desc_rd_rsp_data_i,
    input  logic                     [                BytesW-1:0] desc_rd_rsp_bytes_i,
    input  logic                                                  desc_rd_rsp_last_i,
    input  logic                     [                       1:0] desc_rd_rsp_err_i,
    output logic                                                  desc_rd_abort_o,
    input  logic                                                  desc_rd_idle_i,
    // Completion records and MSI writes (write DMA requester)
    output logic                                                  cmpl_wr_cmd_valid_o,
    input  logic                                                  cmpl_wr_cmd_ready_i,
    output logic                     [                 AddrW-1:0] cmpl_wr_cmd_addr_o,
    output logic                     [                  LenW-1:0] cmpl_wr_cmd_cap_o,
    output logic                                                  cmpl_wr_dat_valid_o,
    input  logic                                                  cmpl_wr_dat_ready_i,
    output logic                     [                 DataW-1:0] cmpl_wr_dat_data_o,
    output logic                     [                BytesW-1:0] cmpl_wr_dat_bytes_o,
    output logic                                                  cmpl_wr_dat_last_o,
    input  logic                                                  cmpl_wr_done_valid_i,
    output logic                                                  cmpl_wr_done_ready_o,
    input  amp_pkg::amp_err_e                                     cmpl_wr_done_err_i,
    input  logic                     [                  LenW-1:0] cmpl_wr_done_bytes_i,
    // Compression path
    output logic                                                  cmp_req_valid_o,
    input  logic                                                  cmp_req_ready_i,
    input  logic                     [amp_pkg::NumJobClasses-1:0] cmp_req_class_ready_i,
    output amp_pkg::amp_desc_t                                    cmp_req_desc_o,
    output amp_pkg::amp_job_tag_t                                 cmp_req_tag_o,
    input  logic                                                  cmp_done_valid_i,
    output logic                                                  cmp_done_ready_o,
    input  amp_pkg::amp_job_tag_t                                 cmp_done_tag_i,
    input  amp_pkg::amp_job_result_t                              cmp_done_result_i,
    output logic                                                  cmp_abort_valid_o,
    output logic                     [                 QIdxW-1:0] cmp_abort_queue_o,
    // Inflate path
    output logic                                                  inf_req_valid_o,
    input  logic                                                  inf_req_ready_i,
    input  logic                     [amp_pkg::NumJobClasses-1:0] inf_req_class_ready_i,
    output amp_pkg::amp_desc_t                                    inf_req_desc_o,
    output amp_pkg::amp_job_tag_t                                 inf_req_tag_o,
    input  logic                                                  inf_done_valid_i,
    output logic                                                  inf_done_ready_o,
    input  amp_pkg::amp_job_tag_t                                 inf_done_tag_i,
    input  amp_pkg::amp_job_result_t                              inf_done_result_i,
    output logic                                                  inf_abort_valid_o,
    output logic                     [                 QIdxW-1:0] inf_abort_queue_o,
    // Block control, status and interrupt pulses
    input  logic                                                  ctrl_enable_i,
    output logic                                                  busy_o,
    output logic                                                  irq_job_err_o,
    output logic                                                  irq_fault_o,
    output logic                                                  irq_db_ovf_o,
    output logic                     [                 QIdxW-1:0] irq_queue_o,
    // Debug and performance unit: dispatch halt and step, registered events
    input  logic                                                  dbg_halt_i,
    input  logic                                                  dbg_step_i,
    output amp_pkg::amp_qm_evt_t                                  dbg_evt_o
);

  amp_csr_if u_csr (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (LenW)
  ) u_desc_rd (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_wr_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (LenW)
  ) u_cmpl_wr (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_job_if u_cmp_job (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_job_if u_inf_job (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Register bus
  assign u_csr.req_valid           = csr_req_valid_i;
  assign u_csr.req                 = csr_req_i;
  assign csr_rsp_valid_o           = u_csr.rsp_valid;
  assign csr_rsp_o                 = u_csr.rsp;

  // Descriptor fetch
  assign desc_rd_req_valid_o       = u_desc_rd.req_valid;
  assign u_desc_rd.req_ready       = desc_rd_req_ready_i;
  assign desc_rd_req_addr_o        = u_desc_rd.req_addr;
  assign desc_rd_req_len_o         = u_desc_rd.req_len;
  assign u_desc_rd.rsp_valid       = desc_rd_rsp_valid_i;
  assign desc_rd_rsp_ready_o       = u_desc_rd.rsp_ready;
  assign u_desc_rd.rsp_data        = desc_rd_rsp_data_i;
  assign u_desc_rd.rsp_bytes       = desc_rd_rsp_bytes_i;
  assign u_desc_rd.rsp_last        = desc_rd_rsp_last_i;
  assign u_desc_rd.rsp_err         = desc_rd_rsp_err_i;
  assign desc_rd_abort_o           = u_desc_rd.abort;
  assign u_desc_rd.idle            = desc_rd_idle_i;

  // Completion writes
  assign cmpl_wr_cmd_valid_o       = u_cmpl_wr.cmd_valid;
  assign u_cmpl_wr.cmd_ready       = cmpl_wr_cmd_ready_i;
  assign cmpl_wr_cmd_addr_o        = u_cmpl_wr.cmd_addr;
  assign cmpl_wr_cmd_cap_o         = u_cmpl_wr.cmd_cap;
  assign cmpl_wr_dat_valid_o       = u_cmpl_wr.dat_valid;
  assign u_cmpl_wr.dat_ready       = cmpl_wr_dat_ready_i;
  assign cmpl_wr_dat_data_o        = u_cmpl_wr.dat_data;
  assign cmpl_wr_dat_bytes_o       = u_cmpl_wr.dat_bytes;
  assign cmpl_wr_dat_last_o        = u_cmpl_wr.dat_last;
  assign u_cmpl_wr.done_valid      = cmpl_wr_done_valid_i;
  assign cmpl_wr_done_ready_o      = u_cmpl_wr.done_ready;
  assign u_cmpl_wr.done_err        = cmpl_wr_done_err_i;
  assign u_cmpl_wr.done_bytes      = cmpl_wr_done_bytes_i;

  // Compression path
  assign cmp_req_valid_o           = u_cmp_job.req_valid;
  assign u_cmp_job.req_ready       = cmp_req_ready_i;
  assign u_cmp_job.req_class_ready = cmp_req_class_ready_i;
  assign cmp_req_desc_o            = u_cmp_job.req_desc;
  assign cmp_req_tag_o             = u_cmp_job.req_tag;
  assign u_cmp_job.done_valid      = cmp_done_valid_i;
  assign cmp_done_ready_o          = u_cmp_job.done_ready;
  assign u_cmp_job.done_tag        = cmp_done_tag_i;
  assign u_cmp_job.done_result     = cmp_done_result_i;
  assign cmp_abort_valid_o         = u_cmp_job.abort_valid;
  assign cmp_abort_queue_o         = u_cmp_job.abort_queue;

  // Inflate path
  assign inf_req_valid_o           = u_inf_job.req_valid;
  assign u_inf_job.req_ready       = inf_req_ready_i;
  assign u_inf_job.req_class_ready = inf_req_class_ready_i;
  assign inf_req_desc_o            = u_inf_job.req_desc;
  assign inf_req_tag_o             = u_inf_job.req_tag;
  assign u_inf_job.done_valid      = inf_done_valid_i;
  assign inf_done_ready_o          = u_inf_job.done_ready;
  assign u_inf_job.done_tag        = inf_done_tag_i;
  assign u_inf_job.done_result     = inf_done_result_i;
  assign inf_abort_valid_o         = u_inf_job.abort_valid;
  assign inf_abort_queue_o         = u_inf_job.abort_queue;

  amp_qm #(
      .Config(Config)
  ) u_qm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr          (u_csr),
      .cycle_i      (cycle_i),
      .desc_rd      (u_desc_rd),
      .cmpl_wr      (u_cmpl_wr),
      .cmp_job      (u_cmp_job),
      .inf_job      (u_inf_job),
      .ctrl_enable_i(ctrl_enable_i),
      .busy_o       (busy_o),
      .irq_job_err_o(irq_job_err_o),
      .irq_fault_o  (irq_fault_o),
      .irq_db_ovf_o (irq_db_ovf_o),
      .irq_queue_o  (irq_queue_o),
      .dbg_halt_i   (dbg_halt_i),
      .dbg_step_i   (dbg_step_i),
      .dbg_evt_o    (dbg_evt_o)
  );

endmodule

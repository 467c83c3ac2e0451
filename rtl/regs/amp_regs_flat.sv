// amp_regs_flat: amp_regs with flat ports, for unit synthesis and timing and for integrations
//   that do not use SystemVerilog interfaces.
// Function: instantiates the register block of configuration Config with every unit present;
//   each unit register port (amp_csr_if, host side) becomes a group of ports named after its
//   signals: cmp_csr_*, inf_csr_*, qm_csr_* and dbg_csr_*; the other ports (the AXI4-Lite
//   subordinate in the register domain, the core-domain ports) are those of amp_regs, under
//   the same names.
// Latency: none added (wires only).
// Handshakes: those of amp_regs, unchanged.
module amp_regs_flat #(
    parameter  int unsigned Config       = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumIrqCauses = 4
) (
    // Register clock domain (200 MHz)
    input  logic                                                 reg_clk_i,
    input  logic                                                 reg_rst_ni,
    // AXI4-Lite write address channel
    input  logic                  [  amp_cfg_pkg::AxilAddrW-1:0] s_axil_awaddr,
    input  logic                  [                         2:0] s_axil_awprot,
    input  logic                                                 s_axil_awvalid,
    output logic                                                 s_axil_awready,
    // AXI4-Lite write data channel
    input  logic                  [  amp_cfg_pkg::AxilDataW-1:0] s_axil_wdata,
    input  logic                  [amp_cfg_pkg::AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                                                 s_axil_wvalid,
    output logic                                                 s_axil_wready,
    // AXI4-Lite write response channel
    output logic                  [                         1:0] s_axil_bresp,
    output logic                                                 s_axil_bvalid,
    input  logic                                                 s_axil_bready,
    // AXI4-Lite read address channel
    input  logic                  [  amp_cfg_pkg::AxilAddrW-1:0] s_axil_araddr,
    input  logic                  [                         2:0] s_axil_arprot,
    input  logic                                                 s_axil_arvalid,
    output logic                                                 s_axil_arready,
    // AXI4-Lite read data channel
    output logic                  [  amp_cfg_pkg::AxilDataW-1:0] s_axil_rdata,
    output logic                  [                         1:0] s_axil_rresp,
    output logic                                                 s_axil_rvalid,
    input  logic                                                 s_axil_rready,
    // Core clock domain (500 MHz)
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Compression path register port (amp_csr_if, host side)
    output logic                                                 cmp_csr_req_valid_o,
    output amp_pkg::amp_csr_req_t                                cmp_csr_req_o,
    input  logic                                                 cmp_csr_rsp_valid_i,
    input  amp_pkg::amp_csr_rsp_t                                cmp_csr_rsp_i,
    // Inflate path register port
    output logic                                                 inf_csr_req_valid_o,
    output amp_pkg::amp_csr_req_t                                inf_csr_req_o,
    input  logic                                                 inf_csr_rsp_valid_i,
    input  amp_pkg::amp_csr_rsp_t                                inf_csr_rsp_i,
    // Queue manager register port
    output logic                                                 qm_csr_req_valid_o,
    output amp_pkg::amp_csr_req_t                                qm_csr_req_o,
    input  logic                                                 qm_csr_rsp_valid_i,
    input  amp_pkg::amp_csr_rsp_t                                qm_csr_rsp_i,
    // Debug and performance unit register port
    output logic                                                 dbg_csr_req_valid_o,
    output amp_pkg::amp_csr_req_t                                dbg_csr_req_o,
    input  logic                                                 dbg_csr_rsp_valid_i,
    input  amp_pkg::amp_csr_rsp_t                                dbg_csr_rsp_i,
    // Cycle counter for completion stamps
    output logic                  [                        63:0] cycle_o,
    // Interrupt causes and the queue of a queue cause
    input  logic                  [            NumIrqCauses-1:0] irq_set_i,
    input  logic                  [      amp_pkg::QueueIdxW-1:0] irq_queue_i,
    // STATUS inputs and CTRL output
    input  logic                                                 status_busy_i,
    input  logic                                                 status_halted_i,
    output logic                                                 ctrl_enable_o,
    // AXI_ATTR: AxCACHE and AxPROT of the AXI4 manager's reads and writes
    output logic                  [                         3:0] axi_arcache_o,
    output logic                  [                         3:0] axi_awcache_o,
    output logic                  [                         2:0] axi_arprot_o,
    output logic                  [                         2:0] axi_awprot_o,
    // Wired interrupt, level
    output logic                                                 irq_o
);

  amp_csr_if cmp_csr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_csr_if inf_csr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_csr_if qm_csr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_csr_if dbg_csr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign cmp_csr_req_valid_o  = cmp_csr_if.req_valid;
  assign cmp_csr_req_o        = cmp_csr_if.req;
  assign cmp_csr_if.rsp_valid = cmp_csr_rsp_valid_i;
  assign cmp_csr_if.rsp       = cmp_csr_rsp_i;
  assign inf_csr_req_valid_o  = inf_csr_if.req_valid;
  assign inf_csr_req_o        = inf_csr_if.req;
  assign inf_csr_if.rsp_valid = inf_csr_rsp_valid_i;
  assign inf_csr_if.rsp       = inf_csr_rsp_i;
  assign qm_csr_req_valid_o   = qm_csr_if.req_valid;
  assign qm_csr_req_o         = qm_csr_if.req;
  assign qm_csr_if.rsp_valid  = qm_csr_rsp_valid_i;
  assign qm_csr_if.rsp        = qm_csr_rsp_i;
  assign dbg_csr_req_valid_o  = dbg_csr_if.req_valid;
  assign dbg_csr_req_o        = dbg_csr_if.req;
  assign dbg_csr_if.rsp_valid = dbg_csr_rsp_valid_i;
  assign dbg_csr_if.rsp       = dbg_csr_rsp_i;

  amp_regs #(
      .Config(Config)
  ) u_regs (
      .reg_clk_i      (reg_clk_i),
      .reg_rst_ni     (reg_rst_ni),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmp_csr        (cmp_csr_if),
      .inf_csr        (inf_csr_if),
      .qm_csr         (qm_csr_if),
      .dbg_csr        (dbg_csr_if),
      .cycle_o        (cycle_o),
      .irq_set_i      (irq_set_i),
      .irq_queue_i    (irq_queue_i),
      .status_busy_i  (status_busy_i),
      .status_halted_i(status_halted_i),
      .ctrl_enable_o  (ctrl_enable_o),
      .axi_arcache_o  (axi_arcache_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_arprot_o   (axi_arprot_o),
      .axi_awprot_o   (axi_awprot_o),
      .irq_o          (irq_o)
  );

endmodule

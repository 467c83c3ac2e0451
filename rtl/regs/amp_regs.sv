// amp_regs: register block top: AXI4-Lite subordinate, clock-domain crossing, address router
//   and the global registers.
// Function: an AXI4-Lite access in the register clock domain crosses to the core domain
//   (amp_axil_sub), is routed by region to a unit register port or to the global registers
//   (amp_reg_router) and its answer returns as BRESP or RRESP. Units whose Present parameter
//   is 0 are answered from the register map by the router (reads 0, writes dropped).
// Latency: about 10 reg_clk_i cycles from the request to the response for a global register
//   with the clocks at 200 and 500 MHz, plus a unit's answer time; one access at a time.
// Handshakes: AXI4-Lite on s_axil_*; amp_csr_if host side on the unit ports (request held
//   until the unit's one-cycle rsp_valid); irq_set_i bits are level or pulse, each cycle high
//   sets the cause.
// Resets: reg_rst_ni and rst_ni are already synchronized to their clocks (amp_rst_sync in the
//   top level) and may be asserted apart (doc/registers.rst, "Resets").
module amp_regs #(
    parameter  int unsigned Config       = amp_cfg_pkg::ConfigServer,
    parameter  bit          CmpPresent   = 1'b1,
    parameter  bit          InfPresent   = 1'b1,
    parameter  bit          QmPresent    = 1'b1,
    parameter  bit          DbgPresent   = 1'b1,
    // IRQ_STATUS causes, in bit order: job error, descriptor fault, counter overflow, doorbell
    // overflow.
    localparam int unsigned NumIrqCauses = 4
) (
    // Register clock domain (200 MHz)
    input  logic                                          reg_clk_i,
    input  logic                                          reg_rst_ni,
    // AXI4-Lite write address channel
    input  logic           [  amp_cfg_pkg::AxilAddrW-1:0] s_axil_awaddr,
    input  logic           [                         2:0] s_axil_awprot,
    input  logic                                          s_axil_awvalid,
    output logic                                          s_axil_awready,
    // AXI4-Lite write data channel
    input  logic           [  amp_cfg_pkg::AxilDataW-1:0] s_axil_wdata,
    input  logic           [amp_cfg_pkg::AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                                          s_axil_wvalid,
    output logic                                          s_axil_wready,
    // AXI4-Lite write response channel
    output logic           [                         1:0] s_axil_bresp,
    output logic                                          s_axil_bvalid,
    input  logic                                          s_axil_bready,
    // AXI4-Lite read address channel
    input  logic           [  amp_cfg_pkg::AxilAddrW-1:0] s_axil_araddr,
    input  logic           [                         2:0] s_axil_arprot,
    input  logic                                          s_axil_arvalid,
    output logic                                          s_axil_arready,
    // AXI4-Lite read data channel
    output logic           [  amp_cfg_pkg::AxilDataW-1:0] s_axil_rdata,
    output logic           [                         1:0] s_axil_rresp,
    output logic                                          s_axil_rvalid,
    input  logic                                          s_axil_rready,
    // Core clock domain (500 MHz)
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Unit register ports
           amp_csr_if.host                                cmp_csr,
           amp_csr_if.host                                inf_csr,
           amp_csr_if.host                                qm_csr,
           amp_csr_if.host                                dbg_csr,
    // Cycle counter for completion stamps
    output logic           [                        63:0] cycle_o,
    // Interrupt causes and the queue of a queue cause
    input  logic           [            NumIrqCauses-1:0] irq_set_i,
    input  logic           [      amp_pkg::QueueIdxW-1:0] irq_queue_i,
    // STATUS inputs and CTRL output
    input  logic                                          status_busy_i,
    input  logic                                          status_halted_i,
    output logic                                          ctrl_enable_o,
    // AXI_ATTR: AxCACHE and AxPROT of the AXI4 manager's reads and writes
    output logic           [                         3:0] axi_arcache_o,
    output logic           [                         3:0] axi_awcache_o,
    output logic           [                         2:0] axi_arprot_o,
    output logic           [                         2:0] axi_awprot_o,
    // Wired interrupt, level
    output logic                                          irq_o
);

  logic                  core_req_valid;
  amp_pkg::amp_csr_req_t core_req;
  logic                  core_rsp_valid;
  amp_pkg::amp_csr_rsp_t core_rsp;

  amp_csr_if u_global_csr (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_axil_sub u_axil_sub (
      .reg_clk_i       (reg_clk_i),
      .reg_rst_ni      (reg_rst_ni),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_req_valid_o(core_req_valid),
      .core_req_o      (core_req),
      .core_rsp_valid_i(core_rsp_valid),
      .core_rsp_i      (core_rsp)
  );

  amp_reg_router #(
      .TimeoutCycles(256),
      .CmpPresent   (CmpPresent),
      .InfPresent   (InfPresent),
      .QmPresent    (QmPresent),
      .DbgPresent   (DbgPresent)
  ) u_reg_router (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(core_req_valid),
      .req_i      (core_req),
      .rsp_valid_o(core_rsp_valid),
      .rsp_o      (core_rsp),
      .global_csr (u_global_csr),
      .cmp_csr    (cmp_csr),
      .inf_csr    (inf_csr),
      .qm_csr     (qm_csr),
      .dbg_csr    (dbg_csr)
  );

  amp_regs_global #(
      .Config(Config)
  ) u_regs_global (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr            (u_global_csr),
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

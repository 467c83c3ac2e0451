// amp_cde_top: Amphora-CDE, a Deflate compression and decompression offload engine.
// Function: descriptor rings in host memory, doorbells and registers on the AXI4-Lite port,
//   all memory traffic (descriptors, sources, destinations, completion records, MSI writes) on
//   the AXI4 manager port. Units: register block, queue manager, read DMA, write DMA,
//   compression path (segment scheduler, feeders, match-search lanes, selectors, token buffers,
//   encoders), inflate path (inflate lanes, copy engines) and the debug and performance unit;
//   doc/architecture.rst.
// Config: 0 server, 1 bring-up (rtl/pkg/amp_cfg_pkg.sv); it sets every size below.
// Clocks: clk_i (500 MHz) for the core and the AXI4 manager; reg_clk_i (200 MHz, asynchronous)
//   for the AXI4-Lite subordinate. Each reset is synchronized to its clock here and reaches
//   each unit through its own reset stage (doc/integration.rst, Resets); the only crossing is
//   the register access inside amp_regs.
// Handshakes: AXI4 and AXI4-Lite (AMBA names, flat ports); irq_o is a level.
module amp_cde_top #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    // Derived; not to be overridden.
    localparam int unsigned AxiDataW = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AxiStrbW = AxiDataW / 8,
    localparam int unsigned AxiAddrW = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned AxiIdW = amp_cfg_pkg::AxiIdW,
    localparam int unsigned AxilAddrW = amp_cfg_pkg::AxilAddrW,
    localparam int unsigned AxilDataW = amp_cfg_pkg::AxilDataW
) (
    // Core and AXI clock, active-low reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Register clock, active-low reset
    input  logic                   reg_clk_i,
    input  logic                   reg_rst_ni,
    // AXI4 manager: write address channel
    output logic [     AxiIdW-1:0] m_axi_awid,
    output logic [   AxiAddrW-1:0] m_axi_awaddr,
    output logic [            7:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    // AXI4 manager: write data channel
    output logic [   AxiDataW-1:0] m_axi_wdata,
    output logic [   AxiStrbW-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    // AXI4 manager: write response channel
    input  logic [     AxiIdW-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    // AXI4 manager: read address channel
    output logic [     AxiIdW-1:0] m_axi_arid,
    output logic [   AxiAddrW-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    // AXI4 manager: read data channel
    input  logic [     AxiIdW-1:0] m_axi_rid,
    input  logic [   AxiDataW-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    // AXI4-Lite subordinate (reg_clk_i): write address, data, response
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    // AXI4-Lite subordinate (reg_clk_i): read address, data
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // Wired interrupt: errors and counter overflow
    output logic                   irq_o
);

  localparam int unsigned NumCmpLanes = amp_cfg_pkg::num_cmp_lanes(Config);
  localparam int unsigned NumInfLanes = amp_cfg_pkg::num_inf_lanes(Config);
  localparam int unsigned NumRdReq = amp_cfg_pkg::num_rd_requesters(Config);
  localparam int unsigned NumWrReq = amp_cfg_pkg::num_wr_requesters(Config);
  // Requester indices on both DMAs: 0 the queue manager, then the compression lanes, then the
  // inflate lanes; the read DMA has after them the encoders' source re-read requesters.
  localparam int unsigned ReqCmpFirst = 1;
  localparam int unsigned ReqCmpLast = NumCmpLanes;
  localparam int unsigned ReqInfFirst = NumCmpLanes + 1;
  localparam int unsigned ReqInfLast = NumCmpLanes + NumInfLanes;
  localparam int unsigned ReqRereadFirst = ReqInfLast + 1;
  localparam int unsigned ReqRereadLast = ReqInfLast + NumCmpLanes;
  // The segment scheduler's output mover: after the re-read requesters on the read DMA, after
  // the inflate lanes on the write DMA. The debug unit's job trace ring: after the mover.
  localparam int unsigned ReqMoveRd = ReqRereadLast + 1;
  localparam int unsigned ReqMoveWr = ReqInfLast + 1;
  localparam int unsigned ReqTraceRing = ReqMoveWr + 1;
  // Interrupt causes of the global IRQ_STATUS register.
  localparam int unsigned IrqJobErr = 0;
  localparam int unsigned IrqDescFault = 1;
  localparam int unsigned IrqCounterOvf = 2;
  localparam int unsigned IrqDoorbellOvf = 3;
  localparam int unsigned NumIrqCauses = 4;
  // AxCACHE and AxPROT out of reset (AXI_ATTR's reset value): normal, non-cacheable,
  // bufferable; unprivileged, secure, data.
  localparam logic [3:0] AxCacheReset = 4'b0011;
  localparam logic [2:0] AxProtReset = 3'b000;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_cde_top: Config must be 0 (server) or 1 (bring-up)");
  end
  if (NumRdReq != ReqMoveRd + 1 || NumWrReq != ReqTraceRing + 1) begin : gen_check_requesters
    $fatal(1, "amp_cde_top: requester counts do not match the lane counts");
  end

  // -------------------------------------------------------------------------------------------
  // Resets
  // -------------------------------------------------------------------------------------------
  // Each raw reset reaches one amp_rst_sync; its output goes only to the reset stages
  // (amp_rst_pipe) of the units of its domain, one stage per unit, so that no unit and no
  // synchronizer chain of the register crossing hangs on the synchronizer's output. All stages
  // of a domain have the same depth: every unit of the domain leaves reset in the same cycle.
  // RstTop serves the top's own registers, the status blocks and the interfaces (whose reset
  // only arms the bound checkers).
  localparam int unsigned CoreRstStages = 2;
  localparam int unsigned RegRstStages = 1;
  localparam int unsigned RstRegs = 0;
  localparam int unsigned RstQm = 1;
  localparam int unsigned RstCmp = 2;
  localparam int unsigned RstInf = 3;
  localparam int unsigned RstDbg = 4;
  localparam int unsigned RstRdma = 5;
  localparam int unsigned RstWdma = 6;
  localparam int unsigned RstTop = 7;
  localparam int unsigned NumCoreRst = 8;

  logic                  core_rst_sync_n;
  logic                  reg_rst_sync_n;
  logic [NumCoreRst-1:0] unit_rst_n;
  logic                  rst_n;
  logic                  reg_rst_n;

  amp_rst_sync u_rst_sync_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_sync_n)
  );

  amp_rst_sync u_rst_sync_reg (
      .clk_i (reg_clk_i),
      .rst_ni(reg_rst_ni),
      .rst_no(reg_rst_sync_n)
  );

  for (genvar unit = 0; unit < NumCoreRst; unit++) begin : gen_core_rst
    amp_rst_pipe #(
        .Stages(CoreRstStages)
    ) u_rst_pipe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .sync_rst_ni(core_rst_sync_n),
        .rst_no     (unit_rst_n[unit])
    );
  end

  amp_rst_pipe #(
      .Stages(RegRstStages)
  ) u_rst_pipe_reg (
      .clk_i      (reg_clk_i),
      .rst_ni     (reg_rst_ni),
      .sync_rst_ni(reg_rst_sync_n),
      .rst_no     (reg_rst_n)
  );

  assign rst_n = unit_rst_n[RstTop];

  // -------------------------------------------------------------------------------------------
  // Unit interfaces
  // -------------------------------------------------------------------------------------------
  amp_csr_if u_cmp_csr (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_csr_if u_inf_csr (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_csr_if u_qm_csr (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_csr_if u_dbg_csr (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );

  amp_job_if u_cmp_job (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_job_if u_inf_job (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );

  amp_rd_if #(
      .DataW(AxiDataW)
  ) u_rd[NumRdReq] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_wr_if #(
      .DataW(AxiDataW)
  ) u_wr[NumWrReq] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );

  amp_axi_rd_if #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW),
      .IdW  (AxiIdW)
  ) u_axi_rd (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_axi_wr_if #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW),
      .IdW  (AxiIdW)
  ) u_axi_wr (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );

  logic                  [                  63:0]       cycle;
  logic                  [      NumIrqCauses-1:0]       irq_set;
  logic                                                 irq_job_err;
  logic                                                 irq_fault;
  logic                                                 irq_db_ovf;
  logic                                                 ctrl_enable;
  logic                  [                   3:0]       attr_arcache;
  logic                  [                   3:0]       attr_awcache;
  logic                  [                   2:0]       attr_arprot;
  logic                  [                   2:0]       attr_awprot;
  logic                                                 cmp_busy;
  logic                                                 qm_busy;
  logic                  [amp_pkg::QueueIdxW-1:0]       irq_queue;
  logic                  [       NumInfLanes-1:0]       inf_lane_busy;
  logic                  [       NumInfLanes-1:0][ 7:0] inf_last_err;
  logic                  [       NumCmpLanes-1:0][31:0] bank_drops;
  logic                  [       NumInfLanes-1:0][31:0] inf_status;

  // Debug and performance unit: events, halt and step, status
  amp_pkg::amp_qm_evt_t                                 qm_evt;
  amp_pkg::amp_cmp_evt_t                                cmp_evt;
  amp_pkg::amp_inf_evt_t                                inf_evt;
  logic                                                 dbg_halt;
  logic                                                 dbg_step;
  logic                                                 dbg_halted;
  logic                                                 dbg_cnt_ovf;

  // Debug window targets and block holds of the lanes
  amp_dbg_win_if u_win_cmp_hash[NumCmpLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_dbg_win_if u_win_cmp_hist[NumCmpLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_dbg_win_if u_win_cmp_codes[NumCmpLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_dbg_win_if u_win_inf_hist[NumInfLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_dbg_blk_if u_blk_cmp[NumCmpLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );
  amp_dbg_blk_if u_blk_inf[NumInfLanes] (
      .clk_i (clk_i),
      .rst_ni(rst_n)
  );

  // -------------------------------------------------------------------------------------------
  // Register block
  // -------------------------------------------------------------------------------------------
  always_comb begin
    irq_set                 = '0;
    irq_set[IrqJobErr]      = irq_job_err;
    irq_set[IrqDescFault]   = irq_fault;
    irq_set[IrqCounterOvf]  = dbg_cnt_ovf;
    irq_set[IrqDoorbellOvf] = irq_db_ovf;
  end

  amp_regs #(
      .Config    (Config),
      .CmpPresent(1'b1),
      .InfPresent(1'b1),
      .QmPresent (1'b1),
      .DbgPresent(1'b1)
  ) u_regs (
      .reg_clk_i      (reg_clk_i),
      .reg_rst_ni     (reg_rst_n),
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
      .rst_ni         (unit_rst_n[RstRegs]),
      .cmp_csr        (u_cmp_csr),
      .inf_csr        (u_inf_csr),
      .qm_csr         (u_qm_csr),
      .dbg_csr        (u_dbg_csr),
      .cycle_o        (cycle),
      .irq_set_i      (irq_set),
      .irq_queue_i    (irq_queue),
      .status_busy_i  (qm_busy || cmp_busy || (|inf_lane_busy)),
      .status_halted_i(dbg_halted),
      .ctrl_enable_o  (ctrl_enable),
      .axi_arcache_o  (attr_arcache),
      .axi_awcache_o  (attr_awcache),
      .axi_arprot_o   (attr_arprot),
      .axi_awprot_o   (attr_awprot),
      .irq_o          (irq_o)
  );

  // Compression and inflate status registers (HASH_BANK_DROP[lane], INF_STATUS[lane]).
  amp_csr_status #(
      .NumWords  (NumCmpLanes),
      .RegionBits(8)
  ) u_cmp_status (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .csr     (u_cmp_csr),
      .status_i(bank_drops)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < NumInfLanes; lane++) begin
      inf_status[lane] = {16'b0, inf_last_err[lane], 7'b0, inf_lane_busy[lane]};
    end
  end

  amp_csr_status #(
      .NumWords  (NumInfLanes),
      .RegionBits(8)
  ) u_inf_status (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .csr     (u_inf_csr),
      .status_i(inf_status)
  );

  // -------------------------------------------------------------------------------------------
  // Queue manager
  // -------------------------------------------------------------------------------------------
  amp_qm #(
      .Config(Config)
  ) u_qm (
      .clk_i        (clk_i),
      .rst_ni       (unit_rst_n[RstQm]),
      .csr          (u_qm_csr),
      .cycle_i      (cycle),
      .desc_rd      (u_rd[0]),
      .cmpl_wr      (u_wr[0]),
      .cmp_job      (u_cmp_job),
      .inf_job      (u_inf_job),
      .ctrl_enable_i(ctrl_enable),
      .busy_o       (qm_busy),
      .irq_job_err_o(irq_job_err),
      .irq_fault_o  (irq_fault),
      .irq_db_ovf_o (irq_db_ovf),
      .irq_queue_o  (irq_queue),
      .dbg_halt_i   (dbg_halt),
      .dbg_step_i   (dbg_step),
      .dbg_evt_o    (qm_evt)
  );

  // -------------------------------------------------------------------------------------------
  // Compression and inflate paths
  // -------------------------------------------------------------------------------------------
  amp_cmp_path #(
      .Config(Config)
  ) u_cmp_path (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n[RstCmp]),
      .job_qm      (u_cmp_job),
      .rd_dma      (u_rd[ReqCmpFirst:ReqCmpLast]),
      .reread_dma  (u_rd[ReqRereadFirst:ReqRereadLast]),
      .wr          (u_wr[ReqCmpFirst:ReqCmpLast]),
      .rd_move     (u_rd[ReqMoveRd]),
      .wr_move     (u_wr[ReqMoveWr]),
      .bank_drops_o(bank_drops),
      .busy_o      (cmp_busy),
      .dbg_evt_o   (cmp_evt),
      .win_hash    (u_win_cmp_hash),
      .win_hist    (u_win_cmp_hist),
      .win_codes   (u_win_cmp_codes),
      .blk         (u_blk_cmp)
  );

  amp_inf_path #(
      .Config(Config)
  ) u_inf_path (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n[RstInf]),
      .job_qm         (u_inf_job),
      .rd_dma         (u_rd[ReqInfFirst:ReqInfLast]),
      .wr             (u_wr[ReqInfFirst:ReqInfLast]),
      .lane_busy_o    (inf_lane_busy),
      .lane_last_err_o(inf_last_err),
      .dbg_evt_o      (inf_evt),
      .win_hist       (u_win_inf_hist),
      .blk            (u_blk_inf)
  );

  // -------------------------------------------------------------------------------------------
  // Debug and performance unit
  // -------------------------------------------------------------------------------------------
  amp_dbg #(
      .Config(Config)
  ) u_dbg (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n[RstDbg]),
      .csr           (u_dbg_csr),
      .cycle_i       (cycle),
      .qm_evt_i      (qm_evt),
      .cmp_evt_i     (cmp_evt),
      .inf_evt_i     (inf_evt),
      .axi_rd        (u_axi_rd),
      .axi_wr        (u_axi_wr),
      .ring_wr       (u_wr[ReqTraceRing]),
      .halt_o        (dbg_halt),
      .step_o        (dbg_step),
      .engines_idle_i(!cmp_busy && !(|inf_lane_busy)),
      .blk_cmp       (u_blk_cmp),
      .blk_inf       (u_blk_inf),
      .win_cmp_hash  (u_win_cmp_hash),
      .win_cmp_hist  (u_win_cmp_hist),
      .win_cmp_codes (u_win_cmp_codes),
      .win_inf_hist  (u_win_inf_hist),
      .halted_o      (dbg_halted),
      .cnt_ovf_o     (dbg_cnt_ovf)
  );

  // -------------------------------------------------------------------------------------------
  // DMAs and the AXI4 manager port
  // -------------------------------------------------------------------------------------------
  amp_rdma #(
      .Config(Config)
  ) u_rdma (
      .clk_i (clk_i),
      .rst_ni(unit_rst_n[RstRdma]),
      .rd    (u_rd),
      .axi   (u_axi_rd)
  );

  amp_wdma #(
      .Config(Config)
  ) u_wdma (
      .clk_i (clk_i),
      .rst_ni(unit_rst_n[RstWdma]),
      .wr    (u_wr),
      .axi   (u_axi_wr)
  );

  // AXI_ATTR reaches AxCACHE and AxPROT only while no address waits for its ready on that
  // channel, so a register write never changes the payload of a pending AR or AW.
  logic [3:0] ar_cache_q;
  logic [3:0] aw_cache_q;
  logic [2:0] ar_prot_q;
  logic [2:0] aw_prot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_cache_q <= AxCacheReset;
      ar_prot_q  <= AxProtReset;
    end else if (!(m_axi_arvalid && !m_axi_arready)) begin
      ar_cache_q <= attr_arcache;
      ar_prot_q  <= attr_arprot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      aw_cache_q <= AxCacheReset;
      aw_prot_q  <= AxProtReset;
    end else if (!(m_axi_awvalid && !m_axi_awready)) begin
      aw_cache_q <= attr_awcache;
      aw_prot_q  <= attr_awprot;
    end
  end

  // The manager never locks; AxCACHE and AxPROT come from AXI_ATTR, every other field from
  // the DMAs (whose own attribute outputs are unused here).
  logic unused_dma_attr;
  assign unused_dma_attr  = ^{u_axi_rd.arcache, u_axi_rd.arprot, u_axi_wr.awcache, u_axi_wr.awprot};
  assign m_axi_awid       = u_axi_wr.awid;
  assign m_axi_awaddr     = u_axi_wr.awaddr;
  assign m_axi_awlen      = u_axi_wr.awlen;
  assign m_axi_awsize     = u_axi_wr.awsize;
  assign m_axi_awburst    = u_axi_wr.awburst;
  assign m_axi_awlock     = 1'b0;
  assign m_axi_awcache    = aw_cache_q;
  assign m_axi_awprot     = aw_prot_q;
  assign m_axi_awvalid    = u_axi_wr.awvalid;
  assign u_axi_wr.awready = m_axi_awready;
  assign m_axi_wdata      = u_axi_wr.wdata;
  assign m_axi_wstrb      = u_axi_wr.wstrb;
  assign m_axi_wlast      = u_axi_wr.wlast;
  assign m_axi_wvalid     = u_axi_wr.wvalid;
  assign u_axi_wr.wready  = m_axi_wready;
  assign u_axi_wr.bid     = m_axi_bid;
  assign u_axi_wr.bresp   = m_axi_bresp;
  assign u_axi_wr.bvalid  = m_axi_bvalid;
  assign m_axi_bready     = u_axi_wr.bready;

  assign m_axi_arid       = u_axi_rd.arid;
  assign m_axi_araddr     = u_axi_rd.araddr;
  assign m_axi_arlen      = u_axi_rd.arlen;
  assign m_axi_arsize     = u_axi_rd.arsize;
  assign m_axi_arburst    = u_axi_rd.arburst;
  assign m_axi_arlock     = 1'b0;
  assign m_axi_arcache    = ar_cache_q;
  assign m_axi_arprot     = ar_prot_q;
  assign m_axi_arvalid    = u_axi_rd.arvalid;
  assign u_axi_rd.arready = m_axi_arready;
  assign u_axi_rd.rid     = m_axi_rid;
  assign u_axi_rd.rdata   = m_axi_rdata;
  assign u_axi_rd.rresp   = m_axi_rresp;
  assign u_axi_rd.rlast   = m_axi_rlast;
  assign u_axi_rd.rvalid  = m_axi_rvalid;
  assign m_axi_rready     = u_axi_rd.rready;

endmodule

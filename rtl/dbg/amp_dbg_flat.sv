// amp_dbg_flat: amp_dbg with flat ports, for unit synthesis and timing and for integrations
//   that do not use SystemVerilog interfaces.
// Function: instantiates the debug and performance unit of configuration Config; each
//   interface port of amp_dbg becomes a group of ports named after its signals: csr_*
//   (amp_csr_if, unit side), axi_* (the AXI4 channels it observes), ring_* (amp_wr_if,
//   requester side), blk_cmp_* and blk_inf_* (amp_dbg_blk_if, one bit a lane) and win_*_*
//   (amp_dbg_win_if, requester side, one element a lane); the other ports are those of amp_dbg.
// Latency: none added (wires only).
// Handshakes: those of amp_dbg, unchanged.
module amp_dbg_flat #(
    parameter  int unsigned Config  = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumCmp  = amp_cfg_pkg::num_cmp_lanes(Config),
    localparam int unsigned NumInf  = amp_cfg_pkg::num_inf_lanes(Config),
    localparam int unsigned DataW   = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW   = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned IdW     = amp_cfg_pkg::AxiIdW,
    localparam int unsigned DBytesW = $clog2(DataW / 8 + 1),
    localparam int unsigned WinW    = amp_pkg::DbgWinAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Register port (amp_csr_if, unit side): the PERF, TRACE and DBG regions
    input  logic                                          csr_req_valid_i,
    input  amp_pkg::amp_csr_req_t                         csr_req_i,
    output logic                                          csr_rsp_valid_o,
    output amp_pkg::amp_csr_rsp_t                         csr_rsp_o,
    // Cycle counter of the register block
    input  logic                  [       63:0]           cycle_i,
    // Unit events, registered at their source
    input  amp_pkg::amp_qm_evt_t                          qm_evt_i,
    input  amp_pkg::amp_cmp_evt_t                         cmp_evt_i,
    input  amp_pkg::amp_inf_evt_t                         inf_evt_i,
    // AXI4 read channels (observed)
    input  logic                  [    IdW-1:0]           axi_arid_i,
    input  logic                  [  AddrW-1:0]           axi_araddr_i,
    input  logic                  [        7:0]           axi_arlen_i,
    input  logic                  [        2:0]           axi_arsize_i,
    input  logic                  [        1:0]           axi_arburst_i,
    input  logic                  [        3:0]           axi_arcache_i,
    input  logic                  [        2:0]           axi_arprot_i,
    input  logic                                          axi_arvalid_i,
    input  logic                                          axi_arready_i,
    input  logic                  [    IdW-1:0]           axi_rid_i,
    input  logic                  [  DataW-1:0]           axi_rdata_i,
    input  logic                  [        1:0]           axi_rresp_i,
    input  logic                                          axi_rlast_i,
    input  logic                                          axi_rvalid_i,
    input  logic                                          axi_rready_i,
    // AXI4 write channels (observed)
    input  logic                  [    IdW-1:0]           axi_awid_i,
    input  logic                  [  AddrW-1:0]           axi_awaddr_i,
    input  logic                  [        7:0]           axi_awlen_i,
    input  logic                  [        2:0]           axi_awsize_i,
    input  logic                  [        1:0]           axi_awburst_i,
    input  logic                  [        3:0]           axi_awcache_i,
    input  logic                  [        2:0]           axi_awprot_i,
    input  logic                                          axi_awvalid_i,
    input  logic                                          axi_awready_i,
    input  logic                  [  DataW-1:0]           axi_wdata_i,
    input  logic                  [DataW/8-1:0]           axi_wstrb_i,
    input  logic                                          axi_wlast_i,
    input  logic                                          axi_wvalid_i,
    input  logic                                          axi_wready_i,
    input  logic                  [    IdW-1:0]           axi_bid_i,
    input  logic                  [        1:0]           axi_bresp_i,
    input  logic                                          axi_bvalid_i,
    input  logic                                          axi_bready_i,
    // Trace ring write requester (amp_wr_if)
    output logic                                          ring_cmd_valid_o,
    input  logic                                          ring_cmd_ready_i,
    output logic                  [  AddrW-1:0]           ring_cmd_addr_o,
    output logic                  [       31:0]           ring_cmd_cap_o,
    output logic                                          ring_dat_valid_o,
    input  logic                                          ring_dat_ready_i,
    output logic                  [  DataW-1:0]           ring_dat_data_o,
    output logic                  [DBytesW-1:0]           ring_dat_bytes_o,
    output logic                                          ring_dat_last_o,
    input  logic                                          ring_done_valid_i,
    output logic                                          ring_done_ready_o,
    input  amp_pkg::amp_err_e                             ring_done_err_i,
    input  logic                  [       31:0]           ring_done_bytes_i,
    // Halt and step of the queue manager's dispatch; engines hold no job
    output logic                                          halt_o,
    output logic                                          step_o,
    input  logic                                          engines_idle_i,
    // Block-boundary hold and step of each compression and inflate lane (amp_dbg_blk_if)
    output logic                  [ NumCmp-1:0]           blk_cmp_hold_o,
    output logic                  [ NumCmp-1:0]           blk_cmp_step_o,
    input  logic                  [ NumCmp-1:0]           blk_cmp_held_i,
    output logic                  [ NumInf-1:0]           blk_inf_hold_o,
    output logic                  [ NumInf-1:0]           blk_inf_step_o,
    input  logic                  [ NumInf-1:0]           blk_inf_held_i,
    // Debug window read ports (amp_dbg_win_if): compression lanes' hash tables
    output logic                  [ NumCmp-1:0]           win_cmp_hash_req_valid_o,
    input  logic                  [ NumCmp-1:0]           win_cmp_hash_req_ready_i,
    output logic                  [ NumCmp-1:0][WinW-1:0] win_cmp_hash_req_addr_o,
    input  logic                  [ NumCmp-1:0]           win_cmp_hash_rsp_valid_i,
    input  logic                  [ NumCmp-1:0]           win_cmp_hash_rsp_err_i,
    input  logic                  [ NumCmp-1:0][    31:0] win_cmp_hash_rsp_data_i,
    // ... compression lanes' histograms
    output logic                  [ NumCmp-1:0]           win_cmp_hist_req_valid_o,
    input  logic                  [ NumCmp-1:0]           win_cmp_hist_req_ready_i,
    output logic                  [ NumCmp-1:0][WinW-1:0] win_cmp_hist_req_addr_o,
    input  logic                  [ NumCmp-1:0]           win_cmp_hist_rsp_valid_i,
    input  logic                  [ NumCmp-1:0]           win_cmp_hist_rsp_err_i,
    input  logic                  [ NumCmp-1:0][    31:0] win_cmp_hist_rsp_data_i,
    // ... compression lanes' code tables
    output logic                  [ NumCmp-1:0]           win_cmp_codes_req_valid_o,
    input  logic                  [ NumCmp-1:0]           win_cmp_codes_req_ready_i,
    output logic                  [ NumCmp-1:0][WinW-1:0] win_cmp_codes_req_addr_o,
    input  logic                  [ NumCmp-1:0]           win_cmp_codes_rsp_valid_i,
    input  logic                  [ NumCmp-1:0]           win_cmp_codes_rsp_err_i,
    input  logic                  [ NumCmp-1:0][    31:0] win_cmp_codes_rsp_data_i,
    // ... inflate lanes' histories
    output logic                  [ NumInf-1:0]           win_inf_hist_req_valid_o,
    input  logic                  [ NumInf-1:0]           win_inf_hist_req_ready_i,
    output logic                  [ NumInf-1:0][WinW-1:0] win_inf_hist_req_addr_o,
    input  logic                  [ NumInf-1:0]           win_inf_hist_rsp_valid_i,
    input  logic                  [ NumInf-1:0]           win_inf_hist_rsp_err_i,
    input  logic                  [ NumInf-1:0][    31:0] win_inf_hist_rsp_data_i,
    // Status: halted, counter overflow (IRQ cause, level)
    output logic                                          halted_o,
    output logic                                          cnt_ovf_o
);

  amp_csr_if csr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_axi_rd_if #(
      .AddrW(AddrW),
      .DataW(DataW),
      .IdW  (IdW)
  ) axi_rd_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_axi_wr_if #(
      .AddrW(AddrW),
      .DataW(DataW),
      .IdW  (IdW)
  ) axi_wr_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_wr_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (32)
  ) ring_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_dbg_blk_if blk_cmp_if[NumCmp] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_dbg_blk_if blk_inf_if[NumInf] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_dbg_win_if win_cmp_hash_if[NumCmp] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_dbg_win_if win_cmp_hist_if[NumCmp] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_dbg_win_if win_cmp_codes_if[NumCmp] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );
  amp_dbg_win_if win_inf_hist_if[NumInf] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign csr_if.req_valid   = csr_req_valid_i;
  assign csr_if.req         = csr_req_i;
  assign csr_rsp_valid_o    = csr_if.rsp_valid;
  assign csr_rsp_o          = csr_if.rsp;

  assign axi_rd_if.arid     = axi_arid_i;
  assign axi_rd_if.araddr   = axi_araddr_i;
  assign axi_rd_if.arlen    = axi_arlen_i;
  assign axi_rd_if.arsize   = axi_arsize_i;
  assign axi_rd_if.arburst  = axi_arburst_i;
  assign axi_rd_if.arcache  = axi_arcache_i;
  assign axi_rd_if.arprot   = axi_arprot_i;
  assign axi_rd_if.arvalid  = axi_arvalid_i;
  assign axi_rd_if.arready  = axi_arready_i;
  assign axi_rd_if.rid      = axi_rid_i;
  assign axi_rd_if.rdata    = axi_rdata_i;
  assign axi_rd_if.rresp    = axi_rresp_i;
  assign axi_rd_if.rlast    = axi_rlast_i;
  assign axi_rd_if.rvalid   = axi_rvalid_i;
  assign axi_rd_if.rready   = axi_rready_i;

  assign axi_wr_if.awid     = axi_awid_i;
  assign axi_wr_if.awaddr   = axi_awaddr_i;
  assign axi_wr_if.awlen    = axi_awlen_i;
  assign axi_wr_if.awsize   = axi_awsize_i;
  assign axi_wr_if.awburst  = axi_awburst_i;
  assign axi_wr_if.awcache  = axi_awcache_i;
  assign axi_wr_if.awprot   = axi_awprot_i;
  assign axi_wr_if.awvalid  = axi_awvalid_i;
  assign axi_wr_if.awready  = axi_awready_i;
  assign axi_wr_if.wdata    = axi_wdata_i;
  assign axi_wr_if.wstrb    = axi_wstrb_i;
  assign axi_wr_if.wlast    = axi_wlast_i;
  assign axi_wr_if.wvalid   = axi_wvalid_i;
  assign axi_wr_if.wready   = axi_wready_i;
  assign axi_wr_if.bid      = axi_bid_i;
  assign axi_wr_if.bresp    = axi_bresp_i;
  assign axi_wr_if.bvalid   = axi_bvalid_i;
  assign axi_wr_if.bready   = axi_bready_i;

  assign ring_cmd_valid_o   = ring_if.cmd_valid;
  assign ring_if.cmd_ready  = ring_cmd_ready_i;
  assign ring_cmd_addr_o    = ring_if.cmd_addr;
  assign ring_cmd_cap_o     = ring_if.cmd_cap;
  assign ring_dat_valid_o   = ring_if.dat_valid;
  assign ring_if.dat_ready  = ring_dat_ready_i;
  assign ring_dat_data_o    = ring_if.dat_data;
  assign ring_dat_bytes_o   = ring_if.dat_bytes;
  assign ring_dat_last_o    = ring_if.dat_last;
  assign ring_if.done_valid = ring_done_valid_i;
  assign ring_done_ready_o  = ring_if.done_ready;
  assign ring_if.done_err   = ring_done_err_i;
  assign ring_if.done_bytes = ring_done_bytes_i;

  for (genvar l = 0; l < NumCmp; l++) begin : gen_cmp
    assign blk_cmp_hold_o[l]             = blk_cmp_if[l].hold;
    assign blk_cmp_step_o[l]             = blk_cmp_if[l].step;
    assign blk_cmp_if[l].held            = blk_cmp_held_i[l];

    assign win_cmp_hash_req_valid_o[l]   = win_cmp_hash_if[l].req_valid;
    assign win_cmp_hash_if[l].req_ready  = win_cmp_hash_req_ready_i[l];
    assign win_cmp_hash_req_addr_o[l]    = win_cmp_hash_if[l].req_addr;
    assign win_cmp_hash_if[l].rsp_valid  = win_cmp_hash_rsp_valid_i[l];
    assign win_cmp_hash_if[l].rsp_err    = win_cmp_hash_rsp_err_i[l];
    assign win_cmp_hash_if[l].rsp_data   = win_cmp_hash_rsp_data_i[l];

    assign win_cmp_hist_req_valid_o[l]   = win_cmp_hist_if[l].req_valid;
    assign win_cmp_hist_if[l].req_ready  = win_cmp_hist_req_ready_i[l];
    assign win_cmp_hist_req_addr_o[l]    = win_cmp_hist_if[l].req_addr;
    assign win_cmp_hist_if[l].rsp_valid  = win_cmp_hist_rsp_valid_i[l];
    assign win_cmp_hist_if[l].rsp_err    = win_cmp_hist_rsp_err_i[l];
    assign win_cmp_hist_if[l].rsp_data   = win_cmp_hist_rsp_data_i[l];

    assign win_cmp_codes_req_valid_o[l]  = win_cmp_codes_if[l].req_valid;
    assign win_cmp_codes_if[l].req_ready = win_cmp_codes_req_ready_i[l];
    assign win_cmp_codes_req_addr_o[l]   = win_cmp_codes_if[l].req_addr;
    assign win_cmp_codes_if[l].rsp_valid = win_cmp_codes_rsp_valid_i[l];
    assign win_cmp_codes_if[l].rsp_err   = win_cmp_codes_rsp_err_i[l];
    assign win_cmp_codes_if[l].rsp_data  = win_cmp_codes_rsp_data_i[l];
  end

  for (genvar l = 0; l < NumInf; l++) begin : gen_inf
    assign blk_inf_hold_o[l]            = blk_inf_if[l].hold;
    assign blk_inf_step_o[l]            = blk_inf_if[l].step;
    assign blk_inf_if[l].held           = blk_inf_held_i[l];

    assign win_inf_hist_req_valid_o[l]  = win_inf_hist_if[l].req_valid;
    assign win_inf_hist_if[l].req_ready = win_inf_hist_req_ready_i[l];
    assign win_inf_hist_req_addr_o[l]   = win_inf_hist_if[l].req_addr;
    assign win_inf_hist_if[l].rsp_valid = win_inf_hist_rsp_valid_i[l];
    assign win_inf_hist_if[l].rsp_err   = win_inf_hist_rsp_err_i[l];
    assign win_inf_hist_if[l].rsp_data  = win_inf_hist_rsp_data_i[l];
  end

  // The unit observes the channels' handshakes, IDs and responses only; the address,
  // attribute and data fields reach the interface for completeness and are not read.
  logic unused_axi_fields;

  assign unused_axi_fields = ^{
    axi_rd_if.araddr,
    axi_rd_if.arlen,
    axi_rd_if.arsize,
    axi_rd_if.arburst,
    axi_rd_if.arcache,
    axi_rd_if.arprot,
    axi_rd_if.rdata,
    axi_wr_if.awid,
    axi_wr_if.awaddr,
    axi_wr_if.awlen,
    axi_wr_if.awsize,
    axi_wr_if.awburst,
    axi_wr_if.awcache,
    axi_wr_if.awprot,
    axi_wr_if.awvalid,
    axi_wr_if.awready,
    axi_wr_if.wdata,
    axi_wr_if.wstrb,
    axi_wr_if.wlast
  };

  amp_dbg #(
      .Config(Config)
  ) u_dbg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr           (csr_if),
      .cycle_i       (cycle_i),
      .qm_evt_i      (qm_evt_i),
      .cmp_evt_i     (cmp_evt_i),
      .inf_evt_i     (inf_evt_i),
      .axi_rd        (axi_rd_if),
      .axi_wr        (axi_wr_if),
      .ring_wr       (ring_if),
      .halt_o        (halt_o),
      .step_o        (step_o),
      .engines_idle_i(engines_idle_i),
      .blk_cmp       (blk_cmp_if),
      .blk_inf       (blk_inf_if),
      .win_cmp_hash  (win_cmp_hash_if),
      .win_cmp_hist  (win_cmp_hist_if),
      .win_cmp_codes (win_cmp_codes_if),
      .win_inf_hist  (win_inf_hist_if),
      .halted_o      (halted_o),
      .cnt_ovf_o     (cnt_ovf_o)
  );

endmodule

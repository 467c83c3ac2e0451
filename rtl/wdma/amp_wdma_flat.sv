// amp_wdma_flat: amp_wdma with flat ports, for unit synthesis and timing and for integrations
//   that do not use SystemVerilog interfaces.
// Function: instantiates the write DMA of configuration Config with NumReq requester
//   interfaces and one AXI4 write interface; requester signals are flat vectors indexed by
//   requester (requester i owns bits [i*Width +: Width]), the AXI4 channels are m_axi_*.
// Latency: none added (wires only).
// Handshakes: those of amp_wr_if and AXI4, unchanged.
module amp_wdma_flat #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumReq = amp_cfg_pkg::num_wr_requesters(Config),
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned StrbW  = DataW / 8,
    localparam int unsigned AddrW  = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned IdW    = amp_cfg_pkg::AxiIdW,
    localparam int unsigned LenW   = 32,
    localparam int unsigned BytesW = $clog2(DataW / 8 + 1),
    localparam int unsigned ErrW   = $bits(amp_pkg::amp_err_e)
) (
    // Clock and synchronous active-low reset
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Requesters: command
    input  logic [       NumReq-1:0] cmd_valid_i,
    output logic [       NumReq-1:0] cmd_ready_o,
    input  logic [ NumReq*AddrW-1:0] cmd_addr_i,
    input  logic [  NumReq*LenW-1:0] cmd_cap_i,
    // Requesters: data
    input  logic [       NumReq-1:0] dat_valid_i,
    output logic [       NumReq-1:0] dat_ready_o,
    input  logic [ NumReq*DataW-1:0] dat_data_i,
    input  logic [NumReq*BytesW-1:0] dat_bytes_i,
    input  logic [       NumReq-1:0] dat_last_i,
    // Requesters: done reports
    output logic [       NumReq-1:0] done_valid_o,
    input  logic [       NumReq-1:0] done_ready_i,
    output logic [  NumReq*ErrW-1:0] done_err_o,
    output logic [  NumReq*LenW-1:0] done_bytes_o,
    // Requesters: beats answered OKAY of the open command, its first error response
    output logic [  NumReq*LenW-1:0] ack_beats_o,
    output logic [       NumReq-1:0] ack_err_o,
    // AXI4 write channels
    output logic [          IdW-1:0] m_axi_awid,
    output logic [        AddrW-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic [              3:0] m_axi_awcache,
    output logic [              2:0] m_axi_awprot,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [        DataW-1:0] m_axi_wdata,
    output logic [        StrbW-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [          IdW-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready
);

  amp_wr_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (LenW)
  ) u_wr[NumReq] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_axi_wr_if #(
      .AddrW(AddrW),
      .DataW(DataW),
      .IdW  (IdW)
  ) u_axi (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  for (genvar i = 0; i < NumReq; i++) begin : gen_req
    assign u_wr[i].cmd_valid          = cmd_valid_i[i];
    assign cmd_ready_o[i]             = u_wr[i].cmd_ready;
    assign u_wr[i].cmd_addr           = cmd_addr_i[i*AddrW+:AddrW];
    assign u_wr[i].cmd_cap            = cmd_cap_i[i*LenW+:LenW];
    assign u_wr[i].dat_valid          = dat_valid_i[i];
    assign dat_ready_o[i]             = u_wr[i].dat_ready;
    assign u_wr[i].dat_data           = dat_data_i[i*DataW+:DataW];
    assign u_wr[i].dat_bytes          = dat_bytes_i[i*BytesW+:BytesW];
    assign u_wr[i].dat_last           = dat_last_i[i];
    assign done_valid_o[i]            = u_wr[i].done_valid;
    assign u_wr[i].done_ready         = done_ready_i[i];
    assign done_err_o[i*ErrW+:ErrW]   = u_wr[i].done_err;
    assign done_bytes_o[i*LenW+:LenW] = u_wr[i].done_bytes;
    assign ack_beats_o[i*LenW+:LenW]  = u_wr[i].ack_beats;
    assign ack_err_o[i]               = u_wr[i].ack_err;
  end

  amp_wdma #(
      .Config(Config)
  ) u_wdma (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .wr    (u_wr),
      .axi   (u_axi)
  );

  assign m_axi_awid    = u_axi.awid;
  assign m_axi_awaddr  = u_axi.awaddr;
  assign m_axi_awlen   = u_axi.awlen;
  assign m_axi_awsize  = u_axi.awsize;
  assign m_axi_awburst = u_axi.awburst;
  assign m_axi_awcache = u_axi.awcache;
  assign m_axi_awprot  = u_axi.awprot;
  assign m_axi_awvalid = u_axi.awvalid;
  assign u_axi.awready = m_axi_awready;
  assign m_axi_wdata   = u_axi.wdata;
  assign m_axi_wstrb   = u_axi.wstrb;
  assign m_axi_wlast   = u_axi.wlast;
  assign m_axi_wvalid  = u_axi.wvalid;
  assign u_axi.wready  = m_axi_wready;
  assign u_axi.bid     = m_axi_bid;
  assign u_axi.bresp   = m_axi_bresp;
  assign u_axi.bvalid  = m_axi_bvalid;
  assign m_axi_bready  = u_axi.bready;

endmodule

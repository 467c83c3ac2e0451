// amp_rdma_flat: amp_rdma with flat ports, for unit synthesis and timing and for integrations
//   that do not use SystemVerilog interfaces.
// Function: instantiates the read DMA of configuration Config with NumReq requester
//   interfaces and one AXI4 read interface; requester signals are flat vectors indexed by
//   requester (requester i owns bits [i*Width +: Width]), the AXI4 channels are m_axi_*.
// Latency: none added (wires only).
// Handshakes: those of amp_rd_if and AXI4, unchanged.
module amp_rdma_flat #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumReq = amp_cfg_pkg::num_rd_requesters(Config),
    localparam int unsigned DataW  = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW  = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned IdW    = amp_cfg_pkg::AxiIdW,
    localparam int unsigned LenW   = 32,
    localparam int unsigned BytesW = $clog2(DataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Requesters: request
    input  logic [       NumReq-1:0] req_valid_i,
    output logic [       NumReq-1:0] req_ready_o,
    input  logic [ NumReq*AddrW-1:0] req_addr_i,
    input  logic [  NumReq*LenW-1:0] req_len_i,
    // Requesters: data return
    output logic [       NumReq-1:0] rsp_valid_o,
    input  logic [       NumReq-1:0] rsp_ready_i,
    output logic [ NumReq*DataW-1:0] rsp_data_o,
    output logic [NumReq*BytesW-1:0] rsp_bytes_o,
    output logic [       NumReq-1:0] rsp_last_o,
    output logic [     NumReq*2-1:0] rsp_err_o,
    // Requesters: cancellation
    input  logic [       NumReq-1:0] abort_i,
    output logic [       NumReq-1:0] idle_o,
    // AXI4 read channels
    output logic [          IdW-1:0] m_axi_arid,
    output logic [        AddrW-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [          IdW-1:0] m_axi_rid,
    input  logic [        DataW-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready
);

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (LenW)
  ) u_rd[NumReq] (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_axi_rd_if #(
      .AddrW(AddrW),
      .DataW(DataW),
      .IdW  (IdW)
  ) u_axi (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  for (genvar i = 0; i < NumReq; i++) begin : gen_req
    assign u_rd[i].req_valid             = req_valid_i[i];
    assign req_ready_o[i]                = u_rd[i].req_ready;
    assign u_rd[i].req_addr              = req_addr_i[i*AddrW+:AddrW];
    assign u_rd[i].req_len               = req_len_i[i*LenW+:LenW];
    assign rsp_valid_o[i]                = u_rd[i].rsp_valid;
    assign u_rd[i].rsp_ready             = rsp_ready_i[i];
    assign rsp_data_o[i*DataW+:DataW]    = u_rd[i].rsp_data;
    assign rsp_bytes_o[i*BytesW+:BytesW] = u_rd[i].rsp_bytes;
    assign rsp_last_o[i]                 = u_rd[i].rsp_last;
    assign rsp_err_o[i*2+:2]             = u_rd[i].rsp_err;
    assign u_rd[i].abort                 = abort_i[i];
    assign idle_o[i]                     = u_rd[i].idle;
  end

  amp_rdma #(
      .Config(Config)
  ) u_rdma (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rd    (u_rd),
      .axi   (u_axi)
  );

  assign m_axi_arid    = u_axi.arid;
  assign m_axi_araddr  = u_axi.araddr;
  assign m_axi_arlen   = u_axi.arlen;
  assign m_axi_arsize  = u_axi.arsize;
  assign m_axi_arburst = u_axi.arburst;
  assign m_axi_arcache = u_axi.arcache;
  assign m_axi_arprot  = u_axi.arprot;
  assign m_axi_arvalid = u_axi.arvalid;
  assign u_axi.arready = m_axi_arready;
  assign u_axi.rid     = m_axi_rid;
  assign u_axi.rdata   = m_axi_rdata;
  assign u_axi.rresp   = m_axi_rresp;
  assign u_axi.rlast   = m_axi_rlast;
  assign u_axi.rvalid  = m_axi_rvalid;
  assign m_axi_rready  = u_axi.rready;

endmodule

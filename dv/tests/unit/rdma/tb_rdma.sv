// tb_rdma: unit-test harness of amp_rdma with flat ports.
// Function: instantiates NumReq read-requester interfaces, the AXI4 read interface and the read
//   DMA of configuration Config. Requester signals are flat vectors indexed by requester
//   (requester i owns bits [i*Width +: Width]); the AXI4 manager channels are flat ports named
//   m_axi_*. The ram_axi_* ports are not connected inside: they carry the AR and R channels
//   between the testbench's latency and reorder model and the memory model behind it. The
//   AXI4 manager checker (amp_axi4_mgr_chk) and one amp_rd_if checker per requester
//   (amp_rd_if_chk) watch the DMA's ports; the checker's write channels are tied idle.
// Latency: none added (wires only). Handshakes: those of amp_rd_if and AXI4, unchanged.
module tb_rdma #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumReq = amp_cfg_pkg::num_rd_requesters(Config),
    localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned IdW = amp_cfg_pkg::AxiIdW,
    localparam int unsigned LenW = 32,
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
    // AXI4 manager read channels of the DMA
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
    output logic                     m_axi_rready,
    // AXI4 read channels between the testbench's latency model and its memory model
    input  logic [          IdW-1:0] ram_axi_arid,
    input  logic [        AddrW-1:0] ram_axi_araddr,
    input  logic [              7:0] ram_axi_arlen,
    input  logic [              2:0] ram_axi_arsize,
    input  logic [              1:0] ram_axi_arburst,
    input  logic                     ram_axi_arvalid,
    input  logic                     ram_axi_arready,
    input  logic [          IdW-1:0] ram_axi_rid,
    input  logic [        DataW-1:0] ram_axi_rdata,
    input  logic [              1:0] ram_axi_rresp,
    input  logic                     ram_axi_rlast,
    input  logic                     ram_axi_rvalid,
    input  logic                     ram_axi_rready
);

  // Reset seen by the DUT: held low from time 0 until the testbench has asserted rst_ni at a
  // clock edge. The inputs start from random values, so the simulator may see a clock edge at
  // time 0 with rst_ni high; this keeps that edge inside reset.
  logic tb_armed_q;
  logic dut_rst_n;

  initial tb_armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) tb_armed_q <= 1'b1;
  end

  assign dut_rst_n = rst_ni && tb_armed_q;

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (LenW)
  ) rd_if[NumReq] (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  amp_axi_rd_if #(
      .AddrW(AddrW),
      .DataW(DataW),
      .IdW  (IdW)
  ) axi_if (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n)
  );

  for (genvar i = 0; i < NumReq; i++) begin : gen_req
    assign rd_if[i].req_valid            = req_valid_i[i];
    assign req_ready_o[i]                = rd_if[i].req_ready;
    assign rd_if[i].req_addr             = req_addr_i[i*AddrW+:AddrW];
    assign rd_if[i].req_len              = req_len_i[i*LenW+:LenW];
    assign rsp_valid_o[i]                = rd_if[i].rsp_valid;
    assign rd_if[i].rsp_ready            = rsp_ready_i[i];
    assign rsp_data_o[i*DataW+:DataW]    = rd_if[i].rsp_data;
    assign rsp_bytes_o[i*BytesW+:BytesW] = rd_if[i].rsp_bytes;
    assign rsp_last_o[i]                 = rd_if[i].rsp_last;
    assign rsp_err_o[i*2+:2]             = rd_if[i].rsp_err;
    assign rd_if[i].abort                = abort_i[i];
    assign idle_o[i]                     = rd_if[i].idle;

    amp_rd_if_chk #(
        .DataW(DataW),
        .AddrW(AddrW),
        .LenW (LenW)
    ) u_rd_chk (
        .clk_i    (clk_i),
        .rst_ni   (dut_rst_n),
        .req_valid(req_valid_i[i]),
        .req_ready(req_ready_o[i]),
        .req_addr (req_addr_i[i*AddrW+:AddrW]),
        .req_len  (req_len_i[i*LenW+:LenW]),
        .rsp_valid(rsp_valid_o[i]),
        .rsp_ready(rsp_ready_i[i]),
        .rsp_data (rsp_data_o[i*DataW+:DataW]),
        .rsp_bytes(rsp_bytes_o[i*BytesW+:BytesW]),
        .rsp_last (rsp_last_o[i]),
        .rsp_err  (rsp_err_o[i*2+:2]),
        .abort    (abort_i[i]),
        .idle     (idle_o[i])
    );
  end

  assign m_axi_arid     = axi_if.arid;
  assign m_axi_araddr   = axi_if.araddr;
  assign m_axi_arlen    = axi_if.arlen;
  assign m_axi_arsize   = axi_if.arsize;
  assign m_axi_arburst  = axi_if.arburst;
  assign m_axi_arcache  = axi_if.arcache;
  assign m_axi_arprot   = axi_if.arprot;
  assign m_axi_arvalid  = axi_if.arvalid;
  assign axi_if.arready = m_axi_arready;
  assign axi_if.rid     = m_axi_rid;
  assign axi_if.rdata   = m_axi_rdata;
  assign axi_if.rresp   = m_axi_rresp;
  assign axi_if.rlast   = m_axi_rlast;
  assign axi_if.rvalid  = m_axi_rvalid;
  assign m_axi_rready   = axi_if.rready;

  amp_rdma #(
      .Config(Config),
      .NumReq(NumReq)
  ) u_rdma (
      .clk_i (clk_i),
      .rst_ni(dut_rst_n),
      .rd    (rd_if),
      .axi   (axi_if)
  );

  amp_axi4_mgr_chk #(
      .Config(Config)
  ) u_axi_chk (
      .clk_i        (clk_i),
      .rst_ni       (dut_rst_n),
      .m_axi_awid   ('0),
      .m_axi_awaddr ('0),
      .m_axi_awlen  ('0),
      .m_axi_awsize ('0),
      .m_axi_awburst('0),
      .m_axi_awlock (1'b0),
      .m_axi_awcache('0),
      .m_axi_awprot ('0),
      .m_axi_awvalid(1'b0),
      .m_axi_awready(1'b0),
      .m_axi_wdata  ('0),
      .m_axi_wstrb  ('0),
      .m_axi_wlast  (1'b0),
      .m_axi_wvalid (1'b0),
      .m_axi_wready (1'b0),
      .m_axi_bid    ('0),
      .m_axi_bresp  ('0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (1'b1),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (1'b0),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule

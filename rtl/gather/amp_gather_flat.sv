// amp_gather_flat: amp_gather with flat ports, for unit synthesis and timing and for
//   integrations that do not use SystemVerilog interfaces.
// Function: instantiates one source-gather translator at the AXI data width of configuration
//   Config (other parameters at their defaults, as the paths instance it); each interface port
//   of amp_gather becomes a group of ports named after its signals: up_* (amp_rd_if, DMA side,
//   towards the requester) and dn_* (amp_rd_if, requester side, towards the read DMA); the
//   other ports are those of amp_gather.
// Latency: none added (wires only).
// Handshakes: those of amp_gather, unchanged.
module amp_gather_flat #(
    parameter  int unsigned Config  = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW   = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned AddrW   = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned DBytesW = $clog2(DataW / 8 + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Job information (one cycle, while idle)
    input  logic                                          cfg_load_i,
    input  amp_gather_pkg::amp_gather_cfg_t               cfg_i,
    // Requester side (amp_rd_if, DMA side): logical ranges of a gather job
    input  logic                                          up_req_valid_i,
    output logic                                          up_req_ready_o,
    input  logic                            [  AddrW-1:0] up_req_addr_i,
    input  logic                            [       31:0] up_req_len_i,
    output logic                                          up_rsp_valid_o,
    input  logic                                          up_rsp_ready_i,
    output logic                            [  DataW-1:0] up_rsp_data_o,
    output logic                            [DBytesW-1:0] up_rsp_bytes_o,
    output logic                                          up_rsp_last_o,
    output logic                            [        1:0] up_rsp_err_o,
    input  logic                                          up_abort_i,
    output logic                                          up_idle_o,
    // Read-DMA side (amp_rd_if, requester side)
    output logic                                          dn_req_valid_o,
    input  logic                                          dn_req_ready_i,
    output logic                            [  AddrW-1:0] dn_req_addr_o,
    output logic                            [       31:0] dn_req_len_o,
    input  logic                                          dn_rsp_valid_i,
    output logic                                          dn_rsp_ready_o,
    input  logic                            [  DataW-1:0] dn_rsp_data_i,
    input  logic                            [DBytesW-1:0] dn_rsp_bytes_i,
    input  logic                                          dn_rsp_last_i,
    input  logic                            [        1:0] dn_rsp_err_i,
    output logic                                          dn_abort_o,
    input  logic                                          dn_idle_i,
    // A bad list was found in this job (level until the next load)
    output logic                                          gather_err_o
);

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (32)
  ) up_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  amp_rd_if #(
      .DataW(DataW),
      .AddrW(AddrW),
      .LenW (32)
  ) dn_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  assign up_if.req_valid = up_req_valid_i;
  assign up_req_ready_o  = up_if.req_ready;
  assign up_if.req_addr  = up_req_addr_i;
  assign up_if.req_len   = up_req_len_i;
  assign up_rsp_valid_o  = up_if.rsp_valid;
  assign up_if.rsp_ready = up_rsp_ready_i;
  assign up_rsp_data_o   = up_if.rsp_data;
  assign up_rsp_bytes_o  = up_if.rsp_bytes;
  assign up_rsp_last_o   = up_if.rsp_last;
  assign up_rsp_err_o    = up_if.rsp_err;
  assign up_if.abort     = up_abort_i;
  assign up_idle_o       = up_if.idle;

  assign dn_req_valid_o  = dn_if.req_valid;
  assign dn_if.req_ready = dn_req_ready_i;
  assign dn_req_addr_o   = dn_if.req_addr;
  assign dn_req_len_o    = dn_if.req_len;
  assign dn_if.rsp_valid = dn_rsp_valid_i;
  assign dn_rsp_ready_o  = dn_if.rsp_ready;
  assign dn_if.rsp_data  = dn_rsp_data_i;
  assign dn_if.rsp_bytes = dn_rsp_bytes_i;
  assign dn_if.rsp_last  = dn_rsp_last_i;
  assign dn_if.rsp_err   = dn_rsp_err_i;
  assign dn_abort_o      = dn_if.abort;
  assign dn_if.idle      = dn_idle_i;

  amp_gather #(
      .DataW(DataW)
  ) u_gather (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_load_i  (cfg_load_i),
      .cfg_i       (cfg_i),
      .up          (up_if),
      .dn          (dn_if),
      .gather_err_o(gather_err_o)
  );

endmodule
